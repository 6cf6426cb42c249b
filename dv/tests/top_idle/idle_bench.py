"""Bench of the long-idle tests: a timebase moved far ahead as hours of real time would move it, or by SYNC."""

import sys
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
for folder in ("top", "top_review", "top_time"):
    if str(TESTS / folder) not in sys.path:
        sys.path.insert(0, str(TESTS / folder))

from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from bench import TopBench  # noqa: E402
from test_top import Faults, adc_source  # noqa: E402
from test_top_review import EPOCH, ConstantAdc, calibration  # noqa: E402
from time_bench import TimeBlock, pulse_envelope  # noqa: E402
from rqc_model import asm, dsp  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.issue import TIME_MASK, TIMEBASE_HOP, unwrap  # noqa: E402
from rqc_model.top import Setup, TopModel  # noqa: E402

HALF = 1 << 47
# Each run drains, and each boundary reports, well within this many cycles
DONE_CYCLES = 3000
# 30 hours at 1.44 GS/s
THIRTY_HOURS = 30 * 3600 * 1_440_000_000
JUMP_CYCLES = 16

LANES = 24

OPCODES = {"PULSE": 0x01, "MEAS": 0x10}
PULSE_LENGTH = 48
WINDOW_LENGTH = 100
MEASURED_QUBIT = 3
ADC_SAMPLE = (400, -300)
WEIGHTS_LOADED = 256


def idle_setup(program):
    """Opcode 1 a 48-sample pulse on the XY tones, opcode 0x10 a 100-sample window."""
    table = [OpEntry() for _ in range(256)]
    table[OPCODES["PULSE"]] = OpEntry(xy_pulse_en=1, xy_start=0, xy_len=PULSE_LENGTH, xy_amp=0xFFFF)
    table[OPCODES["MEAS"]] = OpEntry(acq_en=1, acq_len=WINDOW_LENGTH - 1)
    cal = calibration()
    # A slow kernel, so that windows starting at different phases end in different states
    cal.tone_freq[16 + MEASURED_QUBIT] = programs.cycles_per_sample(0.0013)
    return Setup(
        program=asm.assemble(program, OPCODES),
        opcode_table=table,
        calibration=cal,
        tone_envelopes={0: pulse_envelope()},
        weights={MEASURED_QUBIT: [(8000, 0)] * dsp.WEIGHT_SAMPLES},
    )


class IdleBench(TopBench):
    """The top bench with timebase moves.

    A move deposits a new value into the timebase register at the falling
    edge of a bench cycle, so that cycle and every later one read on from
    it. Timebase cycles keep counting up across the wrap. Over the two edges
    that see the jump it sets ``time_moved`` in the checkers that follow the
    timebase from edge to edge.
    """

    def __init__(self, dut):
        super().__init__(dut)
        self.moves = []
        self._flags = None

    def move_flags(self):
        """The timeline checker's flag and the flag of every queue's twin."""
        if self._flags is None:
            timeline = self.dut.u_timeline
            self._flags = [timeline.u_timeline_chk.time_moved]
            self._flags += [timeline.g_lane[lane].u_queue.u_queue_formal_twin.time_moved for lane in range(LANES)]
        return self._flags

    def timebase_cycle(self, cycle):
        for bench_cycle, _, new in reversed(self.moves):
            if cycle >= bench_cycle:
                return new + cycle - bench_cycle
        return super().timebase_cycle(cycle)

    def bench_cycle(self, timebase_cycle):
        for bench_cycle, _, new in reversed(self.moves):
            if timebase_cycle >= new:
                return bench_cycle + timebase_cycle - new
        return super().bench_cycle(timebase_cycle)

    async def move_timebase(self, time):
        """Deposit ``time`` (counted on past the wrap) into the timebase; return the bench cycle."""
        register = self.dut.u_timeline.u_timebase.timebase_reg
        flags = self.move_flags()
        await FallingEdge(self.dut.clk)
        cycle = self.cycle
        old = self.timebase_cycle(cycle)
        register.value = time & TIME_MASK
        for flag in flags:
            flag.value = 1
        self.moves.append((cycle, old, time >> 2))
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        seen = int(register.value)
        if seen != time + 4 & TIME_MASK:
            self.faults.append(f"timebase 0x{seen:x} after the move to 0x{time & TIME_MASK:x}")
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        for flag in flags:
            flag.value = 0
        return cycle


class IdleBlock(TimeBlock):
    """The block with its timebase moved ahead while it idles."""

    def __init__(self, dut):
        self.dut = dut
        self.bench = IdleBench(dut)
        self.host = self.bench.host
        self.faults = Faults(dut._log)
        self.log = dut._log

    async def bring_up_idle(self, setup, epoch):
        """As the wrap tests, with the qubit's weights and a scratchpad of zeros; return CURSOR_START."""
        self.bench.bridge = ConstantAdc(ADC_SAMPLE)
        await self.bench.start()
        await self.load(setup, weights=WEIGHTS_LOADED)
        await self.host.load_scratchpad({})
        self.faults.check("VERSION after the commit", await self.host.commit(), setup.version)
        self.lanes_before = await self.host.lane_counts()
        await self.bench.sync(epoch)
        return await self.run()

    async def idle(self, target):
        """Move the timebase on to ``target`` in jumps of at most 2^46 samples.

        The real timebase passes through every value, so a jump must not
        pass over the range in which a remembered time is left far behind.
        The bench stays 16 cycles after each jump, where the queues and tones
        forget and issue pulls its cursor up.
        """
        await self.check_timebase()
        if target <= self.now() + 4 * JUMP_CYCLES:
            raise ValueError(f"target 0x{target:x} is not ahead of the timebase")
        while target - self.now() > TIMEBASE_HOP:
            await self.bench.move_timebase(self.now() + TIMEBASE_HOP)
            await ClockCycles(self.dut.clk, JUMP_CYCLES)
        await self.bench.move_timebase(target & ~3)
        await self.check_timebase()

    async def check_timebase(self):
        """TIMEBASE as read by the host lies between the bench's values for the cycles around the read."""
        before, value, after = await self.bench.read_timebase()
        cycles = range(self.bench.timebase_cycle(before), self.bench.timebase_cycle(after) + 1)
        if value not in {4 * cycle & TIME_MASK for cycle in cycles}:
            self.faults.add(f"TIMEBASE 0x{value:x} read between bench cycles {before} and {after}, expected "
                            f"0x{4 * cycles[0] & TIME_MASK:x} to 0x{4 * cycles[-1] & TIME_MASK:x}")

    def now(self):
        """The timebase of the current bench cycle, counted on past the wrap."""
        return 4 * self.bench.timebase_cycle(self.bench.cycle)

    async def wait_rebase(self, count, limit=DONE_CYCLES):
        """Poll REBASE until its count reaches ``count``; return it."""
        deadline = self.bench.cycle + limit
        rebase = await self.host.csr(hostlib.REBASE)
        while rebase >> 48 != count and self.bench.cycle < deadline:
            rebase = await self.host.csr(hostlib.REBASE)
        if rebase >> 48 != count:
            self.faults.add(f"REBASE count {rebase >> 48} after {limit} cycles, expected {count}")
        return rebase

    async def poll_then_shot(self, setup, distance=HALF + 4096):
        """Run a program that takes a boundary and then polls scratchpad word 0.

        The timebase moves on until it is about ``distance`` samples past the
        cursor that the boundary left, and then the host writes the word.
        Returns CURSOR_START, that cursor and the bench cycle of the write.
        """
        cursor = await self.bring_up_idle(setup, EPOCH)
        stale = await self.wait_rebase(1) & TIME_MASK
        await ClockCycles(self.dut.clk, 200)
        await self.idle(unwrap(stale, self.now()) + distance - 256)
        write_cycle = self.bench.cycle
        await self.host.write(hostlib.SCRATCHPAD, (1).to_bytes(8, "little"))
        return cursor, stale, write_cycle

    async def resync(self, epoch):
        """SYNC the drained block to ``epoch``, check that it was honoured and clear ERR."""
        await self.host.clear_errors()
        await self.bench.sync(epoch)
        errors = sorted(hostlib.err_names(await self.host.csr(hostlib.ERR)))
        self.faults.check(f"ERR after the SYNC to 0x{epoch:x}", errors, ["SYNC_DONE"])
        status = await self.host.csr(hostlib.STATUS)
        self.faults.check(f"SYNC_ARMED after the SYNC to 0x{epoch:x}", status & hostlib.STATUS_SYNC_ARMED, 0)
        await self.check_timebase()
        await self.host.clear_errors()

    async def run_program(self, setup):
        """Load the program of ``setup`` into the drained block and RUN it; return CURSOR_START."""
        await self.host.load_program(setup.program)
        self.lanes_before = await self.host.lane_counts()
        return await self.run()

    async def check_run(self, setup, cursor, previous=None):
        """Wait for HALTED and DRAINED and compare the run with the model from the last SYNC.

        ``previous`` is the model of the run before, whose registers, results
        and masks the block carries across SYNC. Returns the model and its
        expectation.
        """
        _, status, last = await self.wait_done(DONE_CYCLES)
        records = await self.records()
        model = self.model_with_moves(setup)
        if previous is not None:
            model.take_state(previous)
        expected = model.run(cursor, end_cycle=self.bench.timebase_cycle(last))
        self.check_model(expected)
        await self.check_block(expected, records, expected.records, status, last)
        self.faults.check("DRAINED", status >> 2 & 1, 1)
        return model, expected

    def model_with_moves(self, setup, rebase=None):
        """The model of the block from SYNC, given every timebase move the bench made."""
        model = TopModel(setup, adc=adc_source(self.bench), sync_cycle=self.bench.epoch >> 2, rebase=rebase)
        for _, old, new in self.bench.moves:
            model.move_timebase(old, new)
        return model

    def catch_up(self, model):
        """Step the model through every move, after a run that drained before them."""
        if self.bench.moves:
            model.step_to(self.bench.moves[-1][1])

    def check_model(self, expected):
        if expected.uncertain:
            self.faults.add(f"the model cannot place these events exactly: {expected.uncertain}")
        if expected.rebase_faults:
            self.faults.add(f"REBASE values that no shot boundary can give (number, value, cursor, floor): "
                            f"{[tuple(hex(item) for item in fault) for fault in expected.rebase_faults]}")

    async def check_block(self, expected, records, expected_records, status, last):
        """DAC words from SYNC to ``last``, STATUS, ERR, lane counts, LATE_INFO, results and records."""
        self.compare_dac(expected, self.bench.sync_cycle, last)
        self.faults.check("core state", status & 3, hostlib.HALTED)
        self.faults.check("ERR", sorted(await self.errors()), sorted(expected.errors))
        self.check_counts("runs", self.lanes_before, await self.host.lane_counts(), expected)
        late_info = 0 if expected.late_info is None else expected.late_info[0] | expected.late_info[1] << 48
        self.faults.check("LATE_INFO", hex(await self.host.csr(hostlib.LATE_INFO)), hex(late_info))
        await self.check_results("end", expected)
        self.check_records("records", records, expected_records)

    def finish(self):
        """Fail on any mismatch, the bench's own included."""
        self.faults.items += self.bench.faults
        self.bench.faults = []
        self.faults.finish()


def record_fields(records):
    return [(hex(record.time), record.tones, record.late, record.gap) for record in records]

