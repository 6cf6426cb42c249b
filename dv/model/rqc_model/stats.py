"""Shot statistics of the results unit: shot bits, excited counts, histogram, IQ sums and snapshots.

The model is stepped once a cycle with that cycle's window reports and markers.
It cannot know in which cycle the block chooses a snapshot boundary, so a
snapshot is computed for the boundary the block reports (END) and the cycle of
the request, and the caller checks that boundary against the rule.
"""

from dataclasses import dataclass, field

QUBITS = 16
TONES = 8
LINES = 2
HIST_BINS = 1024
HIST_QUBITS = 10
LAG_DEPTH = 16
COUNT_MASK = (1 << 32) - 1
SUM_MASK = (1 << 64) - 1


def hist_bin(bits, select, count):
    """Bin of a shot's 16 bits for HIST_CFG qubits select[0..9] and count."""
    number = 0
    for k in range(min(count, HIST_QUBITS)):
        number |= (bits >> select[k] & 1) << k
    return number


def hist_cfg_word(select, count):
    word = count << 40
    for k, qubit in enumerate(select):
        word |= (qubit & 0xF) << (4 * k)
    return word


@dataclass
class Report:
    """One window report of one readout tone."""

    bit: int = 0
    late: int = 0
    gap: int = 0
    i: int = 0
    q: int = 0


@dataclass
class Snapshot:
    end: int
    counted: int = 0
    lost: int = 0
    excited: list = field(default_factory=lambda: [0] * QUBITS)
    bins: dict = field(default_factory=dict)
    sum_i: list = field(default_factory=lambda: [0] * QUBITS)
    sum_q: list = field(default_factory=lambda: [0] * QUBITS)
    windows: list = field(default_factory=lambda: [0] * QUBITS)

    def bin(self, number):
        return self.bins.get(number, 0)


class Stats:
    """Statistics as the interface specification's Accumulation section gives them."""

    def __init__(self):
        self.reset()

    def reset(self):
        """rst_n."""
        self.cycle = 0
        self.select = [0] * HIST_QUBITS
        self.count = 0
        self.open_bits = [0] * LINES
        self.line_count = [0] * LINES
        self.line_bits = [{} for _ in range(LINES)]
        self.closed = []  # (bits, bin) per closed shot, by shot number
        self.lost_on = [set() for _ in range(LINES)]
        # per feedline: (cycle, tone, i, q) of every summed window, and
        # (cycle, count after the marker) of every marker
        self.window_log = [[] for _ in range(LINES)]
        self.marker_log = [[] for _ in range(LINES)]
        self.last_end = 0
        self.last_cut = [0] * LINES

    def configure(self, select, count):
        self.select = list(select) + [0] * (HIST_QUBITS - len(select))
        self.count = count

    @property
    def shot_count(self):
        return min(self.line_count)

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

    def step(self, reports=None, markers=()):
        """One cycle: reports {qubit: Report}, markers the feedlines whose marker passes."""
        reports = reports or {}
        for line in markers:
            shot = self.line_count[line]
            if self._loses(line):
                self.lost_on[line].add(shot)
            self.line_bits[line][shot] = self.open_bits[line]
            self.open_bits[line] = 0
            self.line_count[line] += 1
            self.marker_log[line].append((self.cycle, self.line_count[line]))
        for qubit, report in reports.items():
            line, tone = divmod(qubit, TONES)
            self.open_bits[line] = self.open_bits[line] & ~(1 << tone) | report.bit << tone
            if not report.late and not report.gap:
                self.window_log[line].append((self.cycle, qubit, report.i, report.q))
        while len(self.closed) < self.shot_count:
            shot = len(self.closed)
            bits = self.line_bits[0][shot] | self.line_bits[1][shot] << TONES
            self.closed.append((bits, hist_bin(bits, self.select, self.count)))
        self.cycle += 1

    def core_reset(self):
        """One core reset: open shots and shots closed on one feedline only are dropped."""
        kept = self.shot_count
        for line in range(LINES):
            for shot in [s for s in self.line_bits[line] if s >= kept]:
                del self.line_bits[line][shot]
            self.line_count[line] = kept
            self.open_bits[line] = 0
            self.lost_on[line] = {shot for shot in self.lost_on[line] if shot < kept}

    def cut(self, line, request_cycle, end):
        """Cycle from which the feedline's windows belong after boundary end."""
        count_before = 0
        for cycle, count in self.marker_log[line]:
            if cycle < request_cycle:
                count_before = count
        if count_before == end:
            return request_cycle
        for cycle, count in self.marker_log[line]:
            if cycle >= request_cycle and count == end:
                return cycle
        raise AssertionError(f"feedline {line} never passed marker {end} after cycle {request_cycle}")

    def boundary_ok(self, request_cycle, end):
        """END is no earlier than the shots either feedline had closed at the request."""
        before = [0] * LINES
        for line in range(LINES):
            for cycle, count in self.marker_log[line]:
                if cycle < request_cycle:
                    before[line] = count
        return end >= max(before)

    def snapshot(self, request_cycle, end, discard=False):
        """Expected snapshot for a request made in request_cycle that reported END = end."""
        expected = Snapshot(end & COUNT_MASK)
        for shot in range(self.last_end, end):
            if shot in self.lost:
                expected.lost += 1
                continue
            bits, number = self.closed[shot]
            expected.counted += 1
            expected.bins[number] = expected.bins.get(number, 0) + 1
            for qubit in range(QUBITS):
                expected.excited[qubit] += bits >> qubit & 1
        for line in range(LINES):
            cut = self.cut(line, request_cycle, end)
            for cycle, qubit, i, q in self.window_log[line]:
                if self.last_cut[line] <= cycle < cut:
                    expected.sum_i[qubit] = (expected.sum_i[qubit] + i) & SUM_MASK
                    expected.sum_q[qubit] = (expected.sum_q[qubit] + q) & SUM_MASK
                    expected.windows[qubit] += 1
            self.last_cut[line] = cut
        self.last_end = end
        expected.counted &= COUNT_MASK
        expected.lost &= COUNT_MASK
        return None if discard else expected
