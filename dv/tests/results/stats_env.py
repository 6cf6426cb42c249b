"""Testbench of the results statistics: per-cycle traffic, register bus and the snapshot reader."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge

from rqc_model.stats import HIST_BINS, QUBITS, TONES, Report, Stats, hist_cfg_word

BASE = 0x04000
SHOT_COUNT = BASE + 0x118
HIST_CFG = BASE + 0x120
SNAPSHOT = BASE + 0x128
SNAP_SHOTS = BASE + 0x130
EXCITED = BASE + 0x200
IQ = BASE + 0x400
HISTOGRAM = 0x06000

TAKE = 1
CLEAR = 2
READY = 1
BUSY = 2
SWEEP_CYCLES = 512
CORE_STOPPED = 0
CORE_RUNNING = 1


class Access:
    def __init__(self, addr, write, data, strobe):
        self.addr = addr
        self.write = write
        self.data = data
        self.strobe = strobe
        self.cycle = None
        self.done = Event()
        self.rdata = None


class StatsBench:
    """Drives one cycle at a time and keeps the model in step with the block."""

    def __init__(self, dut):
        self.dut = dut
        self.model = Stats()
        self.cycle = 0
        self.traffic = iter(())
        self.traffic_done = Event()
        self.restart = False
        self.accesses = deque()
        self.current = None
        self.core_reset_cycles = 0
        self.reset_cycles = 0
        # core STOPPED or HALTED with the block drained, as the test sets it
        self.drained = False
        # feedline counts at the last reset, where the shot parity restarts
        self.parity_base = [0, 0]

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        self._idle()
        dut.rb_res_req.value = 0
        dut.rb_we.value = 0
        dut.rb_addr.value = 0
        dut.rb_wdata.value = 0
        dut.rb_wstrb.value = 0
        dut.credit_take.value = 0
        dut.version.value = 0
        dut.test_mode.value = 0
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        self.model.reset()
        self.cycle = 0
        cocotb.start_soon(self._run())

    def _idle(self):
        for name in ("res_valid", "res_bit", "res_late", "res_gap", "res_time", "res_record_next", "res_record_gap_next",
                     "res_mask", "res_credit", "res_marker", "res_i", "res_q", "res_shot", "res_marker_shot",
                     "res_leaked"):
            getattr(self.dut, name).value = 0
        self._drive_core()

    def _drive_core(self):
        self.dut.core_state.value = CORE_STOPPED if self.drained else CORE_RUNNING
        self.dut.drained.value = int(self.drained)

    def parity(self, line, shot):
        return (shot - self.parity_base[line]) & 1

    def _drive(self, reports, markers):
        valid = bit = late = gap = shot = marker_shot = 0
        value_i = value_q = 0
        counts = self.model.line_count
        for qubit, report in reports.items():
            line = qubit // TONES
            shot |= self.parity(line, counts[line] if report.shot is None else report.shot) << qubit
            valid |= 1 << qubit
            bit |= report.bit << qubit
            late |= report.late << qubit
            gap |= report.gap << qubit
            value_i |= (report.i & 0xFFFFFFFF) << (32 * qubit)
            value_q |= (report.q & 0xFFFFFFFF) << (32 * qubit)
        dut = self.dut
        dut.res_valid.value = valid
        dut.res_bit.value = bit
        dut.res_late.value = late
        dut.res_gap.value = gap
        dut.res_i.value = value_i
        dut.res_q.value = value_q
        dut.res_shot.value = shot
        for line in markers:
            marker_shot |= self.parity(line, counts[line]) << line
        dut.res_marker_shot.value = marker_shot
        dut.res_marker.value = sum(1 << line for line in markers)

    async def _run(self):
        dut = self.dut
        idle = ({}, ())
        while True:
            # the inputs set here are taken at the next rising edge
            if self.restart:
                self.restart = False
                self.model.reset()
                self.parity_base = [0, 0]
                self.cycle = 0

            if self.current is not None and self.current.cycle < self.cycle and int(dut.rb_res_ack.value):
                self.current.rdata = int(dut.rb_res_rdata.value)
                self.current.done.set()
                self.current = None
                dut.rb_res_req.value = 0
            elif self.current is None and self.accesses and not self.reset_cycles:
                access = self.accesses.popleft()
                access.cycle = self.cycle
                dut.rb_res_req.value = 1
                dut.rb_we.value = int(access.write)
                dut.rb_addr.value = access.addr
                dut.rb_wdata.value = access.data
                dut.rb_wstrb.value = access.strobe
                self.current = access
            else:
                dut.rb_res_req.value = 0

            self._drive_core()
            if self.reset_cycles:
                self.reset_cycles -= 1
                self.restart = self.reset_cycles == 0
                dut.rst_n.value = 0
                dut.core_rst_n.value = 0
                self._drive({}, ())
            elif self.core_reset_cycles:
                self.core_reset_cycles -= 1
                dut.rst_n.value = 1
                dut.core_rst_n.value = 0
                self._drive({}, ())
                self.model.core_reset()
                self.parity_base = list(self.model.line_count)
                self.model.step(drained=self.drained)
                self.cycle += 1
            else:
                dut.rst_n.value = 1
                dut.core_rst_n.value = 1
                item = next(self.traffic, None)
                if item is None:
                    self.traffic_done.set()
                    item = idle
                reports, markers = item
                self._drive(reports, markers)
                self.model.step(reports, markers, drained=self.drained)
                self.cycle += 1
            await FallingEdge(dut.clk)

    # Traffic

    def play(self, traffic):
        """Traffic is an iterator of (reports, markers) per cycle; idle after it."""
        self.traffic_done.clear()
        self.traffic = iter(traffic)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_traffic(self):
        """Until the traffic has run out."""
        await self.traffic_done.wait()
        await FallingEdge(self.dut.clk)

    async def core_reset(self, cycles=4):
        self.core_reset_cycles = cycles
        while self.core_reset_cycles:
            await FallingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def reset(self, cycles=3):
        """rst_n for some cycles, in the middle of whatever traffic is playing."""
        self.accesses.clear()
        self.current = None
        self.traffic = iter(())
        self.reset_cycles = cycles
        while self.reset_cycles or self.restart:
            await FallingEdge(self.dut.clk)

    # Register bus

    async def access(self, addr, write=False, data=0, strobe=0xFF):
        access = Access(addr, write, data, strobe)
        self.accesses.append(access)
        await access.done.wait()
        return access

    async def read(self, addr):
        return (await self.access(addr)).rdata

    async def write(self, addr, data, strobe=0xFF):
        """Returns the cycle in which the write was requested."""
        return (await self.access(addr, True, data, strobe)).cycle

    async def configure(self, select, count):
        await self.write(HIST_CFG, hist_cfg_word(select, count))
        self.model.configure(select, count)

    async def request(self, clear=False, poll=8, limit=20_000):
        """TAKE or CLEAR, then wait until BUSY drops. Returns (request cycle, SNAPSHOT)."""
        cycle = await self.write(SNAPSHOT, CLEAR if clear else TAKE)
        value = await self.read(SNAPSHOT)
        assert value & READY == 0, f"READY still set after the request: {value:#x}"
        await self.wait_done(cycle, value, poll, limit)
        return cycle, await self.read(SNAPSHOT)

    async def wait_done(self, cycle, value, poll=8, limit=20_000):
        """Polls SNAPSHOT until BUSY drops and checks END against the boundary rule."""
        waited = 0
        while value & BUSY:
            await self.cycles(poll)
            waited += poll
            assert waited < limit, "snapshot never finished"
            value = await self.read(SNAPSHOT)
        end = value >> 32
        assert self.model.boundary_ok(cycle, end), f"boundary {end} before the shots closed at the request"
        assert self.boundary_chosen(cycle, end), f"boundary {end} is not the rule's for any choice after the clearing"
        return value

    def boundary_chosen(self, request_cycle, end):
        """END is the rule's boundary for some cycle from the end of the histogram clearing on.

        The block chooses the boundary once the 512-cycle clearing of the
        frozen copy is done, which may start late after rst_n.
        """
        first = request_cycle + SWEEP_CYCLES - 2
        return any(self.model.boundary(choice)[0] == end for choice in range(first, self.cycle))

    async def snapshot(self, clear=False, full=True, bins=None):
        """Takes a snapshot and checks every word read against the model. Returns the expected snapshot."""
        cycle, value = await self.request(clear)
        end = value >> 32
        if clear:
            assert value & 0xFFFFFFFF == 0, f"SNAPSHOT after CLEAR reads {value:#x}"
            self.model.snapshot(cycle, end, discard=True)
            await self.check_zero()
            return None
        assert value & READY, f"READY clear after the request: {value:#x}"
        expected = self.model.snapshot(cycle, end)
        await self.check(expected, full, bins)
        return expected

    async def check(self, expected, full=True, bins=None):
        value = await self.read(SNAPSHOT)
        assert value == (expected.end << 32 | READY), f"SNAPSHOT {value:#x}, expected END {expected.end}"
        shots = await self.read(SNAP_SHOTS)
        assert shots & 0xFFFFFFFF == expected.counted, f"COUNTED {shots & 0xFFFFFFFF}, expected {expected.counted}"
        assert shots >> 32 == expected.lost, f"LOST {shots >> 32}, expected {expected.lost}"
        for qubit in range(QUBITS):
            count = await self.read(EXCITED + 8 * qubit)
            assert count == expected.excited[qubit], f"EXCITED[{qubit}] {count}, expected {expected.excited[qubit]}"
        if full:
            for qubit in range(QUBITS):
                base = IQ + 0x20 * qubit
                words = [await self.read(base + 8 * k) for k in range(4)]
                assert words[0] == expected.sum_i[qubit], f"IQ_I[{qubit}] {words[0]:#x}, expected {expected.sum_i[qubit]:#x}"
                assert words[1] == expected.sum_q[qubit], f"IQ_Q[{qubit}] {words[1]:#x}, expected {expected.sum_q[qubit]:#x}"
                assert words[2] == expected.windows[qubit], f"IQ_WINDOWS[{qubit}] {words[2]}, expected {expected.windows[qubit]}"
                assert words[3] == 0, f"reserved IQ word of {qubit} reads {words[3]:#x}"
        numbers = range(HIST_BINS // 2) if bins is None else sorted({b // 2 for b in bins})
        for word in numbers:
            value = await self.read(HISTOGRAM + 8 * word)
            low, high = value & 0xFFFFFFFF, value >> 32
            assert low == expected.bin(2 * word), f"bin {2 * word} {low}, expected {expected.bin(2 * word)}"
            assert high == expected.bin(2 * word + 1), f"bin {2 * word + 1} {high}, expected {expected.bin(2 * word + 1)}"


    async def check_zero(self, bins=(0, 1, 2, 3)):
        """Every snapshot word but END reads zero while READY is clear."""
        assert await self.read(SNAP_SHOTS) == 0
        for qubit in range(QUBITS):
            assert await self.read(EXCITED + 8 * qubit) == 0
            assert await self.read(IQ + 0x20 * qubit) == 0
        for word in sorted({b // 2 for b in bins}):
            assert await self.read(HISTOGRAM + 8 * word) == 0


def shot_traffic(rng, shots, spacing=(4, 14), jitter=3, tones=TONES, window_chance=0.35, flag_chance=0.05,
                 lines=(0, 1), early_chance=0.0, first_shot=0):
    """Random shots on both feedlines: windows of random tones, then each feedline's marker.

    Markers of shot k on the two feedlines are at most `jitter` cycles apart,
    so neither feedline runs far ahead. Some windows report in the cycle of
    their own shot's marker, which they belong to. With early_chance, a window
    may report ahead of the marker before it, no earlier than the cycle after
    the marker two shots back, and never ahead of an earlier window of its
    tone. Shots are numbered from first_shot, the feedline counts at the start.
    """
    schedule = {}
    base = 0
    last_marker = {line: -1 for line in lines}
    before_last = {line: -1 for line in lines}
    tone_last = {}
    for number in range(shots):
        shot = first_shot + number
        base += rng.randint(*spacing)
        for line in lines:
            marker = max(base + rng.randint(0, jitter), last_marker[line] + 2)
            # nothing follows the last marker, as at the end of a program
            latest = marker - 1 if number == shots - 1 else marker
            for tone in range(tones):
                if rng.random() < window_chance:
                    qubit = TONES * line + tone
                    earliest = last_marker[line] + 1
                    if rng.random() < early_chance:
                        earliest = before_last[line] + 1
                    earliest = max(earliest, tone_last.get(qubit, -1) + 1)
                    if earliest > latest:
                        continue
                    cycle = rng.randint(earliest, latest)
                    reports, _ = schedule.setdefault(cycle, ({}, set()))
                    if qubit in reports:
                        continue
                    tone_last[qubit] = cycle
                    flagged = rng.random() < flag_chance
                    reports[qubit] = Report(bit=rng.randint(0, 1), late=int(flagged and rng.random() < 0.5),
                                            gap=int(flagged and rng.random() >= 0.5),
                                            i=rng.randint(-(1 << 31), (1 << 31) - 1),
                                            q=rng.randint(-(1 << 31), (1 << 31) - 1),
                                            shot=shot if early_chance else None)
            schedule.setdefault(marker, ({}, set()))[1].add(line)
            before_last[line] = last_marker[line]
            last_marker[line] = marker
    for cycle in range(max(schedule) + 1 if schedule else 0):
        reports, markers = schedule.get(cycle, ({}, set()))
        yield reports, tuple(sorted(markers))


def shots_of_bits(bit_list, gap=1):
    """Shots whose bits are given, one every `gap` cycles.

    A shot's windows report in the cycle of its own markers, so with a gap of
    one a shot closes every cycle.
    """
    for bits in bit_list:
        reports = {qubit: Report(bit=1) for qubit in range(QUBITS) if bits >> qubit & 1}
        yield reports, (0, 1)
        for _ in range(gap - 1):
            yield {}, ()
