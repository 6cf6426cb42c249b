"""Shot statistics of the results unit: shot states, excited and leaked counts, histogram, IQ sums and snapshots.

The model is stepped once a cycle with that cycle's window reports and markers.
Every report names the feedline shot it belongs to in line order, so the cycle
it reports in does not matter. The cycle in which the block chooses a snapshot
boundary is not fixed to the cycle, so the caller asks for the boundary of a
given choice cycle and compares it with END.
"""

from bisect import bisect_right
from dataclasses import dataclass, field

QUBITS = 16
TONES = 8
LINES = 2
HIST_BINS = 1024
HIST_QUBITS = 10
TERNARY_QUBITS = 6
TERNARY_BINS = 3 ** TERNARY_QUBITS
HIST_TERNARY_BIT = 48
LAG_DEPTH = 16
SWEEP_CYCLES = 512
COUNT_MASK = (1 << 32) - 1
SUM_MASK = (1 << 64) - 1


def hist_bin(bits, select, count):
    """Bin of a shot's 16 bits for HIST_CFG qubits select[0..9] and count."""
    number = 0
    for k in range(min(count, HIST_QUBITS)):
        number |= (bits >> select[k] & 1) << k
    return number


def hist_bin_ternary(states, select, count):
    """Ternary bin of a shot's 16 states: the sum of state(select[k]) 3^k, COUNT above 6 acting as 6."""
    number = 0
    for k in range(min(count, TERNARY_QUBITS)):
        number += states[select[k]] * 3 ** k
    return number


def shot_bits(states):
    """Shot bits of 16 states: a bit is set for state 1 only."""
    return sum(1 << qubit for qubit, state in enumerate(states) if state == 1)


def hist_cfg_word(select, count, ternary=False):
    word = count << 40 | int(ternary) << HIST_TERNARY_BIT
    for k, qubit in enumerate(select):
        word |= (qubit & 0xF) << (4 * k)
    return word


@dataclass(frozen=True)
class HistConfig:
    """HIST_CFG as one shot takes it, from shot ``first`` on."""

    first: int
    select: tuple
    count: int
    ternary: bool = False

    def bin(self, states):
        if self.ternary:
            return hist_bin_ternary(states, self.select, self.count)
        return hist_bin(shot_bits(states), self.select, self.count)


@dataclass
class Report:
    """One window report of one readout tone.

    shot is the feedline shot of the window in line order: the number of
    markers queued before it on its acquisition queue. None takes the shot
    still open on the feedline at the start of the cycle, which a marker in
    the same cycle closes.
    """

    bit: int = 0
    late: int = 0
    gap: int = 0
    i: int = 0
    q: int = 0
    shot: int = None
    leaked: int = 0

    @property
    def state(self):
        if self.bit and self.leaked:
            raise ValueError("a report is state 1 or state 2, never both")
        return 2 if self.leaked else int(self.bit)


@dataclass
class Snapshot:
    end: int
    counted: int = 0
    lost: int = 0
    excited: list = field(default_factory=lambda: [0] * QUBITS)
    leaked: list = field(default_factory=lambda: [0] * QUBITS)
    bins: dict = field(default_factory=dict)
    sum_i: list = field(default_factory=lambda: [0] * QUBITS)
    sum_q: list = field(default_factory=lambda: [0] * QUBITS)
    windows: list = field(default_factory=lambda: [0] * QUBITS)

    def bin(self, number):
        return self.bins.get(number, 0)


@dataclass(frozen=True)
class State:
    """What the boundary rule looks at, from the end of one cycle on."""

    counts: tuple
    drained: bool
    open_reported: tuple


class Stats:
    """Statistics as the interface specification's Accumulation section gives them."""

    def __init__(self):
        self.reset()

    def reset(self):
        """rst_n."""
        self.cycle = 0
        self.configs = [HistConfig(0, (0,) * HIST_QUBITS, 0)]
        self.line_count = [0] * LINES
        self.line_states = [{} for _ in range(LINES)]
        self.open_reported = [False] * LINES
        self.shot_states = []  # the 16 states of every closed shot, by shot number
        self.lost_on = [set() for _ in range(LINES)]
        self.window_log = []  # (cycle, qubit, shot, i, q) of every summed window
        self.history_cycles = []
        self.history = []
        self.last_end = 0
        self._record(False)

    def configure(self, select, count, ternary=False, first_shot=None):
        """HIST_CFG for the shots from ``first_shot`` on, by default those that have not closed yet.

        The block takes the setting once per shot, when the shot starts to
        be counted, so a test that writes HIST_CFG while shots close can
        place the switch at each shot the write may meet.
        """
        first = len(self.shot_states) if first_shot is None else first_shot
        select = tuple(list(select) + [0] * (HIST_QUBITS - len(select)))
        self.configs = [config for config in self.configs if config.first < first]
        self.configs.append(HistConfig(first, select, count, bool(ternary)))

    def config_of(self, shot):
        return [config for config in self.configs if config.first <= shot][-1]

    @property
    def select(self):
        return list(self.configs[-1].select)

    @property
    def count(self):
        return self.configs[-1].count

    def shot_bin(self, shot):
        return self.config_of(shot).bin(self.shot_states[shot])

    @property
    def closed(self):
        """(shot bits, bin) of every closed shot, by shot number."""
        return [(shot_bits(states), self.shot_bin(shot)) for shot, states in enumerate(self.shot_states)]

    @property
    def shot_count(self):
        return min(self.line_count)

    def open_states(self, line):
        return self.line_states[line].get(self.line_count[line], (0,) * TONES)

    @property
    def open_bits(self):
        return [shot_bits(self.open_states(line)) for line in range(LINES)]

    @property
    def lost(self):
        return self.lost_on[0] | self.lost_on[1]

    def _loses(self, line):
        """The next marker of this feedline loses its shot.

        Counting is taken to keep up, so a shot is counted when it closes.
        """
        waiting = range(self.shot_count, self.line_count[line])
        held = sum(1 for shot in waiting if shot not in self.lost_on[line])
        behind_lost = any(shot in self.lost_on[line] for shot in waiting)
        return held >= LAG_DEPTH or behind_lost

    def _record(self, drained):
        state = State(tuple(self.line_count), bool(drained), tuple(self.open_reported))
        if self.history and self.history[-1] == state:
            return
        if self.history_cycles and self.history_cycles[-1] == self.cycle:
            self.history[-1] = state
            return
        self.history_cycles.append(self.cycle)
        self.history.append(state)

    def state_at(self, cycle):
        """Boundary-rule state at the end of cycle."""
        index = bisect_right(self.history_cycles, cycle) - 1
        return self.history[max(index, 0)]

    def step(self, reports=None, markers=(), drained=False):
        """One cycle.

        reports is {qubit: Report}, markers the feedlines whose marker passes,
        and drained tells that the core is STOPPED or HALTED and the timeline
        is drained (STATUS.DRAINED) in this cycle.
        """
        reports = reports or {}
        for qubit, report in reports.items():
            line, tone = divmod(qubit, TONES)
            shot = self.line_count[line] if report.shot is None else report.shot
            if shot < len(self.shot_states):
                raise AssertionError(f"qubit {qubit} reports for shot {shot}, which is already counted")
            states = list(self.line_states[line].get(shot, (0,) * TONES))
            states[tone] = report.state
            self.line_states[line][shot] = tuple(states)
            if not report.late and not report.gap:
                self.window_log.append((self.cycle, qubit, shot, report.i, report.q))
        for line in markers:
            shot = self.line_count[line]
            if self._loses(line):
                self.lost_on[line].add(shot)
            self.line_count[line] += 1
        while len(self.shot_states) < self.shot_count:
            shot = len(self.shot_states)
            self.shot_states.append(sum((self.line_states[line].pop(shot, (0,) * TONES) for line in range(LINES)), ()))

        # a window of a shot still open on its feedline has reported
        for line in range(LINES):
            self.open_reported[line] = any(shot >= self.line_count[line] for shot in self.line_states[line])
        self._record(drained)
        self.cycle += 1

    def core_reset(self):
        """One core reset: open shots and shots closed on one feedline only are dropped.

        Their windows leave the IQ sums as well, however many shots one
        feedline had closed ahead of the other.
        """
        kept = self.shot_count
        self.window_log = [entry for entry in self.window_log if entry[2] < kept]
        for line in range(LINES):
            for shot in [s for s in self.line_states[line] if s >= kept]:
                del self.line_states[line][shot]
            self.line_count[line] = kept
            self.open_reported[line] = False
            self.lost_on[line] = {shot for shot in self.lost_on[line] if shot < kept}

    def boundary(self, choice_cycle):
        """(END, completion cycle) for a boundary chosen in choice_cycle.

        The completion cycle is None while the snapshot still waits. With the
        core STOPPED or HALTED and the timeline drained, and both feedlines at
        N markers, the boundary becomes N, when chosen or while it waits.
        """
        state = self.state_at(choice_cycle)
        low, high = min(state.counts), max(state.counts)
        if low == high and (state.drained or not any(state.open_reported)):
            end = high
        else:
            end = high + 2
        start = bisect_right(self.history_cycles, choice_cycle) - 1
        for index in range(max(start, 0), len(self.history)):
            cycle = max(self.history_cycles[index], choice_cycle)
            state = self.history[index]
            if min(state.counts) >= end:
                return end, cycle
            if state.drained and min(state.counts) == max(state.counts):
                return min(state.counts), cycle
        return end, None

    def boundary_ok(self, request_cycle, end):
        """END is no earlier than the shots either feedline had closed at the request."""
        before = self.state_at(request_cycle - 1).counts if request_cycle else (0,) * LINES
        return end >= max(before)

    def histogram(self, first, end):
        """{bin: count} of the counted shots from ``first`` to ``end - 1``, each under its own HIST_CFG."""
        bins = {}
        for shot in range(first, end):
            if shot not in self.lost:
                number = self.shot_bin(shot)
                bins[number] = bins.get(number, 0) + 1
        return bins

    def snapshot(self, request_cycle, end, discard=False):
        """Expected snapshot for a request made in request_cycle that reported END = end.

        A window belongs to the snapshot that holds its shot, and a lost shot
        counts in LOST alone, so its windows are left out of the IQ sums.
        """
        expected = Snapshot(end & COUNT_MASK)
        expected.bins = self.histogram(self.last_end, end)
        for shot in range(self.last_end, end):
            if shot in self.lost:
                expected.lost += 1
                continue
            expected.counted += 1
            for qubit, state in enumerate(self.shot_states[shot]):
                expected.excited[qubit] += state == 1
                expected.leaked[qubit] += state == 2
        lost = self.lost
        counted = [entry for entry in self.window_log
                   if self.last_end <= entry[2] < end and entry[2] not in lost]
        for _, qubit, _, i, q in counted:
            expected.sum_i[qubit] = (expected.sum_i[qubit] + i) & SUM_MASK
            expected.sum_q[qubit] = (expected.sum_q[qubit] + q) & SUM_MASK
            expected.windows[qubit] += 1
        self.window_log = [entry for entry in self.window_log if entry[2] >= end]
        self.last_end = end
        expected.counted &= COUNT_MASK
        expected.lost &= COUNT_MASK
        return None if discard else expected
