"""Quantum issue: issue-FIFO entries to per-queue events."""

from dataclasses import dataclass, field

from .asm import OpEntry
from .isa import KIND_ADVANCE, KIND_HALT, KIND_MASK, KIND_OP, KIND_SHOT

NUM_QUBITS = 16
NUM_LANES = 24
NUM_MASK_REGISTERS = 8
LANE_XY0 = 0
LANE_RO0 = 4
LANE_FLUX0 = 6
LANE_ACQ0 = 22
TIME_MASK = (1 << 48) - 1
SEQ_MASK = 0xFF
RECORD_DEPTH = 32

EV_PULSE = 0
EV_PHASE = 1
EV_WINDOW = 2
EV_MARKER = 3
EV_NAMES = {EV_PULSE: "pulse", EV_PHASE: "phase", EV_WINDOW: "window", EV_MARKER: "marker"}

# Queue entry layout: (low bit, width)
ENTRY_TIME = (80, 48)
ENTRY_FIELDS = {
    "type": (78, 2),
    "tones": (70, 8),
    "cond_en": (69, 1),
    "cond_own": (68, 1),
    "cond_pol": (67, 1),
    "cond_qubit": (63, 4),
    "cond_seq": (55, 8),
    "cond_set": (51, 2),
}
PULSE_FIELDS = {"start": (0, 11), "length": (11, 12), "amp": (23, 16), "flat": (39, 12)}
PHASE_FIELDS = {"phase": (0, 16)}
WINDOW_FIELDS = {"win_len": (0, 12), "win_wstart": (12, 10), "win_credit": (22, 1)}
TYPE_FIELDS = {EV_PULSE: PULSE_FIELDS, EV_PHASE: PHASE_FIELDS, EV_WINDOW: WINDOW_FIELDS, EV_MARKER: {}}


def lane_kind(lane):
    if lane < LANE_RO0:
        return "xy"
    if lane < LANE_FLUX0:
        return "ro"
    if lane < LANE_ACQ0:
        return "flux"
    return "acq"


def tone_qubit(lane, tone):
    """Qubit driven by tone ``tone`` of lane ``lane`` (its own qubit)."""
    kind = lane_kind(lane)
    if kind == "xy":
        return 4 * (lane - LANE_XY0) + tone
    if kind == "ro":
        return 8 * (lane - LANE_RO0) + tone
    if kind == "acq":
        return 8 * (lane - LANE_ACQ0) + tone
    return lane - LANE_FLUX0


def global_tone(lane, tone):
    """Global tone number of a tone-synthesis lane's tone."""
    kind = lane_kind(lane)
    if kind == "xy":
        return tone_qubit(lane, tone)
    if kind == "ro":
        return 16 + tone_qubit(lane, tone)
    raise ValueError(f"lane {lane} has no global tones")


def mask_bits(mask):
    return [bit for bit in range(16) if mask >> bit & 1]


# Time order
# Times are 48-bit sample counts, ordered by their difference as a signed 48-bit number.


def time_diff(first, second):
    """``first - second`` as a signed 48-bit number."""
    return ((first - second + (1 << 47)) & TIME_MASK) - (1 << 47)


def earlier(first, second):
    return time_diff(first, second) < 0


def later_time(first, second):
    return second if earlier(first, second) else first


def unwrap(time, reference):
    """The time nearest ``reference`` whose low 48 bits are ``time``."""
    return reference + time_diff(time, reference)


def high_ahead(timebase, time):
    """How far bits 47:32 of the timebase run ahead of the time's, modulo 2^16."""
    return (((timebase & TIME_MASK) >> 32) - ((time & TIME_MASK) >> 32)) & 0xFFFF


def left_far_behind(timebase, time, least=2):
    """True in a cycle whose timebase has left a remembered time far behind.

    Bits 47:32 of the timebase run ``least`` to 2^15 - 1 ahead of the time's,
    modulo 2^16. From the next cycle on the time no longer counts. Issue pulls
    the cursor up from ``least`` = 3.
    """
    return least <= high_ahead(timebase, time) < 1 << 15


# A testbench that stands in for a long idle moves the timebase in hops of at
# most a quarter of its range, so every remembered time passes through the
# range in which it is left far behind, as with the real timebase.
TIMEBASE_HOP = 1 << 46


def next_hop(now, target):
    """The next timebase value on the way from ``now`` forward to ``target``."""
    return (now + min((target - now) & TIME_MASK, TIMEBASE_HOP)) & TIME_MASK


@dataclass
class QueueEvent:
    """A queue entry plus where it came from.

    ``step`` is the issue step that wrote it (steps take one cycle each, in
    order), ``op`` the index of its operation among the FIFO entries.
    """

    lane: int
    time: int
    type: int
    tones: int = 0
    cond_en: int = 0
    cond_own: int = 0
    cond_pol: int = 0
    cond_qubit: int = 0
    cond_seq: int = 0
    cond_set: int = 0
    start: int = 0
    length: int = 0
    amp: int = 0
    flat: int = 0
    phase: int = 0
    win_len: int = 0
    win_wstart: int = 0
    win_credit: int = 0
    step: int = field(default=-1, compare=False)
    op: int = field(default=-1, compare=False)

    @property
    def cycle(self):
        return self.time >> 2

    @property
    def position(self):
        return self.time & 3

    def encode(self):
        """128-bit queue entry with every undefined bit zero."""
        value = (self.time & TIME_MASK) << ENTRY_TIME[0]
        layout = dict(ENTRY_FIELDS)
        layout.update(TYPE_FIELDS[self.type])
        for name, (low, width) in layout.items():
            item = getattr(self, name)
            if not 0 <= item < (1 << width):
                raise ValueError(f"{name}={item} does not fit in {width} bits")
            value |= item << low
        return value

    @classmethod
    def decode(cls, lane, value):
        event = cls(lane=lane, time=(value >> ENTRY_TIME[0]) & TIME_MASK, type=(value >> 78) & 3)
        layout = dict(ENTRY_FIELDS)
        layout.update(TYPE_FIELDS[event.type])
        for name, (low, width) in layout.items():
            setattr(event, name, (value >> low) & ((1 << width) - 1))
        return event

    def care_mask(self, state_set=False):
        """Entry bits that the specification defines for this event.

        Condition fields of an unconditional event, the qubit of an own-qubit
        condition, the tone mask of a shot marker and payload bits outside the
        type's fields are free, so a unit test compares under this mask.
        The state set is compared only with ``state_set``, and then in every
        event: issue copies COND_SET into each pulse and phase update of the
        operation, conditional or not, and writes zero in windows and markers.
        """
        mask = TIME_MASK << ENTRY_TIME[0]
        names = ["type", "cond_en"]
        if self.type != EV_MARKER:
            names.append("tones")
        if self.cond_en:
            names += ["cond_own", "cond_pol", "cond_seq"]
            if not self.cond_own:
                names.append("cond_qubit")
        if state_set:
            names.append("cond_set")
        for name in names:
            low, width = ENTRY_FIELDS[name]
            mask |= ((1 << width) - 1) << low
        for low, width in TYPE_FIELDS[self.type].values():
            mask |= ((1 << width) - 1) << low
        return mask

    def matches(self, value, state_set=False):
        """True when a 128-bit entry equals this event on every defined bit."""
        mask = self.care_mask(state_set)
        return (int(value) & mask) == (self.encode() & mask)

    def __repr__(self):
        text = f"{EV_NAMES[self.type]}(lane {self.lane}, t={self.time}, tones=0x{self.tones:x}"
        if self.cond_en:
            target = "own" if self.cond_own else f"q{self.cond_qubit}"
            text += f", if {target}=={self.cond_pol} seq {self.cond_seq} set {self.cond_set}"
        elif self.cond_set:
            text += f", set {self.cond_set}"
        if self.type == EV_PULSE:
            text += f", start={self.start}, len={self.length}, amp=0x{self.amp:x}, flat={self.flat}"
        elif self.type == EV_PHASE:
            text += f", inc=0x{self.phase:x}"
        elif self.type == EV_WINDOW:
            text += f", len-1={self.win_len}, wstart={self.win_wstart}, credit={self.win_credit}"
        return text + ")"


@dataclass
class Step:
    """One issue cycle: the events written to their queues together."""

    index: int
    fifo_index: int
    events: list = field(default_factory=list)


@dataclass
class Report:
    """An error event raised by issue (DUP_QUBIT or RECORD_DROP)."""

    name: str
    fifo_index: int
    qubit: int = 0
    lane: int = 0


@dataclass
class ShotBoundary:
    fifo_index: int
    step: int
    time: int
    credits: int
    floor: int = 0
    after: int = 0


class Issue:
    """Quantum issue of the specification, one FIFO entry at a time.

    ``table`` is the active opcode table (256 entries, OpEntry or 256-bit
    integers); a commit replaces it through ``set_table``. ``cursor`` is the
    value RUN loaded (CURSOR_START). ``credits`` is the number of free record
    credits; the caller returns credits with ``return_credit`` as the host
    pops records. ``shot_hook(issue, boundary)``, if given, runs after a shot
    marker is written, where the caller can commit and rebase the cursor,
    which it must set to no less than its current value.
    """

    def __init__(self, table, cursor=0, credits=RECORD_DEPTH, shot_hook=None):
        self.set_table(table)
        self.masks = [0] * NUM_MASK_REGISTERS
        self.issued = [0] * NUM_QUBITS
        self.cursor = cursor & TIME_MASK
        self.credits = credits
        self.shot_hook = shot_hook
        self.steps = []
        self.reports = []
        self.shots = []
        self.entries = 0
        self.bundle_mask = 0
        self.op_index = -1

    def set_table(self, table):
        table = list(table)
        if len(table) != 256:
            raise ValueError("the opcode table has 256 entries")
        self.table = [entry if isinstance(entry, OpEntry) else OpEntry.decode(int(entry)) for entry in table]

    def reset(self):
        """Core reset: mask registers, cursor and issued counts clear."""
        self.masks = [0] * NUM_MASK_REGISTERS
        self.issued = [0] * NUM_QUBITS
        self.cursor = 0
        self.bundle_mask = 0

    def start(self, cursor):
        """RUN: the cursor takes CURSOR_START."""
        self.cursor = cursor & TIME_MASK
        self.bundle_mask = 0

    def return_credit(self, count=1):
        self.credits += count

    def expand(self, entries):
        """Push every entry; return the steps they made."""
        steps = []
        for entry in entries:
            steps += self.push(entry)
        return steps

    def push(self, entry):
        index = self.entries
        self.entries += 1
        kind = entry.kind
        if kind == KIND_ADVANCE:
            self.cursor = (self.cursor + entry.data) & TIME_MASK
            self.bundle_mask = 0
            return []
        if kind == KIND_MASK:
            self.masks[(entry.data >> 16) & 7] = entry.data & 0xFFFF
            return []
        if kind == KIND_HALT:
            return []
        if kind == KIND_SHOT:
            return self._shot(index)
        if kind == KIND_OP:
            return self._operation(index, entry.data)
        raise ValueError(f"unknown FIFO kind {kind}")

    def events(self):
        return [event for step in self.steps for event in step.events]

    def queues(self):
        """Events per lane in queue order."""
        result = {lane: [] for lane in range(NUM_LANES)}
        for event in self.events():
            result[event.lane].append(event)
        return result

    def _new_step(self, fifo_index, events):
        step = Step(len(self.steps), fifo_index, events)
        for event in events:
            event.step = step.index
            event.op = fifo_index
        self.steps.append(step)
        return step

    def _shot(self, index):
        events = [QueueEvent(lane=LANE_ACQ0 + line, time=self.cursor, type=EV_MARKER) for line in range(2)]
        step = self._new_step(index, events)
        boundary = ShotBoundary(index, step.index, self.cursor, self.credits)
        self.shots.append(boundary)
        if self.shot_hook is not None:
            before = self.cursor
            self.shot_hook(self, boundary)
            if earlier(self.cursor, before):
                raise ValueError("a shot boundary never moves the cursor back")
        boundary.after = self.cursor
        return [step]

    def _operation(self, index, word):
        opcode = word >> 24
        if word >> 23 & 1:
            mask = (word >> 7) & 0xFFFF
        else:
            mask = self.masks[(word >> 7) & 7]
        shared = mask & self.bundle_mask
        if shared:
            self.reports.append(Report("DUP_QUBIT", index, qubit=mask_bits(shared)[0]))
            return []
        self.bundle_mask |= mask
        entry = self.table[opcode]
        time = self.cursor
        cond = {
            "en": word >> 6 & 1,
            "own": word >> 5 & 1,
            "pol": word >> 4 & 1,
            "qubit": word & 0xF,
        }

        steps = []
        if entry.xy_phase_en:
            groups = {}
            for line in range(4):
                tones = (mask >> (4 * line)) & 0xF
                if tones:
                    groups[LANE_XY0 + line] = self._split(LANE_XY0 + line, tones, cond)
            phase = {lane: {"phase": entry.xy_phase, "cond_set": entry.cond_set} for lane in groups}
            for events in _interleave_fields(groups, time, phase, EV_PHASE):
                steps.append(self._new_step(index, events))

        groups = {}
        fields = {}
        if entry.xy_pulse_en:
            for line in range(4):
                tones = (mask >> (4 * line)) & 0xF
                if tones:
                    lane = LANE_XY0 + line
                    groups[lane] = self._split(lane, tones, cond)
                    fields[lane] = _pulse(entry.xy_start, entry.xy_len, entry.xy_amp, entry.xy_flat, entry.cond_set)
        if entry.flux_en:
            for qubit in mask_bits(mask):
                lane = LANE_FLUX0 + qubit
                groups[lane] = self._split(lane, 1, cond)
                fields[lane] = _pulse(entry.flux_start, entry.flux_len, entry.flux_amp, entry.flux_flat, entry.cond_set)
        if entry.ro_en:
            for line in range(2):
                tones = (mask >> (8 * line)) & 0xFF
                if tones:
                    lane = LANE_RO0 + line
                    groups[lane] = self._split(lane, tones, cond)
                    fields[lane] = _pulse(entry.ro_start, entry.ro_len, entry.ro_amp, entry.ro_flat, entry.cond_set)
        pulse_steps = _interleave_fields(groups, time, fields)

        windows = []
        if entry.acq_en:
            for line in range(2):
                tones = (mask >> (8 * line)) & 0xFF
                if not tones:
                    continue
                credit = 1 if self.credits > 0 else 0
                if credit:
                    self.credits -= 1
                else:
                    self.reports.append(Report("RECORD_DROP", index, qubit=8 * line, lane=LANE_ACQ0 + line))
                windows.append(
                    QueueEvent(
                        lane=LANE_ACQ0 + line,
                        time=(time + entry.acq_delay) & TIME_MASK,
                        type=EV_WINDOW,
                        tones=tones,
                        win_len=entry.acq_len,
                        win_wstart=entry.acq_wstart,
                        win_credit=credit,
                    )
                )
                for tone in mask_bits(tones):
                    qubit = 8 * line + tone
                    self.issued[qubit] = (self.issued[qubit] + 1) & SEQ_MASK

        if windows:
            if pulse_steps:
                pulse_steps[0] += windows
            else:
                pulse_steps = [windows]
        for events in pulse_steps:
            steps.append(self._new_step(index, events))
        if not steps:
            steps.append(self._new_step(index, []))
        return steps

    def _split(self, lane, tones, cond):
        """Condition groups of one line as [(tone mask, cond fields)], lowest tone first."""
        if not cond["en"]:
            return [(tones, {})]
        if not cond["own"]:
            fields = {
                "cond_en": 1,
                "cond_pol": cond["pol"],
                "cond_qubit": cond["qubit"],
                "cond_seq": self.issued[cond["qubit"]],
            }
            return [(tones, fields)]
        by_seq = {}
        for tone in mask_bits(tones):
            seq = self.issued[tone_qubit(lane, tone)]
            by_seq[seq] = by_seq.get(seq, 0) | (1 << tone)
        groups = sorted(by_seq.items(), key=lambda item: item[1] & -item[1])
        return [(group, {"cond_en": 1, "cond_own": 1, "cond_pol": cond["pol"], "cond_seq": seq}) for seq, group in groups]


def _pulse(start, length, amp, flat, state_set):
    return {"start": start, "length": length, "amp": amp, "flat": flat, "cond_set": state_set}


def _interleave_fields(groups, time, fields, kind=EV_PULSE):
    """Step ``j`` writes the ``j``-th condition group of every lane."""
    steps = []
    depth = max((len(item) for item in groups.values()), default=0)
    for level in range(depth):
        events = []
        for lane in sorted(groups):
            if level < len(groups[lane]):
                tones, cond = groups[lane][level]
                events.append(QueueEvent(lane=lane, time=time, type=kind, tones=tones, **cond, **fields[lane]))
        steps.append(events)
    return steps
