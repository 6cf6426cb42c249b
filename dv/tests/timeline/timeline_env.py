"""Timeline unit testbench: drivers, the lane-input monitor and the model link."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from rqc_model.issue import (
    EV_MARKER,
    EV_PHASE,
    EV_PULSE,
    EV_WINDOW,
    LANE_ACQ0,
    LANE_FLUX0,
    NUM_LANES,
    NUM_QUBITS,
    TIME_MASK,
    QueueEvent,
    lane_kind,
    next_hop,
)
from rqc_model.timeline import LANE_LEAD, LaneInputs, PulseInput, Timeline, WindowInput

CLOCK_NS = 4
ENTRY_BITS = 128
WRITE_LATENCY = 3
LANE_CNT = 0x100
ERR_LATE = 3
ERR_UNRESOLVED = 4
ERR_REPLACED = 7
ERR_SYNC_IGNORED = 10
ERR_WINDOW_GAP = 12
ERR_SYNC_DONE = 13
NUM_TONES = 32
NUM_FLUX = 16
CYCLE_SPAN = 1 << 46


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


class TimelineEnv:
    """Drives rqc_timeline cycle by cycle and checks it against the model.

    Each cycle starts just after the rising edge: we read the registered
    outputs of the cycle, choose the queue writes and result registers of the
    cycle, step the model with them and compare what it presents with what
    the RTL presents.
    """

    def __init__(self, dut, seed=1, check=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Timeline(write_latency=WRITE_LATENCY)
        self.check = check
        # Off for cases the model does not cover; queue writes then go to the
        # RTL alone
        self.use_model = True
        self.results = [0] * NUM_QUBITS
        self.backlog = [deque() for _ in range(NUM_LANES)]
        self.write_chance = 1.0
        self.cycle = None
        self.wraps = 0
        self.presented = {}
        self.mismatches = []
        self.err_cycles = {}
        self.late_cycles = []
        self.results_hook = None
        self.drained_from_empty = False
        self.log = dut._log

    # Setup

    async def start(self):
        dut = self.dut
        clock = Clock(dut.clk, CLOCK_NS, unit="ns")
        clock.start()
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        dut.test_mode.value = 0
        dut.s_q_valid.value = 0
        dut.s_q_entry.value = 0
        dut.sync_in.value = 0
        dut.sync_arm.value = 0
        dut.epoch.value = 0
        dut.drained.value = 0
        dut.result_reg.value = 0
        dut.late_clear.value = 0
        dut.rb_tl_req.value = 0
        dut.rb_addr.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")

    # Stimulus

    def queue(self, event, not_before=0):
        """Write ``event`` to its queue as soon as allowed, from cycle ``not_before``."""
        self.backlog[event.lane].append((not_before, event))

    def pending(self):
        return any(self.backlog)

    # One cycle

    async def step(self):
        """Run one cycle, then wait for the next edge.

        The cycle is counted on past the wrap of the 48-bit timebase, so the
        model sees times that only grow and events can be queued with times
        above 2^48, which the queue entry keeps modulo 2^48.
        """
        dut = self.dut
        raw = int(dut.timebase.value.to_unsigned()) >> 2
        if self.cycle is None:
            self.wraps = 0
        elif raw == 0 and self.cycle % CYCLE_SPAN == CYCLE_SPAN - 1:
            self.wraps += 1
        cycle = raw + self.wraps * CYCLE_SPAN
        if self.cycle is not None and cycle != self.cycle + 1:
            raise AssertionError(f"timebase jumped from cycle {self.cycle} to {cycle}")
        self.cycle = cycle

        seen = self.read_lanes(cycle)
        wake = int(dut.lane_wake.value.to_unsigned())
        start = int(dut.lane_start.value.to_unsigned())
        err = int(dut.err_set.value.to_unsigned())
        for bit in (ERR_LATE, ERR_UNRESOLVED, ERR_REPLACED, ERR_WINDOW_GAP, ERR_SYNC_IGNORED):
            if err >> bit & 1:
                self.err_cycles.setdefault(bit, []).append(cycle)
        # SYNC_DONE leaves on its own pulse, and its err_set bit stays clear
        if int(dut.sync_done_pulse.value):
            self.err_cycles.setdefault(ERR_SYNC_DONE, []).append(cycle)

        # Queue writes of this cycle
        ready = int(dut.s_q_ready.value.to_unsigned())
        valid = 0
        entries = 0
        for lane in range(NUM_LANES):
            backlog = self.backlog[lane]
            if not backlog or not ready >> lane & 1:
                continue
            not_before, event = backlog[0]
            if cycle < not_before or self.rng.random() > self.write_chance:
                continue
            backlog.popleft()
            valid |= 1 << lane
            entries |= event.encode() << (lane * ENTRY_BITS)
            if self.use_model:
                self.model.write(cycle, event)
        dut.s_q_valid.value = valid
        dut.s_q_entry.value = entries

        # Result registers seen in this cycle
        if self.results_hook is not None:
            self.results_hook(self, cycle)
        dut.result_reg.value = pack(self.results, 16)
        if self.drained_from_empty:
            dut.drained.value = int(dut.timeline_empty.value)

        if self.use_model:
            expected = self.model.step(cycle, list(self.results))
            if not expected.empty():
                self.presented[cycle] = expected
            if self.check:
                self.compare(cycle, expected, seen, wake, start)

        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def move_timebase(self, value, settle=3):
        """Move the timebase forward to ``value`` while the timeline idles, as if it had run there.

        Each jump deposits a new value into the timebase register, so the next
        edge steps from it. A jump covers at most 2^46 samples and is followed
        by ``settle`` cycles, so every remembered time that the real timebase
        would leave far behind on the way is seen in that range for a cycle
        at least. The checkers that follow the timebase from edge to edge are
        told of the jumps. Cycles are numbered from each new value on, and the
        model, which knows nothing of the jumps, must be off.
        """
        dut = self.dut
        assert not self.use_model, "the model cannot follow a moved timebase"
        assert not self.pending() and int(dut.timeline_empty.value), "timebase moved with events queued"
        flags = [dut.u_timeline_chk.time_moved]
        flags += [dut.g_lane[lane].u_queue.u_queue_formal_twin.time_moved for lane in range(NUM_LANES)]
        for flag in flags:
            flag.value = 1
        target = value & TIME_MASK & ~3
        while True:
            stop = next_hop(int(dut.u_timebase.timebase_reg.value.to_unsigned()), target)
            dut.u_timebase.timebase_reg.value = stop
            await Timer(1, unit="ps")
            self.cycle = None
            await self.run(settle)
            if stop == target:
                break
        for flag in flags:
            flag.value = 0

    async def drain(self, limit=4000):
        """Run until every event is written and the model is idle."""
        for _ in range(limit):
            if not self.pending() and self.model.idle():
                break
            await self.step()
        else:
            raise AssertionError("timeline did not drain")
        await self.run(4)

    # Monitor

    def read_lanes(self, cycle):
        dut = self.dut
        seen = LaneInputs(cycle)
        value = {name: int(getattr(dut, name).value.to_unsigned()) for name in (
            "tone_pulse_valid", "tone_pulse_pos", "tone_pulse_start", "tone_pulse_len", "tone_pulse_amp",
            "tone_pulse_flat", "tone_phase_valid", "tone_phase_inc", "flux_pulse_valid", "flux_pulse_pos",
            "flux_pulse_start", "flux_pulse_len", "flux_pulse_amp", "flux_pulse_flat", "win_valid", "win_pos",
            "win_len", "win_wstart", "win_late", "win_gap", "win_first", "win_mask", "win_credit",
            "win_shot", "win_time", "win_delay", "marker_valid")}
        base = 4 * (cycle + LANE_LEAD)
        for tone in range(NUM_TONES):
            if value["tone_pulse_valid"] >> tone & 1:
                pos = field(value["tone_pulse_pos"], 2 * tone, 2)
                seen.tone_pulse[tone] = PulseInput(
                    pos, field(value["tone_pulse_start"], 11 * tone, 11), field(value["tone_pulse_len"], 12 * tone, 12),
                    field(value["tone_pulse_amp"], 16 * tone, 16), field(value["tone_pulse_flat"], 12 * tone, 12),
                    base + pos)
            if value["tone_phase_valid"] >> tone & 1:
                seen.tone_phase[tone] = [field(value["tone_phase_inc"], 64 * tone + 16 * k, 16) for k in range(4)]
        for channel in range(NUM_FLUX):
            if value["flux_pulse_valid"] >> channel & 1:
                pos = field(value["flux_pulse_pos"], 2 * channel, 2)
                seen.flux_pulse[channel] = PulseInput(
                    pos, field(value["flux_pulse_start"], 11 * channel, 11),
                    field(value["flux_pulse_len"], 12 * channel, 12), field(value["flux_pulse_amp"], 16 * channel, 16),
                    field(value["flux_pulse_flat"], 12 * channel, 12), base + pos)
        for qubit in range(NUM_QUBITS):
            if value["win_valid"] >> qubit & 1:
                pos = field(value["win_pos"], 2 * qubit, 2)
                seen.windows[qubit] = WindowInput(
                    pos=pos, len_m1=field(value["win_len"], 12 * qubit, 12),
                    wstart=field(value["win_wstart"], 10 * qubit, 10), late=field(value["win_late"], qubit, 1),
                    gap=field(value["win_gap"], qubit, 1), first=field(value["win_first"], qubit, 1),
                    mask=field(value["win_mask"], 8 * qubit, 8), credit=field(value["win_credit"], qubit, 1),
                    time=field(value["win_time"], 48 * qubit, 48), line=qubit // 8,
                    shot=field(value["win_shot"], qubit, 1), delay=field(value["win_delay"], 11 * qubit, 11))
        for line in range(2):
            if value["marker_valid"] >> line & 1:
                seen.markers.add(line)
        return seen

    @staticmethod
    def lanes_of(inputs):
        """Lanes carrying something, and lanes starting a pulse or window."""
        wake = 0
        start = 0
        for tone in inputs.tone_pulse:
            lane = tone // 4 if tone < 16 else 4 + (tone - 16) // 8
            wake |= 1 << lane
            start |= 1 << lane
        for tone in inputs.tone_phase:
            wake |= 1 << (tone // 4 if tone < 16 else 4 + (tone - 16) // 8)
        for channel in inputs.flux_pulse:
            wake |= 1 << (LANE_FLUX0 + channel)
            start |= 1 << (LANE_FLUX0 + channel)
        for qubit in inputs.windows:
            wake |= 1 << (LANE_ACQ0 + qubit // 8)
            start |= 1 << (LANE_ACQ0 + qubit // 8)
        for line in inputs.markers:
            wake |= 1 << (LANE_ACQ0 + line)
        return wake, start

    @staticmethod
    def normalise(inputs):
        def pulse(item):
            return (item.pos, item.start, item.length, item.amp, item.flat)

        def window(item):
            return (item.pos, item.len_m1, item.wstart, item.late, item.gap, item.first, item.mask, item.credit,
                    item.time & TIME_MASK, item.shot, item.delay)

        return (
            {tone: pulse(item) for tone, item in inputs.tone_pulse.items()},
            {tone: list(item) for tone, item in inputs.tone_phase.items()},
            {channel: pulse(item) for channel, item in inputs.flux_pulse.items()},
            {qubit: window(item) for qubit, item in inputs.windows.items()},
            set(inputs.markers),
        )

    def compare(self, cycle, expected, seen, wake, start):
        want = self.normalise(expected)
        got = self.normalise(seen)
        if want != got:
            self.mismatches.append((cycle, want, got))
            if len(self.mismatches) <= 5:
                self.log.error("cycle %d: lane inputs differ\n  model %s\n  rtl   %s", cycle, want, got)
        want_wake, want_start = self.lanes_of(expected)
        if (wake, start) != (want_wake, want_start):
            self.mismatches.append((cycle, "wake/start", (want_wake, want_start), (wake, start)))
            if len(self.mismatches) <= 5:
                self.log.error("cycle %d: lane_wake %06x lane_start %06x, expected %06x %06x",
                               cycle, wake, start, want_wake, want_start)

    # Register bus

    async def read_register(self, address):
        dut = self.dut
        dut.rb_addr.value = address
        dut.rb_tl_req.value = 1
        await self.step()
        dut.rb_tl_req.value = 0
        for _ in range(4):
            if int(dut.rb_tl_ack.value):
                data = int(dut.rb_tl_rdata.value.to_unsigned())
                await self.step()
                return data
            await self.step()
        raise AssertionError("register bus read not acknowledged")

    async def lane_counts(self):
        counts = []
        for lane in range(NUM_LANES):
            word = await self.read_register(LANE_CNT + 8 * lane)
            counts.append((word & 0xFFFFFFFF, word >> 32))
        return counts

    async def check_counts(self):
        counts = await self.lane_counts()
        expected = list(zip(self.model.late_count, self.model.unresolved_count))
        assert counts == expected, f"LANE_CNT {counts}, expected {expected}"

    def check_clean(self):
        assert not self.mismatches, f"{len(self.mismatches)} mismatching cycles, first {self.mismatches[0]}"


def pulse(lane, time, tones=1, **fields):
    fields.setdefault("length", 16)
    fields.setdefault("amp", 0x1000)
    return QueueEvent(lane=lane, time=time, type=EV_PULSE, tones=tones, **fields)


def phase(lane, time, tones=1, increment=0x4000, **fields):
    return QueueEvent(lane=lane, time=time, type=EV_PHASE, tones=tones, phase=increment, **fields)


def window(line, time, tones=1, length=31, **fields):
    fields.setdefault("win_credit", 1)
    return QueueEvent(lane=LANE_ACQ0 + line, time=time, type=EV_WINDOW, tones=tones, win_len=length, **fields)


def marker(line, time):
    return QueueEvent(lane=LANE_ACQ0 + line, time=time, type=EV_MARKER)


def tones_of(lane):
    kind = lane_kind(lane)
    return {"xy": 4, "ro": 8, "flux": 1, "acq": 8}[kind]


__all__ = [
    "EV_MARKER",
    "EV_PHASE",
    "EV_PULSE",
    "EV_WINDOW",
    "ERR_LATE",
    "ERR_REPLACED",
    "ERR_SYNC_DONE",
    "ERR_SYNC_IGNORED",
    "ERR_UNRESOLVED",
    "ERR_WINDOW_GAP",
    "QueueEvent",
    "TimelineEnv",
    "marker",
    "phase",
    "pulse",
    "tones_of",
    "window",
]
