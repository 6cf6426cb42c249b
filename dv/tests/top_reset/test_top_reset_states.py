"""rst_n and the core reset in mid-traffic with three-state tones, and the three-state registers through each."""

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_stats"))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge  # noqa: E402
from cocotbext.axi import AxiResp  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from reset_bench import EPOCH, OPCODES, Top, setup_for, with_program  # noqa: E402
from test_top import adc_source  # noqa: E402
from three_state_top import (  # noqa: E402
    DISC_MODE_ADDRESS,
    DISC2_ADDRESS,
    RESULT_MASK,
    LeakyBridge,
    classify,
    load_three_state,
    log_windows,
    read_three_state,
    samples_driven,
    set_device_lines,
    state_counts,
    three_state_words,
    window_scale,
)
from rqc_model.top import Calibration, TopModel  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WATCHDOG_US = 400
RESET_CYCLES = 8
CORE_RESET_SETTLE = 4
WEIGHT = 8000
LEAKAGE = 0.5

# Qubits measured on each feedline, and those of them in three-state mode
MEASURED = (0, 1, 2, 8, 9, 10)
THREE_STATE = (0, 2, 8, 9)
MEASURED_MASK = sum(1 << qubit for qubit in MEASURED)

# One round: X90 on every measured qubit, then a measurement with readout drive
ROUND_SAMPLES = 264
WINDOW_START = 64 + 40
WINDOW_SAMPLES = 64
ROUND = f"""
next:   QBUNDLE 1, wait 32
          X90     0x{MEASURED_MASK:04x}
        QBUNDLE 1, wait 32
          MEASRO  0x{MEASURED_MASK:04x}
        QWAITR  r5
        LOOP    lc0, next
"""
TRAFFIC = "        ADDI    r5, r0, 200\n        LSET    lc0, 24\n" + ROUND + "spin:   BEQ     r0, r0, spin\n"
AFTER = "        ADDI    r5, r0, 200\n        LSET    lc0, 8\n" + ROUND + """
        FMR     r1, q0
        SW      r1, 0(r0)
        FMR     r2, q8
        SW      r2, 4(r0)
        HALT
"""
# The rounds played before a reset placed in round RESET_ROUND
TRAFFIC_MODEL = TRAFFIC.split("spin:")[0] + "HALT\n"
RESET_ROUND = 4
# A reset aims at this many cycles into its round's window, and a window
# reports about ten cycles after its last sample, so none reports near it
INTO_WINDOW = 8
WRITE_LEAD = 3


class StatesTop(Top):
    """The reset tests' block with three-state registers loaded before each commit."""

    def __init__(self, dut):
        super().__init__(dut)
        self.three_state = True

    async def load(self, setup, weights=64):
        await super().load(setup, weights)
        if self.three_state:
            await load_three_state(self.host, setup.calibration)

    def expect_logged(self, setup, cursor, last, model=None):
        """The model's run from RUN to ``last`` with every window result kept."""
        model = model or TopModel(setup, adc=adc_source(self.bench), sync_cycle=self.bench.epoch >> 2)
        log = log_windows(model)
        expected = model.run(cursor, end_cycle=self.bench.timebase_cycle(last))
        if expected.uncertain:
            self.faults.add(f"the model cannot place these events exactly: {expected.uncertain}")
        return expected, log

    async def check_registers(self, label, calibration):
        """DISC_MODE and DISC2 in both windows against ``calibration``."""
        want = three_state_words(calibration)
        self.faults.check(f"{label}: shadow DISC_MODE and DISC2", await read_three_state(self.host), want)
        self.faults.check(f"{label}: active DISC_MODE and DISC2", await read_three_state(self.host, active=True), want)

    async def check_results(self, label, expected, earlier=None):
        seen = [value & RESULT_MASK for value in await self.host.results()]
        self.faults.check(f"{label}: RESULT", seen, expected.registers)


def states_setup(program):
    setup = setup_for(program, xy_tones=range(16), weight_qubits=MEASURED, ro_qubits=range(16))
    scale = window_scale(WEIGHT, samples_driven(setup.opcode_table[OPCODES["MEASRO"]]))
    set_device_lines(setup.calibration, MEASURED, scale)
    for qubit in set(MEASURED) - set(THREE_STATE):
        setup.calibration.disc_mode[qubit] = 0
    return setup


def two_state(calibration):
    """The same calibration with DISC_MODE and DISC2 as rst_n leaves them."""
    plain = Calibration(**{name: list(value) for name, value in vars(calibration).items()})
    plain.disc_mode = [0] * 16
    plain.disc2_cos = [0] * 16
    plain.disc2_sin = [0] * 16
    plain.disc2_thr = [0] * 16
    return plain


async def start(dut):
    top = StatesTop(dut)
    setup = states_setup(TRAFFIC)
    top.bench.bridge = LeakyBridge(setup.calibration, EPOCH & ~3, programs.pi_areas(setup), seed=SEED, leakage=LEAKAGE)
    await top.bring_up(setup)
    await top.check_registers("after bring-up", setup.calibration)
    return top, setup


async def reach_window(top, cursor):
    """Wait until a write sent now lands INTO_WINDOW cycles into the window of round RESET_ROUND."""
    start = (cursor + WINDOW_START + ROUND_SAMPLES * RESET_ROUND) >> 2
    await top.wait_timebase(start + INTO_WINDOW - WRITE_LEAD)
    return start


def check_in_window(top, label, cycle, start, log):
    """The reset's cycle lies inside the aimed window, and no window reports within six cycles of it."""
    if not start <= cycle < start + WINDOW_SAMPLES // 4:
        top.faults.add(f"{label} in timebase cycle {cycle}, outside the window of cycles {start} to "
                       f"{start + WINDOW_SAMPLES // 4 - 1}")
    near = sorted({entry["cycle"] for entry in log if abs(entry["cycle"] - cycle) <= 6})
    if near:
        top.faults.add(f"{label} in timebase cycle {cycle} has window reports in cycles {near}, too near for "
                       "an exact record count")


def weak_if(top, label, log, calibration, other):
    """The windows of three-state tones would read differently under ``other``, so the check is not blind."""
    counts = state_counts([entry for entry in log if entry["qubit"] in THREE_STATE])
    differing = sum(1 for entry in log if not entry["muted"] and entry["qubit"] in THREE_STATE
                    and classify(other, entry["qubit"], entry["acc_i"], entry["acc_q"]) != entry["state"])
    top.log.info(f"{label}: three-state windows in states 0, 1 and 2: {counts}, {differing} of them read "
                 "otherwise with the other registers")
    if not counts[2] and differing == 0:
        top.faults.add(f"{label}: no window reads otherwise without the three-state registers, so the check is weak")
    return counts, differing


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_keeps_three_state(dut):
    """CORE_RESET mid-window on three-state tones: registers kept, an access in the first cycle, the next run's states."""
    top, setup = await start(dut)
    host = top.host
    bench = top.bench

    cursor = await top.run()
    start_cycle = await reach_window(top, cursor)
    mark = top.ports.mark()
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    w_beats = top.ports.transfers("w", mark)
    if len(w_beats) != 1:
        top.faults.add(f"{len(w_beats)} W beats for the CORE_RESET write")
    set_cycle = w_beats[0].cycle
    reset_at = bench.timebase_cycle(set_cycle)

    # In the core reset: results cleared, registers and the records that reached the FIFO kept
    early, early_log = top.expect_logged(with_program(setup, TRAFFIC_MODEL), cursor, set_cycle + CORE_RESET_SETTLE)
    check_in_window(top, "CORE_RESET", reset_at, start_cycle, early_log)
    top.faults.check("RESULT in the core reset", [value & RESULT_MASK for value in await host.results()], [0] * 16)
    await top.check_registers("in the core reset", setup.calibration)
    held = [record for record, entry in zip(early.records, record_reports(early_log, early.records)) if entry < reset_at]
    top.check_records("records held in the core reset", await top.records(), held)

    # The first cycle after the core reset: an AR to the active DISC_MODE
    host.axi.read_if.ar_channel.pause = True
    release_mark = top.ports.mark()
    release = cocotb.start_soon(host.set_csr(hostlib.CTRL, 0))
    first_read = cocotb.start_soon(host.axi.read(DISC_MODE_ADDRESS + hostlib.CAL_ACTIVE - hostlib.CAL_SHADOW, 8))
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            break
    host.axi.read_if.ar_channel.pause = False
    await RisingEdge(dut.clk)
    await release
    response = await first_read
    clear_cycle = top.ports.transfers("w", release_mark)[0].cycle
    ar = top.ports.first_valid("ar", release_mark)
    top.faults.check("bench cycle of the AR after the core reset ends", ar and ar.cycle, clear_cycle + 1)
    top.faults.check("response to the read in the first cycle", response.resp, AxiResp.OKAY)
    top.faults.check("active DISC_MODE read in the first cycle", int.from_bytes(bytes(response.data), "little"),
                     three_state_words(setup.calibration)[0])
    await top.check_registers("after the core reset", setup.calibration)

    # The DAC words up to the reset, then the tone buses at zero through it
    top.compare_dac(early, top.run_cycle(cursor), set_cycle)
    for cycle in range(set_cycle + CORE_RESET_SETTLE + 1, clear_cycle + 1):
        if any(bench.xy_word(cycle, line) for line in range(4)) or any(bench.ro_word(cycle, line) for line in range(2)):
            top.faults.add(f"bench cycle {cycle} in the core reset: a tone bus is not zero")
            break

    # The next program reads its states with the kept registers
    await top.wait_timebase(reset_at + 400)
    await host.clear_errors()
    second = with_program(setup, AFTER)
    await host.load_program(second.program)
    second_cursor = await top.run()
    last = await top.finish()
    later, log = top.expect_logged(second, second_cursor, last)
    top.compare_dac(later, top.run_cycle(second_cursor), last)
    await top.check_results("after the core reset", later)
    top.check_records("after the core reset", await top.records(), later.records)
    words = await host.read(hostlib.SCRATCHPAD, 8)
    top.faults.check("FMR words of qubits 0 and 8", [int.from_bytes(words[:4], "little"), int.from_bytes(words[4:], "little")],
                     later.scratchpad[:2])
    top.faults.check("ERR after the second program", sorted(await top.errors()), sorted(later.errors))
    weak_if(top, "after the core reset", log, second.calibration, two_state(second.calibration))
    dut._log.info(f"CORE_RESET in timebase cycle {reset_at}, {len(held)} records held, {top.bench.bridge.leaked()} "
                  "leaked measurements on the device")
    top.faults.finish()


def record_reports(log, records):
    """The report cycle of each record's record tone, from the window log."""
    cycles = {}
    for entry in log:
        cycles.setdefault((entry["qubit"] // 8, entry["time"]), entry["cycle"])
    return [cycles.get((record.line, record.time), 1 << 62) for record in records]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rst_n_clears_three_state(dut):
    """rst_n mid-window on three-state tones: DISC_MODE and DISC2 clear, a write and a read in the first cycle."""
    top, setup = await start(dut)
    host = top.host
    bench = top.bench

    cursor = await top.run()
    start_cycle = await reach_window(top, cursor)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    last_before = bench.cycle
    reset_at = bench.timebase_cycle(last_before)
    early, early_log = top.expect_logged(with_program(setup, TRAFFIC_MODEL), cursor, last_before)
    check_in_window(top, "rst_n", reset_at, start_cycle, early_log)
    top.compare_dac(early, top.run_cycle(cursor), last_before)
    await top.falling(RESET_CYCLES)
    bench.capture.clear()
    bench.adc_words.clear()
    bench.sync_cycle = None

    # A read of the active DISC2 of qubit 0 and a write of the shadow DISC_MODE in the first cycle after rst_n
    dut.rst_n.value = 1
    first_mark = top.ports.mark()
    written = 0xFFFF
    first_read = cocotb.start_soon(host.axi.read(DISC2_ADDRESS + hostlib.CAL_ACTIVE - hostlib.CAL_SHADOW, 8))
    first_write = cocotb.start_soon(host.axi.write(DISC_MODE_ADDRESS, written.to_bytes(8, "little")))
    read_response = await first_read
    write_response = await first_write
    for name in ("ar", "aw", "w"):
        sample = top.ports.first_valid(name, first_mark)
        top.faults.check(f"bench cycle of the first {name.upper()} valid after rst_n", sample and sample.cycle, 1)
    top.faults.check("response to the read in the first cycle", read_response.resp, AxiResp.OKAY)
    top.faults.check("active DISC2 of qubit 0 read in the first cycle", int.from_bytes(bytes(read_response.data), "little"), 0)
    top.faults.check("response to the write in the first cycle", write_response.resp, AxiResp.OKAY)

    # Every three-state register reads zero but the written shadow DISC_MODE
    mode, lines = await read_three_state(host)
    top.faults.check("shadow DISC_MODE after rst_n and the write", mode, written)
    top.faults.check("shadow DISC2 after rst_n", lines, [0] * 16)
    top.faults.check("active DISC_MODE and DISC2 after rst_n", await read_three_state(host, active=True), (0, [0] * 16))
    top.faults.check("RESULT after rst_n", [value & RESULT_MASK for value in await host.results()], [0] * 16)

    # Reload all but the three-state registers: every tone runs in three-state mode on zero second lines
    top.three_state = False
    cleared = two_state(setup.calibration)
    cleared.disc_mode = [1] * 16
    second = with_program(setup, AFTER)
    second.calibration = cleared
    await top.load(second)
    top.faults.check("VERSION after reloading", await host.commit(), 1)
    await top.check_registers("after the commit", cleared)
    await bench.sync(EPOCH)
    await host.clear_errors()
    second_cursor = await top.run()
    last = await top.finish()
    later, log = top.expect_logged(second, second_cursor, last)
    top.compare_dac(later, top.run_cycle(second_cursor), last)
    await top.check_results("after rst_n", later)
    top.check_records("after rst_n", await top.records(), later.records)
    words = await host.read(hostlib.SCRATCHPAD, 8)
    top.faults.check("FMR words of qubits 0 and 8", [int.from_bytes(words[:4], "little"), int.from_bytes(words[4:], "little")],
                     later.scratchpad[:2])
    counts, differing = weak_if(top, "after rst_n", log, cleared, setup.calibration)
    top.faults.check("windows in state 2 on zero second lines", counts[2], 0)
    dut._log.info(f"rst_n in timebase cycle {reset_at}, {top.bench.bridge.leaked()} leaked measurements on the device")
    top.faults.finish()
