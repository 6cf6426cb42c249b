"""A short top-level run for a synthesized netlist: one XY pulse, one filtered flux pulse and one measurement."""

import copy
import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from bench import TopBench  # noqa: E402
from bridge import DeviceBridge  # noqa: E402
from rqc_model import asm, dsp, flux_bus  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.filter import coefficients_from_line  # noqa: E402
from rqc_model.top import Calibration, Record, Setup, TopModel  # noqa: E402
from test_top import EPOCH, TAIL_CYCLES, Faults, adc_source, compare_dac, compare_idle_outputs  # noqa: E402
from used_words import load_used, pad_program  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

OPCODES = {"Y90": 0x02, "CZ": 0x04, "MEAS": 0x10}
QUBIT = 0
XY_TONE = 0
RO_TONE = 16
FLUX_CHANNEL = 0
WINDOW_LENGTH = 32
WINDOW_DELAY = 16

# Predistortion of flux channel 0 through all four sections and eight taps
# The taps sum to exactly one (0x4000), so the settled value is the offset and
# the channel reads as its offset before SYNC, filtered or not. They invert a
# short response (1, 0.06, -0.02), with the last two set to reach every tap.
FILTER_LINE = [(0.04, 20.0), (0.03, 50.0), (-0.02, 100.0), (0.02, 160.0)]
FILTER_TAPS = [17040, -1022, 402, -45, 11, -2, 1, -1]


def gate_setup():
    """Qubit 0 alone, with only the table entries, calibration rows and memory words the program reads."""
    program = pad_program(asm.assemble((programs.CASES / "gate_pulses.asm").read_text(), OPCODES))

    table = [OpEntry() for _ in range(256)]
    table[OPCODES["Y90"]] = OpEntry(
        xy_pulse_en=1, xy_start=programs.Y90_START, xy_len=programs.DRIVE_LENGTH, xy_amp=0xFFFF
    )
    table[OPCODES["CZ"]] = OpEntry(flux_en=1, flux_len=16, flux_amp=0x8000, flux_flat=24)
    table[OPCODES["MEAS"]] = OpEntry(
        ro_en=1,
        ro_len=programs.READOUT_LENGTH,
        ro_amp=0xFFFF,
        ro_flat=WINDOW_DELAY + WINDOW_LENGTH,
        acq_en=1,
        acq_len=WINDOW_LENGTH - 1,
        acq_delay=WINDOW_DELAY,
    )

    calibration = Calibration()
    calibration.tone_freq[XY_TONE] = programs.cycles_per_sample(0.03)
    calibration.tone_amp[XY_TONE] = 0xFFFF
    calibration.tone_freq[RO_TONE] = programs.cycles_per_sample(0.02)
    calibration.tone_amp[RO_TONE] = 0x8000
    calibration.flux_scale[FLUX_CHANNEL] = 0x4000
    calibration.flux_offset[FLUX_CHANNEL] = -300 & 0xFFFF
    calibration.disc_cos[QUBIT] = -32767 & 0xFFFF
    _, sections = coefficients_from_line(FILTER_LINE)
    calibration.filter_taps[FLUX_CHANNEL] = [tap & 0xFFFF for tap in FILTER_TAPS]
    calibration.filter_sections[FLUX_CHANNEL] = list(sections)
    calibration.filter_enable[FLUX_CHANNEL] = 1

    drive = [(0, 0)] * dsp.ENV_SAMPLES
    drive[: programs.DRIVE_LENGTH] = programs.gaussian_drive(+1)
    readout = [(0, 0)] * dsp.ENV_SAMPLES
    readout[: programs.READOUT_LENGTH] = programs.readout_drive()
    weights = [(8000, 0)] * WINDOW_LENGTH + [(0, 0)] * (dsp.WEIGHT_SAMPLES - WINDOW_LENGTH)

    return Setup(
        program=program,
        opcode_table=table,
        calibration=calibration,
        tone_envelopes={XY_TONE: drive, RO_TONE: readout},
        flux_envelopes={FLUX_CHANNEL: programs.flux_pulse()},
        weights={QUBIT: weights},
        version=2,
    )


async def load_filter(bench, setup, faults):
    """Commit the filter registers with the enable clear, then the enable; return the first commit's start.

    The first commit moves the offset with the filter off, so the filter
    starts settled on it, as the model assumes at RUN.
    """
    host = bench.host
    quiet = copy.deepcopy(setup.calibration)
    quiet.filter_enable[FLUX_CHANNEL] = 0
    await host.load_filters(quiet, [FLUX_CHANNEL])
    start = bench.cycle
    faults.check("VERSION after the first commit", await host.commit(), setup.version - 1)
    address = flux_bus.filter_offset(FLUX_CHANNEL)
    await host.write64(hostlib.CAL_SHADOW + address, setup.calibration.filter_words(FLUX_CHANNEL)[address])
    dirty = hostlib.CAL_SHADOW + flux_bus.FILTER_DIRTY
    faults.check("FILTER_DIRTY after the enable", await host.read64(dirty) & 0xFFFF, 1 << FLUX_CHANNEL)
    faults.check("VERSION", await host.commit(), setup.version)
    faults.check("FILTER_DIRTY after the commit", await host.read64(dirty) & 0xFFFF, 0)
    return start


@cocotb.test(timeout_time=400, timeout_unit="us")
async def pulse_flux_window(dut):
    """Y90, a filtered flux pulse and a measurement of qubit 0, every converter word and the result as modelled."""
    faults = Faults(dut._log)
    setup = gate_setup()
    bench = TopBench(dut)
    await bench.start()
    host = bench.host
    faults.check("ID", await host.csr(hostlib.ID), 0x52514350)

    await load_used(host, setup, OPCODES.values())
    commit_start = await load_filter(bench, setup, faults)
    commit_window = (commit_start, bench.cycle)

    # Only qubit 0 is driven, and the other qubits' areas would be zero
    pi_area = programs.pi_areas(setup)[QUBIT]
    bench.bridge = DeviceBridge(setup.calibration, EPOCH & ~3, [pi_area] * 16, seed=SEED)
    await bench.sync(EPOCH)

    cursor_start = await host.run()
    await host.wait_drained()
    await ClockCycles(dut.clk, TAIL_CYCLES)
    last = bench.cycle

    status = await host.csr(hostlib.STATUS)
    halt_info = await host.csr(hostlib.HALT_INFO)
    errors = hostlib.err_names(await host.csr(hostlib.ERR)) - {"SYNC_DONE", "COMMIT_DONE"}
    result = await host.read64(hostlib.RESULTS + hostlib.RESULT + 8 * QUBIT)
    record_count = await host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT)
    records = [Record.decode(value) for value in await host.pop_records()]
    stored = await host.read(hostlib.SCRATCHPAD, 8)

    model = TopModel(setup, adc=adc_source(bench), sync_cycle=EPOCH >> 2)
    expected = model.run(cursor_start, end_cycle=bench.timebase_cycle(last))
    if expected.uncertain:
        faults.add(f"the model cannot place these events exactly: {expected.uncertain}")
    played = [(pulse.lane, pulse.tone, pulse.time - cursor_start) for pulse in expected.pulses]
    faults.check("pulses in the model", played, [(0, 0, 0), (6, 0, 32), (4, 0, 96)])

    # The filter must act, or the comparison below would not see it
    plain = copy.deepcopy(setup)
    plain.calibration.filter_enable[FLUX_CHANNEL] = 0
    unfiltered = TopModel(plain, adc=adc_source(bench), sync_cycle=EPOCH >> 2).run(
        cursor_start, end_cycle=bench.timebase_cycle(last))
    filtered_words = sum(
        expected.dac_word("flux", FLUX_CHANNEL, cycle) != unfiltered.dac_word("flux", FLUX_CHANNEL, cycle)
        for cycle in range(cursor_start >> 2, bench.timebase_cycle(last))
    )
    if filtered_words < 8:
        faults.add(f"the filter changes only {filtered_words} flux words of the model")

    compare_idle_outputs(bench, setup, 1, bench.sync_cycle - 1, commit_window, faults)
    compare_dac(bench, expected, bench.sync_cycle, last, faults)
    faults.check("core state", status & 3, hostlib.HALTED)
    faults.check("DRAINED", status >> 2 & 1, 1)
    faults.check("HALT_INFO pc", halt_info & 0x3FFF, expected.halt_pc)
    faults.check("HALT_INFO cause", halt_info >> 16 & 0xF, expected.halt_cause)
    faults.check("ERR", sorted(errors), sorted(expected.errors))
    faults.check(f"RESULT[{QUBIT}]", result & 0xFF07, expected.registers[QUBIT])
    faults.check("records held", record_count & 0x3F, len(expected.records))
    faults.check("free credits", record_count >> 8 & 0x3F, expected.credits)
    faults.check("records", records, expected.records)
    faults.check("scratchpad words 0 and 1", [int.from_bytes(stored[:4], "little"), int.from_bytes(stored[4:], "little")], expected.scratchpad[:2])
    faults.items += bench.faults
    dut._log.info(
        f"result 0x{expected.registers[QUBIT]:x}, {len(expected.records)} record, "
        f"{filtered_words} flux words changed by the filter, "
        f"{last - bench.sync_cycle + 1} cycles compared, {last} cycles after reset"
    )
    faults.finish()
