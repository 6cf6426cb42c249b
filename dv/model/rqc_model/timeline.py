"""Cycle model of the event queues and arm stages."""

from collections import deque
from dataclasses import dataclass, field

from .issue import (
    EV_MARKER,
    EV_PHASE,
    EV_PULSE,
    EV_WINDOW,
    LANE_ACQ0,
    LANE_FLUX0,
    NUM_LANES,
    NUM_QUBITS,
    TIME_MASK,
    earlier,
    global_tone,
    lane_kind,
    left_far_behind,
    mask_bits,
    tone_qubit,
    unwrap,
)

RELEASE_LEAD = 20
MIN_LEAD = 12
ENTRY_LEAD = 10
LANE_LEAD = 8
WAKE_LEAD = 8
RESULT_LATENCY = 10
# A muted window is shown no earlier than this many cycles after it leaves the arm stage
MUTED_LATENCY = 5
REBASE_LEAD = 48
WINDOW_GAP = 16
QUEUE_DEPTH = 32
ARM_DEPTH = 8
MIN_WINDOW = 32
DELAY_MAX = (1 << 11) - 1
# States of each COND_SET value; the reserved value 3 gives the set of 0
STATE_SETS = {0: frozenset({1}), 1: frozenset({2}), 2: frozenset({1, 2}), 3: frozenset({1})}


def register_state(register):
    """The state a result register holds: bit 3 is state 2, bit 0 state 1."""
    return (register >> 3 & 1) << 1 | register & 1


def in_state_set(register, state_set):
    return register_state(register) in STATE_SETS[state_set & 3]


@dataclass
class PulseInput:
    pos: int
    start: int
    length: int
    amp: int
    flat: int
    time: int


@dataclass
class WindowInput:
    """Lane inputs of one readout tone for one window."""

    pos: int
    len_m1: int
    wstart: int
    late: int
    gap: int
    first: int
    mask: int
    credit: int
    time: int
    line: int
    shown: int = None
    shot: int = 0
    delay: int = 0

    @property
    def length(self):
        return self.len_m1 + 1


@dataclass
class LaneInputs:
    """What the timeline presents to the lanes in one cycle.

    Keys: ``tone_pulse`` and ``tone_phase`` by global tone (the phase value
    is the four per-position increments), ``flux_pulse`` by channel,
    ``windows`` by readout tone (qubit), ``markers`` by feedline, and
    ``marker_counts`` the number of markers per feedline.
    """

    cycle: int
    tone_pulse: dict = field(default_factory=dict)
    tone_phase: dict = field(default_factory=dict)
    flux_pulse: dict = field(default_factory=dict)
    windows: dict = field(default_factory=dict)
    markers: set = field(default_factory=set)
    marker_counts: dict = field(default_factory=dict)

    def empty(self):
        return not (self.tone_pulse or self.tone_phase or self.flux_pulse or self.windows or self.markers)


@dataclass
class Report:
    """An error event of the timeline: LATE, UNRESOLVED, REPLACED or WINDOW_GAP."""

    name: str
    cycle: int
    lane: int
    qubit: int = 0
    time: int = 0


@dataclass
class _Armed:
    event: object
    release: int
    leave: int
    late: bool
    shot: int = 0


class Timeline:
    """The 24 queues and arm stages, stepped one cycle at a time.

    Cycles are numbered as ``timebase >> 2``. ``write(cycle, event)`` is a
    queue write in that cycle; the entry can be released from cycle
    ``cycle + write_latency`` on. ``step(cycle, results)`` runs one cycle with
    ``results`` the 16 result registers as seen in that cycle, and returns the
    ``LaneInputs`` presented to the lanes in that cycle. Steps must be
    consecutive, and every write of a cycle must come before its step.

    With ``room_after_leave`` an arm slot that empties in a cycle can take a
    release in the same cycle.

    A queue's last released time and a readout tone's window limit are
    forgotten at the end of a cycle whose timebase has left them far behind,
    unless a release or window of that cycle sets them anew. ``move`` jumps
    the timebase, as a testbench does that deposits a new value.
    """

    def __init__(self, write_latency=1, room_after_leave=False, strict_depth=True):
        self.write_latency = write_latency
        self.room_after_leave = room_after_leave
        self.strict_depth = strict_depth
        self.queues = [deque() for _ in range(NUM_LANES)]
        self.arm = [[] for _ in range(NUM_LANES)]
        self.last_time = [None] * NUM_LANES
        self.window_limit = [None] * NUM_QUBITS
        self.window_shown = [None] * NUM_QUBITS
        self.shot_parity = [0, 0]
        self.pending = {}
        self.late_count = [0] * NUM_LANES
        self.unresolved_count = [0] * NUM_LANES
        self.late_info = None
        self.reports = []
        self.released = []
        self.depth_overflows = []
        self.cycle = None
        self.writes = 0

    def write(self, cycle, event):
        if self.cycle is not None and cycle < self.cycle:
            raise ValueError(f"write in cycle {cycle} after step {self.cycle}")
        queue = self.queues[event.lane]
        if queue and queue[-1][0] > cycle:
            raise ValueError("writes to one queue must come in cycle order")
        queue.append((cycle, event))
        self.writes += 1

    def idle(self):
        """Queues, arm stages and the presentation register all empty."""
        return not any(self.queues) and not any(self.arm) and not self.pending

    def move(self, cycle):
        """The timebase jumps, and the next step is ``cycle``.

        Arm stages and lane inputs hold absolute cycles, so they must be empty.
        """
        if any(self.arm) or self.pending:
            raise ValueError(f"timebase moved to cycle {cycle} with events in the arm stages")
        self.cycle = cycle - 1

    def step(self, cycle, results):
        if self.cycle is not None and cycle != self.cycle + 1:
            raise ValueError(f"step {cycle} after step {self.cycle}")
        self.cycle = cycle
        forgotten = self._left_behind(4 * cycle)
        self._set_now = set()

        leaving = []
        self._left_now = [0] * NUM_LANES
        for lane in range(NUM_LANES):
            held = [item for item in self.arm[lane] if item.leave == cycle]
            if held:
                leaving.append((lane, held))
                self._left_now[lane] = len(held)
                self.arm[lane] = [item for item in self.arm[lane] if item.leave != cycle]
        if leaving:
            self.pending[cycle + ENTRY_LEAD - LANE_LEAD] = self._decide(cycle, leaving, results)

        for lane in range(NUM_LANES):
            self._release(cycle, lane)
            self._check_depth(cycle, lane)

        for kind, index in forgotten - self._set_now:
            if kind == "lane":
                self.last_time[index] = None
            else:
                self.window_limit[index] = None
        return self.pending.pop(cycle, LaneInputs(cycle))

    def _left_behind(self, timebase):
        """Remembered times that the timebase of this cycle has left far behind."""
        lanes = {("lane", lane) for lane, time in enumerate(self.last_time)
                 if time is not None and left_far_behind(timebase, time)}
        tones = {("tone", qubit) for qubit, time in enumerate(self.window_limit)
                 if time is not None and left_far_behind(timebase, time)}
        return lanes | tones

    def _release(self, cycle, lane):
        queue = self.queues[lane]
        if not queue:
            return
        written, event = queue[0]
        due = self._due_cycle(event)
        if cycle < written + self.write_latency or cycle < due - RELEASE_LEAD:
            return
        if self.room_after_leave:
            held = len(self.arm[lane])
        else:
            held = len(self.arm[lane]) + self._left_now[lane]
        if held >= ARM_DEPTH:
            return
        queue.popleft()
        late = False
        if event.type != EV_MARKER:
            previous = self.last_time[lane]
            late = cycle > due - MIN_LEAD or (previous is not None and earlier(event.time, previous))
        self.last_time[lane] = event.time
        self._set_now.add(("lane", lane))
        leave = max(due - ENTRY_LEAD, cycle + 1)
        if event.type == EV_MARKER and self.arm[lane]:
            # A marker never passes an event queued before it, even one with a later time
            leave = max(leave, max(item.leave for item in self.arm[lane]))
        if event.type == EV_WINDOW:
            # nor a window an older window of one of its tones
            older = [item.leave for item in self.arm[lane] if item.event.type == EV_WINDOW and item.event.tones & event.tones]
            leave = max([leave] + [cycle + 1 for cycle in older])
        shot = 0
        if lane >= LANE_ACQ0:
            # A window takes the shot parity of its place in line, which each marker flips
            shot = self.shot_parity[lane - LANE_ACQ0]
            if event.type == EV_MARKER:
                self.shot_parity[lane - LANE_ACQ0] ^= 1
        self.arm[lane].append(_Armed(event, cycle, leave, late, shot))
        self.released.append((cycle, event, late))
        if late:
            self.late_count[lane] += 1
            if self.late_info is None:
                self.late_info = (event.time, lane)
            self.reports.append(Report("LATE", cycle, lane, time=event.time))

    def _due_cycle(self, event):
        """Cycle of the event's time, taken as the one nearest the current cycle."""
        return unwrap(event.time, 4 * self.cycle) >> 2

    def _check_depth(self, cycle, lane):
        held = sum(1 for written, _ in self.queues[lane] if written <= cycle)
        if held > QUEUE_DEPTH:
            if self.strict_depth:
                raise ValueError(f"queue {lane} holds {held} entries in cycle {cycle}")
            self.depth_overflows.append((cycle, lane, held))

    def _decide(self, cycle, leaving, results):
        inputs = LaneInputs(cycle + ENTRY_LEAD - LANE_LEAD)
        for lane, items in leaving:
            kind = lane_kind(lane)
            pulses = {}
            for item in items:
                event = item.event
                if event.type == EV_MARKER:
                    inputs.markers.add(lane - LANE_ACQ0)
                    inputs.marker_counts[lane - LANE_ACQ0] = inputs.marker_counts.get(lane - LANE_ACQ0, 0) + 1
                    continue
                if event.type == EV_WINDOW:
                    self._window(cycle, lane, item, inputs)
                    continue
                if item.late:
                    continue
                tones = self._condition(cycle, lane, event, results)
                for tone in mask_bits(tones):
                    if event.type == EV_PHASE:
                        key = global_tone(lane, tone)
                        increments = inputs.tone_phase.setdefault(key, [0, 0, 0, 0])
                        increments[event.position] = (increments[event.position] + event.phase) & 0xFFFF
                    elif event.type == EV_PULSE:
                        if tone in pulses:
                            self.reports.append(Report("REPLACED", cycle, lane, tone_qubit(lane, tone), event.time))
                        pulses[tone] = event
            for tone, event in pulses.items():
                pulse = PulseInput(event.position, event.start, event.length, event.amp, event.flat, event.time)
                if kind == "flux":
                    inputs.flux_pulse[lane - LANE_FLUX0] = pulse
                else:
                    inputs.tone_pulse[global_tone(lane, tone)] = pulse
        return inputs

    def _condition(self, cycle, lane, event, results):
        """Tones of the event that pass; counts an unresolved event once."""
        if not event.cond_en:
            return event.tones
        passing = 0
        unresolved = []
        for tone in mask_bits(event.tones):
            qubit = tone_qubit(lane, tone) if event.cond_own else event.cond_qubit
            register = results[qubit]
            if (register >> 8) & 0xFF != event.cond_seq:
                unresolved.append(qubit)
            elif in_state_set(register, event.cond_set) == bool(event.cond_pol):
                passing |= 1 << tone
        if unresolved:
            self.unresolved_count[lane] += 1
            self.reports.append(Report("UNRESOLVED", cycle, lane, unresolved[0], event.time))
        return passing

    def _window(self, cycle, lane, item, inputs):
        """A window leaving in ``cycle``.

        The gap rule goes by queued times and lengths against every earlier
        window of the tone. A window held past C - 10 behind an older window
        of its tones is late on every tone, unless the gap mutes it on all of
        them. A late or gap-muted window takes no samples and is shown in
        RESULT from max(W + 10, leave + 5, previous shown + 1), so every tone
        completes its windows in queue order.
        """
        event = item.event
        line = lane - LANE_ACQ0
        length = max(event.win_len, MIN_WINDOW - 1) + 1
        first = mask_bits(event.tones)[0] if event.tones else 0
        due = self._due_cycle(event)
        last_cycle = (4 * due + event.position + length - 1) >> 2
        # Cycles after C - 8 at which the window reaches the lane
        delay = min(cycle + ENTRY_LEAD - due, DELAY_MAX)
        gaps = {}
        for tone in mask_bits(event.tones):
            limit = self.window_limit[8 * line + tone]
            gaps[tone] = limit is not None and earlier(event.time, limit)

        held = cycle != due - ENTRY_LEAD
        if held and not item.late and not all(gaps.values()):
            item.late = True
            self.late_count[lane] += 1
            if self.late_info is None:
                self.late_info = (event.time, lane)
            self.reports.append(Report("LATE", cycle, lane, time=event.time))

        for tone in mask_bits(event.tones):
            qubit = 8 * line + tone
            limit = self.window_limit[qubit]
            gap = gaps[tone]
            if gap:
                self.reports.append(Report("WINDOW_GAP", cycle, lane, qubit, event.time))
            free = (event.time + length + WINDOW_GAP) & TIME_MASK
            if limit is None or earlier(limit, free):
                self.window_limit[qubit] = free
                self._set_now.add(("tone", qubit))
            shown = last_cycle + RESULT_LATENCY
            if item.late or gap:
                previous = self.window_shown[qubit]
                shown = max(shown, cycle + MUTED_LATENCY, -1 if previous is None else previous + 1)
            self.window_shown[qubit] = shown
            inputs.windows[qubit] = WindowInput(
                pos=event.position,
                len_m1=length - 1,
                wstart=event.win_wstart,
                late=int(item.late),
                gap=int(gap),
                first=int(tone == first),
                mask=event.tones,
                credit=event.win_credit,
                time=event.time,
                line=line,
                shown=shown,
                shot=item.shot,
                delay=delay,
            )
