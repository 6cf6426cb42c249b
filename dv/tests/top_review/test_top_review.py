"""Top-level directed tests of the review findings and the requirements' corner cases."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, RisingEdge  # noqa: E402
from cocotbext.axi import AxiResp  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from bench import TopBench  # noqa: E402
from test_top import Faults, adc_source, compare_dac  # noqa: E402
from rqc_model import asm, dsp  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.device import pack_adc_word  # noqa: E402
from rqc_model.timeline import REBASE_LEAD  # noqa: E402
from rqc_model.top import Calibration, Record, Setup, TopModel  # noqa: E402

EPOCH = 0x0000_1234_5670
TAIL_CYCLES = 48
THRESHOLD_ONE = 0xFFFF_FFFF

# Opcodes
OPCODES = {
    "H": 0x01,
    "X90": 0x02,
    "Y90": 0x03,
    "MEAS": 0x10,
    "MEASRO": 0x11,
    "MEAS1K": 0x12,
    "MEAS2K": 0x13,
    "PH180": 0x20,
    "PH90": 0x21,
    "OP200": 200,
}

# Envelope layout of every XY tone
X90_START = 0
Y90_START = 32
DRIVE_LENGTH = 24
TONE_SAMPLES = 64
READOUT_SAMPLES = 32
WEIGHTS_SHORT = 64
FLUX_SAMPLES = 32


# Opcode 200 before and after the commit: every field of the pulses and the window moves
OLD_200 = OpEntry(
    xy_pulse_en=1, xy_start=X90_START, xy_len=DRIVE_LENGTH, xy_amp=0x8000,
    flux_en=1, flux_len=16, flux_amp=0x4000,
    ro_en=1, ro_len=READOUT_SAMPLES, ro_amp=0xFFFF, ro_flat=32,
    acq_en=1, acq_len=31, acq_delay=40,
)
NEW_200 = OpEntry(
    xy_pulse_en=1, xy_start=Y90_START, xy_len=DRIVE_LENGTH, xy_amp=0xC000, xy_flat=6,
    flux_en=1, flux_len=16, flux_amp=0x7000, flux_flat=8,
    ro_en=1, ro_len=READOUT_SAMPLES, ro_amp=0xA000, ro_flat=64,
    acq_en=1, acq_len=47, acq_delay=24,
)


def assemble(text):
    return asm.assemble(text, OPCODES)


def x_drive(scale=1.0):
    return [(int(round(scale * q)), int(round(-scale * i))) for i, q in programs.gaussian_drive(+1)]


def y_drive(scale=1.0):
    return [(int(round(scale * i)), int(round(scale * q))) for i, q in programs.gaussian_drive(+1)]


def drive_envelope(scale=1.0):
    envelope = [(0, 0)] * dsp.ENV_SAMPLES
    envelope[X90_START : X90_START + DRIVE_LENGTH] = x_drive(scale)
    envelope[Y90_START : Y90_START + DRIVE_LENGTH] = y_drive(scale)
    return envelope


def flux_envelope():
    """Sixteen samples that end at zero, so a channel holds its bare offset after a pulse."""
    samples = [0] * dsp.ENV_SAMPLES
    samples[:16] = [72000 * n * (15 - n) // 225 for n in range(16)]
    return samples


def calibration():
    cal = Calibration()
    for tone in range(16):
        cal.tone_freq[tone] = programs.cycles_per_sample(0.03 + 0.11 * (tone % 4) + 0.004 * (tone // 4))
        cal.tone_amp[tone] = 0xFFFF
    for qubit in range(16):
        cal.tone_freq[16 + qubit] = programs.cycles_per_sample(0.02 + 0.055 * (qubit % 8) + 0.003 * (qubit // 8))
        cal.tone_amp[16 + qubit] = 0x8000
        cal.disc_cos[qubit] = 32767
        cal.disc_sin[qubit] = 0
        cal.disc_thr[qubit] = 0
    for channel in range(16):
        cal.flux_scale[channel] = 0x4000
        cal.flux_offset[channel] = (37 * channel - 300) & 0xFFFF
    return cal


def opcode_table():
    table = [OpEntry() for _ in range(256)]
    drive = dict(xy_pulse_en=1, xy_len=DRIVE_LENGTH, xy_amp=0xFFFF)
    table[OPCODES["H"]] = OpEntry(xy_phase_en=1, xy_phase=0x8000, xy_start=Y90_START, **drive)
    table[OPCODES["X90"]] = OpEntry(xy_start=X90_START, **drive)
    table[OPCODES["Y90"]] = OpEntry(xy_start=Y90_START, **drive)
    table[OPCODES["MEAS"]] = OpEntry(acq_en=1, acq_len=31)
    table[OPCODES["MEASRO"]] = OpEntry(
        ro_en=1, ro_len=READOUT_SAMPLES, ro_amp=0xFFFF, ro_flat=64, acq_en=1, acq_len=63, acq_delay=40
    )
    table[OPCODES["MEAS1K"]] = OpEntry(acq_en=1, acq_len=1023)
    table[OPCODES["MEAS2K"]] = OpEntry(acq_en=1, acq_len=2047)
    table[OPCODES["PH180"]] = OpEntry(xy_phase_en=1, xy_phase=0x8000)
    table[OPCODES["PH90"]] = OpEntry(xy_phase_en=1, xy_phase=0x4000)
    return table


def review_setup(program, xy_tones=range(8), ro_qubits=range(2), weight_qubits=(), flux_channels=()):
    readout = [(0, 0)] * dsp.ENV_SAMPLES
    readout[:READOUT_SAMPLES] = programs.readout_drive()
    envelopes = {tone: drive_envelope() for tone in xy_tones}
    envelopes.update({16 + qubit: list(readout) for qubit in ro_qubits})
    return Setup(
        program=assemble(program),
        opcode_table=opcode_table(),
        calibration=calibration(),
        tone_envelopes=envelopes,
        flux_envelopes={channel: flux_envelope() for channel in flux_channels},
        weights={qubit: [(8000, 0)] * dsp.WEIGHT_SAMPLES for qubit in weight_qubits},
    )


def complex_bytes(samples):
    return b"".join(((q & 0xFFFF) << 16 | (i & 0xFFFF)).to_bytes(4, "little") for i, q in samples)


class ConstantAdc:
    """Stands in for the device bridge: one fixed (I, Q) on every sample of both feedlines."""

    def __init__(self, sample):
        self.word = pack_adc_word([sample] * 4)

    def step(self, time, xy_words, ro_words):
        return [self.word, self.word]


class Block:
    """The block on its pins, with the host, the model runs and the mismatch list."""

    def __init__(self, dut):
        self.dut = dut
        self.bench = TopBench(dut)
        self.host = self.bench.host
        self.faults = Faults(dut._log)
        self.log = dut._log

    # Bring-up

    async def load(self, setup, weights=WEIGHTS_SHORT):
        """Program, used opcode entries, calibration and the used part of each memory."""
        host = self.host
        await host.load_program(setup.program)
        for opcode in sorted(OPCODES.values()):
            await host.write(hostlib.OPTABLE + 32 * opcode, setup.opcode_table[opcode].to_bytes())
        await host.load_calibration(setup.calibration)
        for tone, samples in sorted(setup.tone_envelopes.items()):
            count = TONE_SAMPLES if tone < 16 else READOUT_SAMPLES
            await host.write(hostlib.TONE_ENV + 0x2000 * tone, complex_bytes(samples[:count]))
        for channel, samples in sorted(setup.flux_envelopes.items()):
            data = b"".join((value & 0xFFFF).to_bytes(2, "little") for value in samples[:FLUX_SAMPLES])
            await host.write(hostlib.FLUX_ENV + 0x1000 * channel, data)
        for qubit, values in sorted(setup.weights.items()):
            await host.write(hostlib.WEIGHTS + 0x1000 * qubit, complex_bytes(values[:weights]))
        await host.set_csr(hostlib.START_PC, setup.start_pc)
        await host.set_csr(hostlib.RECORD_CFG, setup.record_reserve)

    async def bring_up(self, setup, weights=WEIGHTS_SHORT):
        await self.bench.start()
        await self.load(setup, weights)
        self.faults.check("VERSION after the first commit", await self.host.commit(), setup.version)
        await self.bench.sync(EPOCH)
        await self.host.clear_errors()

    # Runs

    async def run(self):
        """RUN; return CURSOR_START."""
        cursor = await self.host.run()
        self.log.info(f"RUN with CURSOR_START {cursor}")
        return cursor

    async def finish(self):
        """Wait for the drained block and a tail; return the last bench cycle to compare."""
        await self.host.wait_drained()
        await ClockCycles(self.dut.clk, TAIL_CYCLES)
        return self.bench.cycle

    def run_cycle(self, cursor):
        """Bench cycle in which the RUN that loaded ``cursor`` took effect."""
        return self.bench.bench_cycle((cursor >> 2) - REBASE_LEAD)

    def expect(self, setup, cursor, last=None, exact=True):
        """The model's run of ``setup`` from RUN, to bench cycle ``last`` or until it drains."""
        adc = adc_source(self.bench) if self.bench.bridge is not None else None
        model = TopModel(setup, adc=adc, sync_cycle=self.bench.epoch >> 2)
        end = None if last is None else self.bench.timebase_cycle(last)
        expected = model.run(cursor, end_cycle=end)
        if exact and expected.uncertain:
            self.faults.add(f"the model cannot place these events exactly: {expected.uncertain}")
        return expected

    def compare_dac(self, expected, first, last):
        compare_dac(self.bench, expected, first, last, self.faults)

    def check_sensitive(self, label, expected, other, first, last, streams, least=4):
        """Each stream differs between the two expectations, so a comparison against one of them can fail."""
        cycles = range(self.bench.timebase_cycle(first), self.bench.timebase_cycle(last) + 1)
        for kind, index in streams:
            differing = sum(
                expected.dac_word(kind, index, cycle) != other.dac_word(kind, index, cycle) for cycle in cycles
            )
            if differing < least:
                self.faults.add(f"{label}: {kind} {index} differs in only {differing} DAC words, so the check is weak")

    async def access(self, label, write, address, data, want):
        """One write (data given) or read (data a length) whose response is checked."""
        if write:
            response = await self.host.write(address, data, expect=None)
        else:
            response = (await self.host.axi.read(address, data)).resp
        self.faults.check(f"{label} response", response, want)

    async def read_back(self, label, address, data):
        response = await self.host.axi.read(address, len(data))
        self.faults.check(f"{label} response", response.resp, AxiResp.OKAY)
        self.faults.check(label, bytes(response.data).hex(), data.hex())

    async def wait_commit(self):
        busy = hostlib.STATUS_COMMIT_PENDING | hostlib.STATUS_COPY_BUSY
        await self.host.wait_status(lambda status: not status & busy, "the commit")

    async def wait_state(self, state):
        return await self.host.wait_status(lambda status: status & 3 == state, f"core state {state}")

    async def wait_timebase(self, cycle):
        """Wait for the first bench cycle whose timebase cycle is ``cycle`` or later."""
        while self.bench.timebase_cycle(self.bench.cycle) < cycle:
            await RisingEdge(self.dut.clk)

    # Readback

    async def errors(self):
        return hostlib.err_names(await self.host.csr(hostlib.ERR)) - {"SYNC_DONE", "COMMIT_DONE"}

    async def record_count(self):
        value = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT)
        return value & 0x3F, value >> 8 & 0x3F

    async def shot_count(self):
        return await self.host.read64(hostlib.RESULTS + hostlib.SHOT_COUNT) & 0xFFFFFFFF

    async def records(self):
        return [Record.decode(value) for value in await self.host.pop_records()]

    def check_counts(self, label, before, after, expected):
        for index, name in ((0, "late"), (1, "unresolved")):
            seen = [new - old for old, new in zip(before[index], after[index])]
            want = expected.late_count if index == 0 else expected.unresolved_count
            self.faults.check(f"{label}: LANE_CNT {name} counted in the run", seen, list(want))

    async def check_results(self, label, expected, earlier=None):
        """RESULT registers against the model, sequence numbers offset by ``earlier`` measurements."""
        seen = await self.host.results()
        for qubit in range(16):
            want = expected.registers[qubit]
            if earlier:
                want = (want & 0xFF) | ((want >> 8) + earlier[qubit] & 0xFF) << 8
            self.faults.check(f"{label}: RESULT[{qubit}]", seen[qubit] & 0xFF07, want)

    def check_records(self, label, seen, expected, shots=0, times=None):
        """Records against the model with the shot index offset by ``shots``.

        ``times`` lists, per record, whether its window time is exact or only
        bounded below by the model's, for windows placed after a cursor rebase.
        """
        if len(seen) != len(expected):
            self.faults.add(f"{label}: {len(seen)} records, expected {len(expected)}: {seen} against {expected}")
            return
        for index, (got, want) in enumerate(zip(seen, expected)):
            want = replace(want, shot=want.shot + shots)
            if times is not None and not times[index]:
                if got.time < want.time:
                    self.faults.add(f"{label}: record {index} time {got.time} before the model's earliest {want.time}")
                want = replace(want, time=got.time)
            self.faults.check(f"{label}: record {index}", got, want)


def played(expected, cursor):
    return [(pulse.lane, pulse.tone, pulse.time - cursor, pulse.start) for pulse in expected.pulses]


async def pulse_sync_pin(bench, epoch=None):
    """Pulse sync_in for one cycle.

    With ``epoch`` the bench maps the timebase from the new SYNC, otherwise
    the pulse is expected to be ignored and the mapping is kept.
    """
    kept = (bench.sync_cycle, bench.epoch)
    if epoch is not None:
        bench.epoch = epoch & ~3
    bench._sync_request = True
    while bench._sync_request:
        await RisingEdge(bench.dut.clk)
    await ClockCycles(bench.dut.clk, 4)
    if epoch is None:
        bench.sync_cycle, bench.epoch = kept


# Second review


@cocotb.test()
async def run_written_during_commit(dut):
    """RUN in the write after COMMIT: every pulse and window of opcode 200 uses the new version."""
    block = Block(dut)
    old_program = """
            QBUNDLE 1, wait 0
              OP200 0x0003
    spin:   BEQ     r0, r0, spin
    """
    old = review_setup(old_program, xy_tones=(0, 1), weight_qubits=(0, 1), flux_channels=(0, 1))
    old.opcode_table[200] = OLD_200
    await block.bring_up(old)
    host = block.host

    # Old version plays, then STOP and drain
    cursor = await block.run()
    await ClockCycles(dut.clk, 200)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
    await host.wait_drained()
    block.faults.check("core state after STOP", await host.csr(hostlib.STATUS) & 3, hostlib.STOPPED)

    # New entry 200 and calibration, COMMIT, RUN in the next write
    new_program = """
            QBUNDLE 1, wait 1600
              OP200 0x0003
            QBUNDLE 1, wait 400
              OP200 0x0001
            HALT
    """
    new = review_setup(new_program, xy_tones=(0, 1), weight_qubits=(0, 1), flux_channels=(0, 1))
    new.version = 2
    new.opcode_table[200] = NEW_200
    for tone in (0, 1):
        new.calibration.tone_amp[tone] = 0xA000
        new.calibration.tone_amp[16 + tone] = 0x6000
        new.calibration.flux_scale[tone] = 0x3000
        new.calibration.disc_thr[tone] = THRESHOLD_ONE
    await host.write(hostlib.OPTABLE + 32 * 200, new.opcode_table[200].to_bytes())
    await host.load_calibration(new.calibration)
    await host.load_program(new.program)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)
    status = await host.csr(hostlib.STATUS)
    if status & 3 != hostlib.RUNNING or not status & hostlib.STATUS_COMMIT_PENDING:
        block.faults.add(f"the RUN did not land while the commit was pending: STATUS 0x{status:x}")
    new_cursor = await host.csr(hostlib.CURSOR_START)
    first_new = block.run_cycle(new_cursor)
    last = await block.finish()

    # Old program up to the new RUN, new program from it
    stopped = replace(old, program=assemble("QBUNDLE 1, wait 0\n OP200 0x0003\n HALT"))
    old_expected = block.expect(stopped, cursor, first_new - 1)
    new_expected = block.expect(new, new_cursor, last)
    block.compare_dac(old_expected, block.bench.sync_cycle, first_new - 1)
    block.compare_dac(new_expected, first_new, last)
    stale = block.expect(replace(old, program=new.program, version=2), new_cursor, last)
    block.check_sensitive("old against new", new_expected, stale, first_new, last, (("xy", 0), ("ro", 0), ("flux", 0)))
    block.faults.check("VERSION", await host.csr(hostlib.VERSION), 2)
    block.faults.check("ERR", sorted(await block.errors()), sorted(new_expected.errors | old_expected.errors))
    earlier = [register >> 8 for register in old_expected.registers]
    await block.check_results("after the new run", new_expected, earlier)
    records = await block.records()
    block.check_records("records", records, old_expected.records + new_expected.records)
    block.faults.check("new pulses", sorted(played(new_expected, new_cursor)), sorted([
        (0, 0, 1600, Y90_START), (0, 1, 1600, Y90_START), (6, 0, 1600, 0), (7, 0, 1600, 0),
        (4, 0, 1600, 0), (4, 1, 1600, 0), (0, 0, 2000, Y90_START), (6, 0, 2000, 0), (4, 0, 2000, 0)]))
    block.faults.finish()


@cocotb.test()
async def core_reset_during_commit(dut):
    """A core reset and a restart while the commit copy runs: the restarted program plays the new version."""
    block = Block(dut)
    program = """
            QBUNDLE 1, wait 1600
              OP200 0x0003
            QBUNDLE 1, wait 400
              OP200 0x0001
            HALT
    """
    old = review_setup(program, xy_tones=(0, 1), weight_qubits=(0, 1), flux_channels=(0, 1))
    old.opcode_table[200] = OLD_200
    await block.bring_up(old)
    host = block.host

    # A whole run under the old version
    cursor = await block.run()
    await block.finish()

    # New shadow, COMMIT, then CORE_RESET set and cleared and RUN while the copy runs
    new = replace(old, opcode_table=list(old.opcode_table), calibration=calibration(), version=2)
    new.opcode_table[200] = NEW_200
    new.calibration.tone_amp[0] = 0xA000
    new.calibration.tone_amp[17] = 0x6000
    new.calibration.flux_scale[1] = 0x3000
    new.calibration.disc_thr[0] = THRESHOLD_ONE
    await host.write(hostlib.OPTABLE + 32 * 200, new.opcode_table[200].to_bytes())
    await host.load_calibration(new.calibration)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    in_reset = await host.csr(hostlib.STATUS)
    await host.set_csr(hostlib.CTRL, 0)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)
    after_run = await host.csr(hostlib.STATUS)
    block.faults.check("STATUS.CORE_RESET while set", in_reset >> 6 & 1, 1)
    block.faults.check("core state while CORE_RESET is set", in_reset & 3, hostlib.STOPPED)
    if not after_run & hostlib.STATUS_COPY_BUSY or not in_reset & hostlib.STATUS_COPY_BUSY:
        block.faults.add(f"the reset and restart missed the copy: STATUS 0x{in_reset:x} then 0x{after_run:x}")
    new_cursor = await host.csr(hostlib.CURSOR_START)
    first_new = block.run_cycle(new_cursor)
    last = await block.finish()

    old_expected = block.expect(old, cursor, first_new - 1)
    new_expected = block.expect(new, new_cursor, last)
    stale = block.expect(replace(old, version=2), new_cursor, last)
    block.compare_dac(old_expected, block.bench.sync_cycle, first_new - 1)
    block.compare_dac(new_expected, first_new, last)
    block.check_sensitive("old against new", new_expected, stale, first_new, last, (("xy", 0), ("ro", 0), ("flux", 1)))

    block.faults.check("VERSION", await host.csr(hostlib.VERSION), 2)
    active = await host.read(hostlib.CAL_ACTIVE, 0x200)
    words = new.calibration.register_words()
    seen = [int.from_bytes(active[offset : offset + 8], "little") for offset in sorted(words)]
    block.faults.check("active calibration", seen, [words[offset] for offset in sorted(words)])
    block.faults.check("ERR", sorted(await block.errors()), sorted(new_expected.errors))
    await block.check_results("after the restart", new_expected)
    records = await block.records()
    block.check_records("records", records, old_expected.records + new_expected.records)
    block.faults.finish()


@cocotb.test()
async def mixed_conditions_one_sample(dut):
    """Same-sample events of one tone with different conditions are decided one by one.

    With q1 = 1 and q2 = 0, "phase 180 if q1" and "phase 180 if q2" turn q0's
    frame by 180 degrees, and of "X90 if q1" and "Y90 ifnot q1" on q4 only
    X90 plays, with nothing replaced.
    """
    block = Block(dut)
    program = """
            QBUNDLE 1, wait 1
              MEAS    0x0006
            QBUNDLE 1, wait 201
              PH180   0x0001 if q1
            QBUNDLE 1, wait 0
              PH180   0x0001 if q2
            QBUNDLE 1, wait 0
              X90     0x0010 if q1
            QBUNDLE 1, wait 0
              Y90     0x0010 ifnot q1
            QBUNDLE 1, wait 40
              X90     0x0011
            HALT
    """
    plain = """
            QBUNDLE 1, wait 1
              MEAS    0x0006
            QBUNDLE 1, wait 201
              PH180   0x0001
            QBUNDLE 1, wait 0
              X90     0x0010
            QBUNDLE 1, wait 40
              X90     0x0011
            HALT
    """
    both_turn = plain.replace("PH180   0x0001", "Y90     0x0002").replace("X90     0x0010", "Y90     0x0010")
    setup = review_setup(program, weight_qubits=(1, 2))
    setup.calibration.disc_thr[1] = THRESHOLD_ONE
    await block.bring_up(setup)

    before = await block.host.lane_counts()
    cursor = await block.run()
    last = await block.finish()
    first = block.run_cycle(cursor)
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, first, last)

    # The model's outcome is the unconditional program that the stated results select
    reference = block.expect(replace(setup, program=assemble(plain)), cursor, last)
    for cycle in range(block.bench.timebase_cycle(first), block.bench.timebase_cycle(last) + 1):
        for line in range(2):
            if expected.dac_word("xy", line, cycle) != reference.dac_word("xy", line, cycle):
                block.faults.add(f"model: XY line {line} in cycle {cycle} differs from the plain program")
    other = block.expect(replace(setup, program=assemble(both_turn)), cursor, last)
    block.check_sensitive("frame turned twice, Y90 played", expected, other, first, last, (("xy", 0), ("xy", 1)))

    results = await block.host.results()
    block.faults.check("RESULT[1] bit", results[1] & 1, 1)
    block.faults.check("RESULT[2] bit", results[2] & 1, 0)
    await block.check_results("results", expected)
    block.faults.check("ERR", sorted(await block.errors()), ["HALT"])
    block.check_counts("run", before, await block.host.lane_counts(), expected)
    block.check_records("records", await block.records(), expected.records)
    block.faults.finish()


@cocotb.test()
async def marker_after_result_fetch(dut):
    """A shot marker written after a result fetch has a time in the past, is not late, and closes its shot."""
    block = Block(dut)
    program = """
            QBUNDLE 1, wait 0
              MEAS    0x0101
            FMR     r1, q0
            QSHOT
            QBUNDLE 1, wait 400
              MEAS    0x0101
            QSHOT
            HALT
    """
    setup = review_setup(program, weight_qubits=(0, 8))
    await block.bring_up(setup)
    shots = await block.shot_count()
    before = await block.host.lane_counts()
    cursor = await block.run()
    last = await block.finish()

    # The fetch leaves the cursor behind the timebase, so each QSHOT rebases it
    expected = block.expect(setup, cursor, last, exact=False)
    block.faults.check("SHOT_COUNT steps", await block.shot_count() - shots, 2)
    block.faults.check("ERR", sorted(await block.errors()), ["HALT"])
    after = await block.host.lane_counts()
    block.faults.check("late count on the feedlines", [after[0][lane] - before[0][lane] for lane in (22, 23)], [0, 0])
    block.check_counts("run", before, after, expected)
    await block.check_results("results", expected)
    records = await block.records()
    block.faults.check("record shot indices", [record.shot for record in records], [0, 0, 1, 1])
    block.check_records("records", records, expected.records, shots=shots, times=[True, True, False, False])
    block.faults.finish()


@cocotb.test()
async def lane_memory_refused_until_drained(dut):
    """Envelope and weight accesses after a halt with pulses queued: SLVERR until drained, old data plays."""
    block = Block(dut)
    program = """
            QBUNDLE 2, wait 6000
              X90     0x0001
              MEASRO  0x0002
            HALT
    """
    setup = review_setup(program, xy_tones=(0,), ro_qubits=(1,), weight_qubits=(1,))
    setup.calibration.tone_freq[17] = 0
    block.bench.bridge = ConstantAdc((300, -200))
    await block.bring_up(setup)
    host = block.host

    cursor = await block.run()
    await block.wait_state(hostlib.HALTED)
    block.faults.check("DRAINED with a pulse queued", await host.csr(hostlib.STATUS) >> 2 & 1, 0)

    # Refused while the queued pulse and window wait
    new_envelope = drive_envelope(scale=-0.5)
    new_weights = [(-8000, 3000)] * dsp.WEIGHT_SAMPLES
    envelope_data = complex_bytes(new_envelope[:TONE_SAMPLES])
    weight_data = complex_bytes(new_weights[:WEIGHTS_SHORT])
    tone_address = hostlib.TONE_ENV
    weight_address = hostlib.WEIGHTS + 0x1000
    await block.access("envelope write", True, tone_address, envelope_data, AxiResp.SLVERR)
    await block.access("envelope read", False, tone_address, 16, AxiResp.SLVERR)
    await block.access("weight write", True, weight_address, weight_data, AxiResp.SLVERR)
    await block.access("weight read", False, weight_address, 16, AxiResp.SLVERR)
    await block.access("flux envelope write", True, hostlib.FLUX_ENV, bytes(16), AxiResp.SLVERR)
    block.faults.check("ERR.BUSY_WRITE", "BUSY_WRITE" in await block.errors(), True)
    _, now, _ = await block.bench.read_timebase()
    if now >= cursor + 6000 - 4 * 40:
        block.faults.add(f"the refused accesses ran until timebase {now}, too close to the queued pulse")
    await host.set_csr(hostlib.ERR, 1 << hostlib.ERR_NAMES.index("BUSY_WRITE"))
    last = await block.finish()

    # Drained: the same accesses are taken
    await host.clear_errors()
    await block.access("envelope write when drained", True, tone_address, envelope_data, AxiResp.OKAY)
    await block.access("weight write when drained", True, weight_address, weight_data, AxiResp.OKAY)
    block.faults.check("ERR after drained writes", sorted(await block.errors()), [])
    await block.read_back("envelope read back", tone_address, envelope_data)
    await block.read_back("weights read back", weight_address, weight_data)
    block.faults.check("ERR after drained reads", sorted(await block.errors()), [])

    # The run in flight played the old data, the next run plays the new
    old_expected = block.expect(setup, cursor, last)
    block.compare_dac(old_expected, block.run_cycle(cursor), last)
    second = replace(setup, tone_envelopes=dict(setup.tone_envelopes), weights={1: new_weights})
    second.tone_envelopes[0] = new_envelope
    second_cursor = await block.run()
    second_last = await block.finish()
    new_expected = block.expect(second, second_cursor, second_last)
    block.compare_dac(new_expected, block.run_cycle(second_cursor), second_last)
    stale = block.expect(setup, second_cursor, second_last)
    block.check_sensitive("old against new envelope", new_expected, stale, block.run_cycle(second_cursor), second_last,
                          (("xy", 0),))

    records = await block.records()
    block.faults.check("record bits, old then new weights", [record.bits for record in records], [0b10, 0])
    block.check_records("records", records, old_expected.records + new_expected.records)
    block.faults.finish()


@cocotb.test()
async def core_reset_with_records_pending(dut):
    """A core reset with unread records and windows in flight leaves exactly the FIFO's free entries as credits."""
    block = Block(dut)
    program = """
            QBUNDLE 1, wait 0
              MEAS    0x0001
            QBUNDLE 1, wait 200
              MEAS    0x0001
            QBUNDLE 1, wait 200
              MEAS    0x0001
            QBUNDLE 1, wait 200
              MEAS1K  0x0001
            QBUNDLE 1, wait 1200
              MEAS    0x0101
            QBUNDLE 1, wait 200
              MEAS    0x0101
            HALT
    """
    fill = """
            LSET    lc0, 29
    next:   QBUNDLE 1, wait 64
              MEAS    0x0001
            LOOP    lc0, next
            HALT
    """
    setup = review_setup(program, weight_qubits=(0, 8))
    await block.bring_up(setup)
    host = block.host

    # Three records held and five windows in flight, the fourth running
    cursor = await block.run()
    base = cursor >> 2
    for _ in range(2000):
        held, free = await block.record_count()
        if held >= 3:
            break
    block.faults.check("RECORD_COUNT with three records", (held, free), (3, 32 - 8))
    await block.wait_timebase(base + 250)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    reset_at = block.bench.timebase_cycle(block.bench.cycle)
    await host.set_csr(hostlib.CTRL, 0)
    if not base + 150 < reset_at < base + 400:
        block.faults.add(f"core reset in timebase cycle {reset_at} missed the window of {base + 150} to {base + 405}")
    block.faults.check("RECORD_COUNT after the core reset", await block.record_count(), (3, 29))
    await block.wait_timebase(base + 650)
    block.faults.check("RECORD_COUNT after the cancelled windows' time", await block.record_count(), (3, 29))
    block.faults.check("RESULT after the core reset", [value & 0xFF07 for value in await host.results()], [0] * 16)
    early = block.expect(setup, cursor)

    # Twenty-nine windows fill the FIFO without a drop
    await host.clear_errors()
    filled = replace(setup, program=assemble(fill))
    await host.load_program(filled.program)
    fill_cursor = await block.run()
    fill_last = await block.finish()
    fill_expected = block.expect(filled, fill_cursor, fill_last)
    block.faults.check("RECORD_COUNT when full", await block.record_count(), (32, 0))
    block.faults.check("ERR after the fill", sorted(await block.errors()), ["HALT"])
    await block.check_results("after the fill", fill_expected)

    # One more window runs and its record is dropped
    await host.clear_errors()
    await host.load_program(assemble("QBUNDLE 1, wait 0\n MEAS 0x0001\n HALT"))
    await block.run()
    await block.finish()
    block.faults.check("ERR after one more window", sorted(await block.errors()), ["HALT", "RECORD_DROP"])
    block.faults.check("RECORD_COUNT after the drop", await block.record_count(), (32, 0))
    results = await host.results()
    block.faults.check("RESULT[0] after the dropped record's window", results[0] >> 8 & 0xFF, 30)

    records = await block.records()
    block.check_records("records", records, early.records[:3] + fill_expected.records)
    block.faults.check("RECORD_COUNT after the pops", await block.record_count(), (0, 32))
    block.faults.finish()


# Corner cases of the requirements


@cocotb.test()
async def condition_at_deadline(dut):
    """A condition on a window ending in cycle W plays at C = W + 20 and is unresolved at W + 19."""
    block = Block(dut)
    # q1's window covers cursor + 2 to + 33 (W = c + 8); q3's covers + 401 to + 432 (W = c + 108)
    program = """
            QBUNDLE 1, wait 2
              MEAS    0x0002
            QBUNDLE 1, wait 113
              X90     0x0001 if q1
            QBUNDLE 1, wait 286
              MEAS    0x0008
            QBUNDLE 1, wait 107
              X90     0x0010 if q3
            QBUNDLE 1, wait 4
              X90     0x0020 if q3
            HALT
    """
    setup = review_setup(program, weight_qubits=(1, 3))
    setup.calibration.disc_thr[1] = THRESHOLD_ONE
    setup.calibration.disc_thr[3] = THRESHOLD_ONE
    await block.bring_up(setup)
    before = await block.host.lane_counts()
    cursor = await block.run()
    last = await block.finish()
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, block.run_cycle(cursor), last)

    block.faults.check("pulses played", played(expected, cursor), [(0, 0, 115, X90_START), (1, 1, 512, X90_START)])
    block.faults.check("ERR", sorted(await block.errors()), ["HALT", "UNRESOLVED"])
    block.faults.check("ERR_INFO", await block.host.csr(hostlib.ERR_INFO), 3 | 1 << 8)
    after = await block.host.lane_counts()
    block.faults.check("unresolved on lane 1", after[1][1] - before[1][1], 1)
    block.check_counts("run", before, after, expected)
    await block.check_results("results", expected)
    block.faults.finish()


@cocotb.test()
async def phase_on_first_sample(dut):
    """Phase updates at the first sample of a pulse, at positions 1 to 3, in one operation or two, either order."""
    block = Block(dut)
    program = """
            QBUNDLE 1, wait 1
              H       0x0001
            QBUNDLE 1, wait 41
              PH90    0x0002
            QBUNDLE 1, wait 0
              X90     0x0002
            QBUNDLE 1, wait 41
              X90     0x0004
            QBUNDLE 1, wait 0
              PH90    0x0004
            QBUNDLE 1, wait 60
              X90     0x0001
            QBUNDLE 1, wait 30
              X90     0x0002
            QBUNDLE 1, wait 30
              X90     0x0004
            HALT
    """
    unturned = """
            QBUNDLE 1, wait 1
              Y90     0x0001
            QBUNDLE 1, wait 41
              X90     0x0002
            QBUNDLE 1, wait 41
              X90     0x0004
            QBUNDLE 1, wait 60
              X90     0x0001
            QBUNDLE 1, wait 30
              X90     0x0002
            QBUNDLE 1, wait 30
              X90     0x0004
            HALT
    """
    setup = review_setup(program)
    await block.bring_up(setup)
    cursor = await block.run()
    last = await block.finish()
    first = block.run_cycle(cursor)
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, first, last)
    other = block.expect(replace(setup, program=assemble(unturned)), cursor, last)
    block.check_sensitive("without the phase updates", expected, other, first, last, (("xy", 0),), least=20)
    starts = sorted((pulse.time - cursor) & 3 for pulse in expected.pulses if pulse.time - cursor < 100)
    block.faults.check("first-sample positions", starts, [1, 2, 3])
    block.faults.check("ERR", sorted(await block.errors()), ["HALT"])
    block.faults.finish()


@cocotb.test()
async def commit_mid_window(dut):
    """A commit requested while a window runs: that window's record has the old version, later ones the new.

    The first part runs with the core running and the commit taken at the
    next shot boundary, which the fetch holds back until the window ends.
    The second part runs with the core halted.
    """
    block = Block(dut)
    program = """
            QBUNDLE 1, wait 0
              MEAS2K  0x0001
            FMR     r1, q0
            QSHOT
            QBUNDLE 1, wait 2400
              MEAS    0x0001
            QSHOT
            HALT
    """
    halted = """
            QBUNDLE 1, wait 0
              MEAS2K  0x0001
            HALT
    """
    first = review_setup(program, weight_qubits=(0,))
    await block.bring_up(first, weights=dsp.WEIGHT_SAMPLES)
    host = block.host
    second = replace(first, calibration=calibration(), version=2)
    second.calibration.disc_thr[0] = THRESHOLD_ONE
    await host.load_calibration(second.calibration)
    shots = await block.shot_count()

    # Running core
    cursor = await block.run()
    await block.wait_timebase((cursor >> 2) + 200)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
    status = await host.csr(hostlib.STATUS)
    _, now, _ = await block.bench.read_timebase()
    if now >= cursor + 2048:
        block.faults.add(f"COMMIT at timebase {now} came after the window ({cursor} to {cursor + 2047})")
    block.faults.check("COMMIT_PENDING while the window runs", status >> 3 & 1, 1)
    block.faults.check("COPY_BUSY while the window runs", status >> 5 & 1, 0)
    await block.finish()
    await block.wait_commit()
    block.faults.check("VERSION after the shot boundary", await host.csr(hostlib.VERSION), 2)
    old_expected = block.expect(first, cursor, exact=False)
    new_expected = block.expect(second, cursor, exact=False)
    records = await block.records()
    block.check_records("running core", records, [old_expected.records[0], new_expected.records[1]],
                        shots=shots, times=[True, False])
    block.faults.check("SHOT_COUNT", await block.shot_count() - shots, 2)

    # Halted core
    third = replace(first, calibration=calibration(), version=3)
    await host.load_calibration(third.calibration)
    await host.load_program(assemble(halted))
    cursor = await block.run()
    await block.wait_timebase((cursor >> 2) + 200)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
    status = await host.csr(hostlib.STATUS)
    block.faults.check("core halted before the window ends", status & 3, hostlib.HALTED)
    block.faults.check("COMMIT_PENDING while the window runs, halted", status >> 3 & 1, 1)
    await block.finish()
    await block.wait_commit()
    block.faults.check("VERSION after the drain", await host.csr(hostlib.VERSION), 3)
    halted_expected = block.expect(replace(second, program=assemble(halted)), cursor)
    block.check_records("halted core", await block.records(), halted_expected.records, shots=shots + 2)
    block.faults.check("ERR", sorted(await block.errors()), ["HALT"])
    block.faults.finish()


@cocotb.test()
async def event_inside_wake_lead(dut):
    """An event that can only be queued within the wake lead of its time is late, muted and counted.

    q1's window ends in cycle W = c + 7, the fetch returns no earlier than
    W + 10, so the pulse at C = W + 19 is written at most seven cycles
    before its time and is released after C - 12.
    """
    block = Block(dut)
    program = """
            QBUNDLE 2, wait 0
              MEAS    0x0002
              X90     0x0001
            FMR     r1, q1
            QBUNDLE 1, wait 105
              X90     0x0004
            HALT
    """
    setup = review_setup(program, weight_qubits=(1,))
    await block.bring_up(setup)
    before = await block.host.lane_counts()
    cursor = await block.run()
    last = await block.finish()
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, block.run_cycle(cursor), last)
    block.faults.check("pulses played", played(expected, cursor), [(0, 0, 0, X90_START)])
    block.faults.check("ERR", sorted(await block.errors()), ["HALT", "LATE"])
    block.faults.check("LATE_INFO", await block.host.csr(hostlib.LATE_INFO), cursor + 105)
    after = await block.host.lane_counts()
    block.faults.check("late on lane 0", after[0][0] - before[0][0], 1)
    block.check_counts("run", before, after, expected)
    block.faults.finish()


@cocotb.test()
async def sync_with_events_pending(dut):
    """SYNC while events wait is ignored and reported, the arm stays, and a later edge when drained is honoured."""
    block = Block(dut)
    program = """
            QBUNDLE 2, wait 4000
              X90     0x0001
              MEASRO  0x0002
            HALT
    """
    setup = review_setup(program, weight_qubits=(1,))
    await block.bring_up(setup)
    host = block.host
    epoch = 0x0000_0ABC_DE01

    cursor = await block.run()
    await block.wait_state(hostlib.HALTED)
    await host.arm_sync(epoch)
    await pulse_sync_pin(block.bench)
    status = await host.csr(hostlib.STATUS)
    block.faults.check("DRAINED at the SYNC", status >> 2 & 1, 0)
    block.faults.check("SYNC_ARMED after the ignored SYNC", status >> 4 & 1, 1)
    block.faults.check("ERR after the ignored SYNC", sorted(await block.errors()), ["HALT", "SYNC_IGNORED"])
    before, value, after = await block.bench.read_timebase()
    if not 4 * block.bench.timebase_cycle(before) <= value <= 4 * block.bench.timebase_cycle(after):
        block.faults.add(f"TIMEBASE 0x{value:x} moved at the ignored SYNC")
    if value >= cursor + 4000 - 4 * 20:
        block.faults.add(f"the ignored SYNC came at timebase {value}, too close to the queued events")
    last = await block.finish()
    expected = block.expect(setup, cursor, last)
    block.compare_dac(expected, block.run_cycle(cursor), last)

    # Drained: the kept arm takes the next edge
    await host.clear_errors()
    await pulse_sync_pin(block.bench, epoch)
    status = await host.csr(hostlib.STATUS)
    block.faults.check("SYNC_ARMED after the honoured SYNC", status >> 4 & 1, 0)
    errors = hostlib.err_names(await host.csr(hostlib.ERR))
    block.faults.check("ERR after the honoured SYNC", sorted(errors), ["SYNC_DONE"])
    before, value, after = await block.bench.read_timebase()
    if not 4 * block.bench.timebase_cycle(before) <= value <= 4 * block.bench.timebase_cycle(after):
        block.faults.add(f"TIMEBASE 0x{value:x} does not follow the new epoch")

    # A run after the SYNC plays against the new epoch and cleared accumulators
    again = replace(setup, program=assemble(program.replace("wait 4000", "wait 200")))
    await host.load_program(again.program)
    second = await block.run()
    second_last = await block.finish()
    second_expected = block.expect(again, second, second_last)
    block.compare_dac(second_expected, block.run_cycle(second), second_last)
    earlier = [register >> 8 for register in expected.registers]
    await block.check_results("after the second run", second_expected, earlier)
    block.check_records("records", await block.records(), expected.records + second_expected.records)
    block.faults.finish()
