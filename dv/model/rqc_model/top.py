"""Transaction-level model of the whole block, stepped per cycle from a SYNC."""

from collections import deque
from dataclasses import dataclass, field

from . import dsp, flux_bus
from .device import drive_area
from .isa import KIND_OP, Core, HALT_ILLEGAL, HALT_SPAD
from .issue import (
    EV_MARKER,
    EV_WINDOW,
    LANE_ACQ0,
    LANE_FLUX0,
    LANE_RO0,
    NUM_LANES,
    Issue,
    RECORD_DEPTH,
    TIME_MASK,
    earlier,
    later_time,
    left_far_behind,
    mask_bits,
    tone_qubit,
    unwrap,
)
from .timeline import LANE_LEAD, MIN_LEAD, REBASE_LEAD, RELEASE_LEAD, Timeline

NUM_TONES = 32
NUM_QUBITS = 16
XY_LINES = 4
RO_LINES = 2
FLUX_CHANNELS = 16
MASK16 = 0xFFFF

# Lower bound, in cycles, from an entry's fetch slot to its queue write.
ISSUE_MIN_LATENCY = 2
# Events released this close to the late limit are listed as tight.
TIGHT_MARGIN = 8
# A lane event reaches ERR_INFO this many cycles after it leaves its arm stage
INFO_DELAY = 3
# A commit copy that starts in cycle S makes the registers active from
# S + 2. A COMMIT written to a drained, stopped or halted block starts its
# copy in the cycle after the write cycle.
COPY_ACTIVE = 2
COMMIT_WRITE_START = 1
# Report order when several reach ERR_INFO in one cycle: timeline reports by
# lane and then kind, DUP_QUBIT, tone cuts by global tone, flux cuts by channel
INFO_TIMELINE = {"UNRESOLVED": 0, "REPLACED": 1, "WINDOW_GAP": 2}
INFO_TONE_CUT = 2
INFO_FLUX_CUT = 3
# Calibration offsets of the three-state registers
DISC_MODE = 0x610
DISC2 = 0x680


@dataclass
class Calibration:
    """Active calibration values, as the host writes them to the shadow copy."""

    tone_freq: list = field(default_factory=lambda: [0] * NUM_TONES)
    tone_amp: list = field(default_factory=lambda: [0] * NUM_TONES)
    flux_scale: list = field(default_factory=lambda: [0] * FLUX_CHANNELS)
    flux_offset: list = field(default_factory=lambda: [0] * FLUX_CHANNELS)
    disc_cos: list = field(default_factory=lambda: [0] * NUM_QUBITS)
    disc_sin: list = field(default_factory=lambda: [0] * NUM_QUBITS)
    disc_thr: list = field(default_factory=lambda: [0] * NUM_QUBITS)
    disc_mode: list = field(default_factory=lambda: [0] * NUM_QUBITS)
    disc2_cos: list = field(default_factory=lambda: [0] * NUM_QUBITS)
    disc2_sin: list = field(default_factory=lambda: [0] * NUM_QUBITS)
    disc2_thr: list = field(default_factory=lambda: [0] * NUM_QUBITS)
    filter_enable: list = field(default_factory=lambda: [0] * FLUX_CHANNELS)
    filter_taps: list = field(default_factory=lambda: [[0] * flux_bus.TAPS for _ in range(FLUX_CHANNELS)])
    filter_sections: list = field(default_factory=lambda: [[(0, 0)] * flux_bus.SECTIONS for _ in range(FLUX_CHANNELS)])

    def filter_setting(self, channel):
        """(enable, taps, sections) of one channel, as the register values."""
        return (
            self.filter_enable[channel] & 1,
            tuple(dsp.signed(tap, 16) for tap in self.filter_taps[channel]),
            tuple((pole & 0xFFFFFF, dsp.signed(gain, 16)) for pole, gain in self.filter_sections[channel]),
        )

    def filter_words(self, channel):
        """{offset in the calibration window: 64-bit value} of one channel's filter registers."""
        base = flux_bus.filter_offset(channel)
        words = flux_bus.setting_words(*self.filter_setting(channel))
        return {base + offset: value for offset, value in words.items()}

    def three_state_words(self):
        """{offset in the calibration window: 64-bit value} of DISC_MODE and every DISC2."""
        words = {DISC_MODE: sum((mode & 1) << qubit for qubit, mode in enumerate(self.disc_mode))}
        for qubit in range(NUM_QUBITS):
            words[DISC2 + 8 * qubit] = (
                (self.disc2_cos[qubit] & MASK16)
                | (self.disc2_sin[qubit] & MASK16) << 16
                | (self.disc2_thr[qubit] & 0xFFFFFFFF) << 32
            )
        return words

    def register_words(self):
        """{offset in the calibration window: 64-bit value} of the contiguous words from TONE[0] to DISC[15].

        DISC_MODE and DISC2 are apart from them, in ``three_state_words``.
        """
        words = {}
        for tone in range(NUM_TONES):
            words[8 * tone] = (self.tone_freq[tone] & 0xFFFFFFFF) | (self.tone_amp[tone] & MASK16) << 32
        for channel in range(FLUX_CHANNELS):
            words[0x100 + 8 * channel] = (self.flux_scale[channel] & MASK16) | (self.flux_offset[channel] & MASK16) << 16
        for qubit in range(NUM_QUBITS):
            words[0x180 + 8 * qubit] = (
                (self.disc_cos[qubit] & MASK16)
                | (self.disc_sin[qubit] & MASK16) << 16
                | (self.disc_thr[qubit] & 0xFFFFFFFF) << 32
            )
        return words


@dataclass
class Setup:
    """Everything the host loads before RUN.

    Envelopes are keyed by global tone (2,048 complex samples), flux
    envelopes by channel (2,048 samples) and weights by readout tone
    (1,024 complex weights); missing ones are zero.
    """

    program: list
    opcode_table: list
    calibration: Calibration = field(default_factory=Calibration)
    tone_envelopes: dict = field(default_factory=dict)
    flux_envelopes: dict = field(default_factory=dict)
    weights: dict = field(default_factory=dict)
    scratchpad: dict = field(default_factory=dict)
    start_pc: int = 0
    record_reserve: int = 0
    version: int = 1


@dataclass
class Record:
    time: int
    version: int
    tones: int
    bits: int
    late: int
    gap: int
    line: int
    shot: int
    leaked: int = 0

    def encode(self):
        return (
            (self.time & ((1 << 48) - 1))
            | (self.version & MASK16) << 48
            | (self.tones & 0xFF) << 64
            | (self.bits & 0xFF) << 72
            | self.late << 80
            | self.gap << 81
            | self.line << 82
            | (self.leaked & 0xFF) << 88
            | (self.shot & 0x7FFFFFFF) << 96
            | 1 << 127
        )

    @classmethod
    def decode(cls, value):
        return cls(
            time=value & ((1 << 48) - 1),
            version=(value >> 48) & MASK16,
            tones=(value >> 64) & 0xFF,
            bits=(value >> 72) & 0xFF,
            late=(value >> 80) & 1,
            gap=(value >> 81) & 1,
            line=(value >> 82) & 1,
            shot=(value >> 96) & 0x7FFFFFFF,
            leaked=(value >> 88) & 0xFF,
        )


@dataclass
class PulseStart:
    """A pulse as it leaves the DAC port: lane, tone, first sample and envelope."""

    lane: int
    tone: int
    time: int
    start: int
    length: int
    flat: int
    amp: int


@dataclass
class Expectation:
    first_cycle: int
    dac_xy: list
    dac_ro: list
    dac_flux: list
    registers: list
    records: list
    late_count: list
    unresolved_count: list
    late_info: object
    errors: set
    sat_lines: int
    halt_cause: int
    halt_pc: int
    scratchpad: list
    shot_count: int
    credits: int
    pulses: list
    windows: list
    tight: list
    uncertain: list
    last_cycle: int
    shots: list = field(default_factory=list)
    rebase_faults: list = field(default_factory=list)
    register_history: list = field(default_factory=list)
    err_info: set = field(default_factory=set)
    late_info_known: bool = True
    pulse_starts: list = field(default_factory=list)
    filter_settling: list = field(default_factory=list)
    commit_faults: list = field(default_factory=list)
    moves: list = field(default_factory=list)

    def offset(self, cycle):
        """Index of ``cycle`` in the DAC streams, across any moves of the timebase."""
        start, index = self.first_cycle, 0
        bound = None
        for moved_index, moved_cycle in self.moves:
            if cycle < moved_cycle:
                bound = moved_index
                break
            start, index = moved_cycle, moved_index
        offset = index + cycle - start
        if offset < index or (bound is not None and offset >= bound) or offset >= len(self.filter_settling):
            raise IndexError(f"cycle {cycle} outside the modelled run")
        return offset

    def settling(self, cycle):
        """Channels whose filter is not settled in ``cycle``, by the DAC word of that cycle."""
        return self.filter_settling[self.offset(cycle)]

    def settling_register(self, cycle):
        """FILTER_SETTLING as a read served in ``cycle`` returns it."""
        return self.settling(cycle - flux_bus.SETTLING_LAG)

    def dac_word(self, kind, index, cycle):
        stream = {"xy": self.dac_xy, "ro": self.dac_ro, "flux": self.dac_flux}[kind][index]
        return stream[self.offset(cycle)]


class TopModel:
    """Expected behaviour of the block for a run of a program, or several in turn.

    The timebase reads ``4 * sync_cycle`` in the cycle SYNC cleared the phase
    accumulators, and the model steps from that cycle, with the calibration
    of ``setup`` active until a commit given to ``commit``.
    ``adc(cycle, line)`` returns the four (I, Q) samples a feedline presents
    in a cycle. Cycles are timebase cycles (``timebase >> 2``).

    The run starts in the cycle whose timebase is ``cursor_start - 4 * REBASE_LEAD``.
    Issue timing is not part of the specification, so entries are written
    to the queues at a lower bound of their real write cycle. The model marks
    an event late only when it is late even then; ``tight`` lists events that
    a slower issue could still make late.

    The cursor after a shot boundary depends on the cycle in which issue
    leaves it, which only the block knows. ``rebase`` maps a boundary's
    number since RUN (1 for the first) to the cursor that REBASE reported
    for it, and the model takes that value. A boundary without a reported
    value is placed at the lower bound and listed as uncertain whenever that
    bound moves the cursor. ``rebase_faults`` lists reported values that no
    rebase allowed by the specification can give. The cursor is pulled up
    behind the timebase as the specification says, judged at the lower bound
    of the cycle in which issue takes each entry, which gives the same upper
    bits unless the timebase's bits 47:32 step in between.

    A testbench that deposits a new timebase gives each move to
    ``move_timebase`` before the model reaches it.
    """

    def __init__(self, setup, adc=None, sync_cycle=0, observer=None, rebase=None, tight_margin=TIGHT_MARGIN):
        self.setup = setup
        self.rebase = dict(rebase or {})
        self.rebase_faults = []
        self.tight_margin = tight_margin
        self.adc = adc
        self.observer = observer
        self.sync_cycle = sync_cycle
        calibration = setup.calibration
        self.xy_lines = [
            dsp.ToneLine(
                4,
                [_envelope(setup.tone_envelopes, 4 * line + tone) for tone in range(4)],
                calibration.tone_freq[4 * line : 4 * line + 4],
                calibration.tone_amp[4 * line : 4 * line + 4],
            )
            for line in range(XY_LINES)
        ]
        self.ro_lines = [
            dsp.ToneLine(
                8,
                [_envelope(setup.tone_envelopes, 16 + 8 * line + tone) for tone in range(8)],
                calibration.tone_freq[16 + 8 * line : 24 + 8 * line],
                calibration.tone_amp[16 + 8 * line : 24 + 8 * line],
            )
            for line in range(RO_LINES)
        ]
        self.flux = [
            dsp.FluxChannel(
                setup.flux_envelopes.get(channel, [0] * dsp.ENV_SAMPLES),
                calibration.flux_scale[channel],
                calibration.flux_offset[channel],
            )
            for channel in range(FLUX_CHANNELS)
        ]
        self.flux_out = [
            flux_bus.FluxOutput(calibration.flux_offset[channel], calibration.filter_setting(channel))
            for channel in range(FLUX_CHANNELS)
        ]
        self.filter_dirty = 0
        self.filter_settling = []
        self.commit_faults = []
        self.copy_dirty = None
        self.waiting_copies = []
        self.copy_starts = []
        self.derived_from = None
        self.feedlines = [
            dsp.Feedline(
                8,
                [setup.weights.get(8 * line + tone, [(0, 0)] * dsp.WEIGHT_SAMPLES) for tone in range(8)],
                calibration.disc_cos[8 * line : 8 * line + 8],
                calibration.disc_sin[8 * line : 8 * line + 8],
                calibration.disc_thr[8 * line : 8 * line + 8],
                calibration.disc_mode[8 * line : 8 * line + 8],
                calibration.disc2_cos[8 * line : 8 * line + 8],
                calibration.disc2_sin[8 * line : 8 * line + 8],
                calibration.disc2_thr[8 * line : 8 * line + 8],
            )
            for line in range(RO_LINES)
        ]
        self.timeline = Timeline(strict_depth=False)
        self.cycle = sync_cycle
        self.registers = [0] * NUM_QUBITS
        self.register_history = [{0} for _ in range(NUM_QUBITS)]
        self.completed = [0] * NUM_QUBITS
        self.records = []
        self.errors = set()
        self.sat_lines = 0
        self.dac = {"xy": [[] for _ in range(XY_LINES)], "ro": [[] for _ in range(RO_LINES)], "flux": [[] for _ in range(FLUX_CHANNELS)]}
        self.pulses = []
        self.windows = []
        self.window_queue = [deque() for _ in range(NUM_QUBITS)]
        self.muted_results = {}
        self.markers_written = [0, 0]
        self.window_shots = [deque() for _ in range(NUM_QUBITS)]
        self.tight = []
        self.uncertain = []
        self.idle_cycles = 0
        self.info_events = []
        self.dup_reports = []
        self.pulse_starts = [0] * NUM_LANES
        self.marks = {"records": 0, "pulses": 0, "windows": 0, "shots": 0, "issue_reports": 0, "timeline_reports": 0}
        self.version = setup.version
        self.table = setup.opcode_table
        self.commits = {}
        self.boundary_tables = {}

        scratchpad = [0] * 1024
        for address, word in setup.scratchpad.items():
            scratchpad[address] = word
        self.core = Core(setup.program, scratchpad, self._fetch_result)
        self.issue = None
        self.pushed = 0
        self.last_write = None
        self.earliest = None
        self.anchor = None
        self.pulled_to = None
        self.resume = None
        self.moves = {}
        self.moved = []
        self.path = []

    # Run

    def run(self, cursor_start, end_cycle=None, tail=16, max_cycles=200_000, credits=RECORD_DEPTH, rebase=None,
            stop_after=None, resume=None):
        """Run the program from RUN to the drained block and return the Expectation.

        A later call is a new RUN of the same block, after ``load`` and with
        the block drained. Mask registers, general registers, loop counters,
        issued counts, result registers and tone frames carry over, as they
        do in the block across HALT and RUN. ``credits`` is the free record
        count at RUN, and ``rebase`` replaces the reported cursors for this
        run. With ``stop_after`` a STOP leaves only that many of the run's
        quantum entries to issue. ``resume`` is (pc, cycle) of a program that
        waits for the host: the entries from its first one made at ``pc`` on
        are handed to issue no earlier than ``cycle``, and the setup's
        scratchpad already holds the word the host writes.
        """
        run_cycle = (unwrap(cursor_start, 4 * self.cycle) - 4 * REBASE_LEAD) >> 2
        if run_cycle < self.cycle:
            raise ValueError("RUN before the cycle the model has reached")
        self.pulled_to = run_cycle
        self.resume = resume
        if rebase is not None:
            self.rebase = dict(rebase)
        if self.issue is None:
            self.issue = Issue(self.table, cursor=cursor_start, credits=credits, shot_hook=self._shot)
        else:
            self.issue.start(cursor_start)
            self.issue.credits = credits
        for name, items in (("records", self.records), ("pulses", self.pulses), ("windows", self.windows), ("shots", self.issue.shots)):
            self.marks[name] = len(items)
        self.anchor = (run_cycle, 0)
        self.step_to(run_cycle)
        # A commit of the drained block before RUN brings its table
        self.issue.set_table(self.table)
        first = len(self.core.fifo)
        result = self.core.run(self.setup.start_pc)
        if stop_after is not None:
            del self.core.fifo[first + stop_after :]
        self._push_entries(len(self.core.fifo))

        # Steps rather than cycles, since the timebase can move
        limit = len(self.filter_settling) + max_cycles
        while end_cycle is None or self.cycle <= end_cycle:
            if end_cycle is None and self.idle_cycles >= tail and self.timeline.idle():
                break
            if len(self.filter_settling) > limit:
                raise RuntimeError("the modelled block never drained")
            self.step()

        if result.halt_cause in (HALT_ILLEGAL, HALT_SPAD):
            self.errors.add("ILLEGAL" if result.halt_cause == HALT_ILLEGAL else "SPAD")
        self.errors.add("HALT")
        for report in self.issue.reports[self.marks["issue_reports"] :]:
            self.errors.add(report.name)
        for report in self.timeline.reports[self.marks["timeline_reports"] :]:
            self.errors.add(report.name)
        if self.timeline.depth_overflows:
            self.uncertain.append(("queue full, issue stalls", self.timeline.depth_overflows[0]))
        return Expectation(
            first_cycle=self.sync_cycle,
            dac_xy=self.dac["xy"],
            dac_ro=self.dac["ro"],
            dac_flux=self.dac["flux"],
            registers=list(self.registers),
            records=self.records[self.marks["records"] :],
            late_count=list(self.timeline.late_count),
            unresolved_count=list(self.timeline.unresolved_count),
            late_info=self.timeline.late_info,
            errors=set(self.errors),
            sat_lines=self.sat_lines,
            halt_cause=result.halt_cause,
            halt_pc=result.halt_pc,
            scratchpad=list(self.core.spad),
            shot_count=min(len(feedline.markers) for feedline in self.feedlines),
            credits=self.issue.credits,
            pulses=self.pulses[self.marks["pulses"] :],
            windows=self.windows[self.marks["windows"] :],
            tight=list(self.tight),
            uncertain=list(self.uncertain),
            last_cycle=self.cycle - 1,
            shots=self.issue.shots[self.marks["shots"] :],
            rebase_faults=list(self.rebase_faults),
            register_history=[set(values) for values in self.register_history],
            err_info=self._err_info(),
            late_info_known=self.timeline.late_info is not None or not self.marks.get("late_cleared"),
            pulse_starts=list(self.pulse_starts),
            filter_settling=self.filter_settling,
            commit_faults=list(self.commit_faults),
            moves=list(self.moved),
        )

    def load(self, setup):
        """Program, opcode table, start PC and reserve of the next RUN, written while the block is drained.

        The calibration stays active. Program words past the new program keep
        their old contents, as in the program memory.
        """
        self.setup = setup
        self.table = setup.opcode_table
        for address, word in enumerate(setup.program):
            self.core.program[address] = word & 0xFFFFFFFF

    def commit(self, cycle, calibration, table, version, boundary=None, dirty=None):
        """A commit whose registers are active from ``cycle`` on.

        With ``boundary`` (a count of shot boundaries since the model
        started, 1 for the first) issue takes the new table at that boundary;
        otherwise the next RUN takes it. ``dirty`` is the FILTER_DIRTY mask
        the copy takes; by default the channels given to ``filter_written``
        and those whose filter settings change. A dirty channel whose tail
        still runs in ``cycle`` is listed in ``commit_faults``, since the
        copy must wait for it.
        """
        self.commits[cycle] = (calibration, table, version, dirty)
        if boundary is not None:
            self.boundary_tables[boundary] = table

    def commit_written(self, write_cycle, calibration, table, version, dirty=None):
        """A COMMIT written to the drained block, whose CTRL write takes effect in ``write_cycle``.

        The copy starts in the cycle after the write cycle, or later in the
        first cycle whose FILTER_SETTLING (the settled state of the cycle
        before) shows no dirty channel and in which no section derivation
        given to ``section_written`` runs. ``copy_starts`` lists (version, S)
        of each.
        """
        self.waiting_copies.append((write_cycle + COMMIT_WRITE_START, calibration, table, version, dirty))

    def filter_written(self, channel):
        """A shadow write to one of the channel's filter registers, which sets its FILTER_DIRTY bit."""
        self.filter_dirty |= 1 << channel

    def section_written(self, cycle):
        """A SECTION write that reaches the bank in ``cycle``: no copy starts before its derivation ends."""
        self.derived_from = max(self.derived_from or 0, cycle + 1 + flux_bus.SECTION_DERIVE)

    def _copy_dirty(self, calibration, dirty):
        if dirty is None:
            dirty = self.filter_dirty
            for channel, output in enumerate(self.flux_out):
                if calibration.filter_setting(channel) != output.active:
                    dirty |= 1 << channel
        return dirty

    def _apply_commit(self, calibration, table, version, dirty=None):
        for line, tone_line in enumerate(self.xy_lines):
            tone_line.freq = list(calibration.tone_freq[4 * line : 4 * line + 4])
            tone_line.amp = list(calibration.tone_amp[4 * line : 4 * line + 4])
        for line, tone_line in enumerate(self.ro_lines):
            tone_line.freq = list(calibration.tone_freq[16 + 8 * line : 24 + 8 * line])
            tone_line.amp = list(calibration.tone_amp[16 + 8 * line : 24 + 8 * line])
        dirty = self._copy_dirty(calibration, dirty)
        self.filter_dirty = 0
        self.copy_dirty = dirty
        for channel, flux in enumerate(self.flux):
            flux.scale = calibration.flux_scale[channel]
            flux.offset = calibration.flux_offset[channel]
            self.flux_out[channel].commit(calibration.flux_offset[channel], calibration.filter_setting(channel),
                                          dirty >> channel & 1)
        for line, feedline in enumerate(self.feedlines):
            feedline.rot_cos = list(calibration.disc_cos[8 * line : 8 * line + 8])
            feedline.rot_sin = list(calibration.disc_sin[8 * line : 8 * line + 8])
            feedline.threshold = list(calibration.disc_thr[8 * line : 8 * line + 8])
            feedline.three_state = [bool(mode) for mode in calibration.disc_mode[8 * line : 8 * line + 8]]
            feedline.rot2_cos = list(calibration.disc2_cos[8 * line : 8 * line + 8])
            feedline.rot2_sin = list(calibration.disc2_sin[8 * line : 8 * line + 8])
            feedline.threshold2 = list(calibration.disc2_thr[8 * line : 8 * line + 8])
        self.table = table
        self.version = version

    def clear_errors(self):
        """The host writes ones to every ERR and SAT bit, which also rearms LATE_INFO."""
        self.errors = set()
        self.sat_lines = 0
        self.timeline.late_info = None
        self.marks["late_cleared"] = True
        self.marks["issue_reports"] = len(self.issue.reports) if self.issue else 0
        self.marks["timeline_reports"] = len(self.timeline.reports)

    def core_reset(self, cycle):
        """A core reset of a drained block, taking effect in ``cycle``.

        The pipeline, issue (masks, cursor and issued counts), result
        registers, tone frames and flux holds clear. Counters, records,
        statistics, the timebase and the phase accumulators are kept.
        """
        self.step_to(cycle)
        self.core.reset()
        if self.issue is not None:
            self.issue.reset()
        self.registers = [0] * NUM_QUBITS
        self.completed = [0] * NUM_QUBITS
        for qubit in range(NUM_QUBITS):
            self.register_history[qubit].add(0)
        for line in self.xy_lines + self.ro_lines:
            line.core_reset()
        for channel, output in zip(self.flux, self.flux_out):
            channel.reset()
            output.core_reset()

    def take_state(self, other):
        """Start from what ``other`` carries into its next RUN: registers, loop counters, masks, issued counts and results."""
        self.core.regs = list(other.core.regs)
        self.core.loops = list(other.core.loops)
        self.issue = Issue(self.setup.opcode_table, credits=RECORD_DEPTH, shot_hook=self._shot)
        if other.issue is not None:
            self.issue.masks = list(other.issue.masks)
            self.issue.issued = list(other.issue.issued)
        self.registers = list(other.registers)
        self.completed = list(other.completed)

    def _err_info(self):
        """ERR_INFO values that the last report can have left; {0} with no report since rst_n.

        Lane reports have exact cycles and one wins a cycle by the
        specification's order. The timeline reports the events of a lane
        and cycle in queue order, so the list position ranks two unresolved
        events. Issue's timing is not specified, so a DUP_QUBIT report is
        known only to lie in a span of cycles. Issue works in program order,
        so only the last one can be the final value.
        """
        reports = list(self.info_events)
        for order, report in enumerate(self.timeline.reports):
            if report.name in INFO_TIMELINE:
                rank = (0, report.lane, INFO_TIMELINE[report.name])
                rank += (order,) if report.name == "UNRESOLVED" else (report.qubit,)
                reports.append((report.cycle + INFO_DELAY, rank, report.qubit | report.lane << 8))
        cycle = max((report[0] for report in reports), default=None)
        winners = set()
        if reports:
            first_rank = min(rank for when, rank, _ in reports if when == cycle)
            winners = {value for when, rank, value in reports if when == cycle and rank == first_rank}
        if not self.dup_reports:
            return winners or {0}
        first, final, qubit = self.dup_reports[-1]
        values = set()
        if winners and first <= cycle:
            values |= winners
        if not winners or final > cycle:
            values.add(qubit)
        return values

    def step_to(self, cycle):
        while self.cycle < cycle:
            self.step()

    def move_timebase(self, cycle, new_cycle):
        """A testbench moves the timebase: the cycle that would read ``cycle`` reads ``new_cycle``.

        Cycles count on from ``new_cycle``, and a move across the wrap keeps
        counting up. The lanes keep their phase, as the accumulators never
        see the timebase. The arm stages must be empty then.
        """
        if new_cycle <= cycle or cycle < self.cycle:
            raise ValueError(f"timebase move from cycle {cycle} to {new_cycle} in cycle {self.cycle}")
        self.moves[cycle] = new_cycle
        self.path = sorted(self.path + [(cycle, new_cycle)])
        self._move()

    def _move(self):
        new_cycle = self.moves.pop(self.cycle, None)
        if new_cycle is None:
            return
        self.timeline.move(new_cycle)
        if self.muted_results or self.commits or self.waiting_copies:
            raise ValueError(f"timebase moved in cycle {self.cycle} with results or commits pending")
        self.moved.append((len(self.filter_settling), new_cycle))
        self.cycle = new_cycle

    # Issue

    def _fetch_result(self, qubit, position, max_cycles=1_000_000):
        self._push_entries(position)
        limit = len(self.filter_settling) + max_cycles
        while self.completed[qubit] & 0xFF != self.issue.issued[qubit]:
            if len(self.filter_settling) > limit:
                raise RuntimeError(f"FMR of qubit {qubit} never completes")
            self.step()
        fetch = self.core.fifo[position - 1].slot if position else 0
        self.anchor = (self.cycle, fetch + 1)
        return self.registers[qubit]

    def _push_entries(self, count):
        while self.pushed < count:
            entry = self.core.fifo[self.pushed]
            self.pushed += 1
            if self.resume is not None and entry.pc == self.resume[0]:
                self.anchor = (max(self.resume[1], self.anchor[0]), entry.slot)
                self.resume = None
            earliest = self.anchor[0] + max(entry.slot - self.anchor[1], 0) + ISSUE_MIN_LATENCY
            earliest = max(earliest, self.cycle)
            self.earliest = earliest
            taken = earliest if self.last_write is None else max(earliest, self.last_write + 1)
            # An operation taken in the cycle of a pull gets the cursor from before it
            self._pull_cursor(taken - 1 if entry.kind == KIND_OP else taken)
            reported = len(self.issue.reports)
            steps = self.issue.push(entry)
            for report in self.issue.reports[reported:]:
                if report.name == "DUP_QUBIT":
                    # Issue drops the operation no later than it could write the bundle's events in time
                    first = earliest if self.last_write is None else max(earliest, self.last_write + 1)
                    last = max(first, (unwrap(self.issue.cursor, 4 * first) >> 2) - MIN_LEAD)
                    self.dup_reports.append((first - ISSUE_MIN_LATENCY + 1, last + 1, report.qubit))
            for step in steps:
                cycle = earliest if self.last_write is None else max(earliest, self.last_write + 1)
                self.last_write = cycle
                for event in step.events:
                    self.timeline.write(cycle, event)
                    self._count_shots(event)
                    due = unwrap(event.time, 4 * cycle) >> 2
                    if event.type != EV_MARKER and due - MIN_LEAD - self.tight_margin < cycle + 1 <= due - MIN_LEAD:
                        self.tight.append((cycle, event))

    def _pull_cursor(self, cycle):
        """Pull the cursor up as issue does in every cycle from the last one judged to ``cycle``."""
        if cycle <= self.pulled_to:
            return
        for high in self._timebase_highs(self.pulled_to + 1, cycle):
            if left_far_behind(high << 32, self.issue.cursor, least=3):
                self.issue.cursor = ((high - 2) & 0xFFFF) << 32 | self.issue.cursor & 0xFFFF_FFFF
        self.pulled_to = cycle

    def _timebase_highs(self, first, last):
        """Bits 47:32 of the timebase, in the order the cycles from ``first`` to ``last`` show them."""
        spans = []
        for old, new in self.path:
            if old < first:
                first = max(first, new)
                continue
            if old > last:
                break
            spans.append((first, old - 1))
            first = new
        spans.append((first, last))
        for start, end in spans:
            if start <= end:
                for high in range(start >> 30, (end >> 30) + 1):
                    yield high & 0xFFFF

    def _count_shots(self, event):
        """A window belongs to the shot of the next marker written to its queue, whatever its time."""
        if event.type == EV_MARKER:
            self.markers_written[event.lane - LANE_ACQ0] += 1
        elif event.type == EV_WINDOW:
            line = event.lane - LANE_ACQ0
            for tone in mask_bits(event.tones):
                self.window_shots[8 * line + tone].append(self.markers_written[line])

    def _shot(self, issue, boundary):
        # The markers are written in this entry's first step, no earlier than its own slot
        now = self.earliest if self.last_write is None else max(self.earliest, self.last_write + 1)
        floor = (4 * (now + 1) + 4 * REBASE_LEAD) & TIME_MASK
        number = len(issue.shots) - self.marks["shots"]
        if len(issue.shots) in self.boundary_tables:
            issue.set_table(self.boundary_tables.pop(len(issue.shots)))
        boundary.floor = floor
        if number in self.rebase:
            reported = self.rebase[number]
            moved = reported != issue.cursor
            # Against each bound alone too, since a reported value 2^47 or more behind orders as ahead
            if earlier(reported, later_time(issue.cursor, floor)) or earlier(reported, issue.cursor) \
                    or earlier(reported, floor) or (moved and reported & 3):
                self.rebase_faults.append((number, reported, issue.cursor, floor))
            else:
                issue.cursor = reported
        elif earlier(issue.cursor, floor):
            self.uncertain.append(("rebase", boundary))
            issue.cursor = floor
        if issue.credits < record_reserve(self.setup.record_reserve):
            self.uncertain.append(("record reserve", boundary))

    # One cycle

    def step(self):
        cycle = self.cycle
        if cycle in self.commits:
            self._apply_commit(*self.commits.pop(cycle))
        inputs = self.timeline.step(cycle, self.registers)
        busy = not inputs.empty()

        for line in range(XY_LINES):
            pulses, phases = self._tone_inputs(inputs, 4 * line, 4, line)
            output = self.xy_lines[line].step(pulses, phases)
            self._line_output(cycle, "xy", line, output)
            self._tone_starts(cycle, line, pulses, output)
            busy = busy or output.playing
        for line in range(RO_LINES):
            pulses, phases = self._tone_inputs(inputs, 16 + 8 * line, 8, 4 + line)
            output = self.ro_lines[line].step(pulses, phases)
            self._line_output(cycle, "ro", line, output)
            self._tone_starts(cycle, LANE_RO0 + line, pulses, output)
            busy = busy or output.playing
        for channel in range(FLUX_CHANNELS):
            pulse = inputs.flux_pulse.get(channel)
            event = None
            if pulse is not None:
                event = dsp.PulseEvent(pulse.pos, pulse.start, pulse.length, pulse.amp, pulse.flat)
                self.pulses.append(PulseStart(LANE_FLUX0 + channel, 0, pulse.time, pulse.start, pulse.length, pulse.flat, pulse.amp))
            output = self.flux_out[channel]
            samples, word, saturated, cut = self.flux[channel].step(event, offset=output.offset())
            word, clamped = output.step(samples, word)
            self.dac["flux"][channel].append(word)
            if saturated or clamped:
                self.sat_lines |= 1 << (6 + channel)
                self.errors.add("SAT")
            value = channel | (LANE_FLUX0 + channel) << 8
            if self.flux[channel].dropped:
                self.info_events.append((cycle + 1, (INFO_FLUX_CUT, channel), value))
            elif cut:
                # the model finds a cut when the new pulse starts, eight cycles after the lane cycle
                self.info_events.append((cycle - LANE_LEAD + 1, (INFO_FLUX_CUT, channel), value))
            if cut:
                self.errors.add("CUT")
            if pulse is not None:
                self.pulse_starts[LANE_FLUX0 + channel] += 1
            busy = busy or self.flux[channel].playing is not None

        settling = sum(1 << channel for channel, output in enumerate(self.flux_out) if not output.settled)
        self.filter_settling.append(settling)
        # The old settings of a dirty channel make its last DAC word in S + 2, so its tail must be over by then
        if self.copy_dirty is not None:
            if settling & self.copy_dirty:
                self.commit_faults.append((cycle, settling & self.copy_dirty))
            self.copy_dirty = None
        start = cycle + flux_bus.SETTLING_LAG
        while self.waiting_copies and self.waiting_copies[0][0] <= start:
            _, calibration, table, version, dirty = self.waiting_copies[0]
            if settling & self._copy_dirty(calibration, dirty) or (self.derived_from or 0) > start:
                break
            self.waiting_copies.pop(0)
            self.copy_starts.append((version, start))
            self.commit(start + COPY_ACTIVE, calibration, table, version, dirty=dirty)

        if self.observer is not None:
            self.observer(self, cycle, inputs)

        for line in range(RO_LINES):
            windows = {}
            line_windows = {qubit - 8 * line: window for qubit, window in inputs.windows.items() if window.line == line}
            records = dsp.record_fields(line_windows)
            # one record state per window event, shared by its tones
            states = {}
            for tone, window in line_windows.items():
                members = frozenset(other for other in line_windows if window.mask >> other & 1)
                running = {other for other in members if not (line_windows[other].late or line_windows[other].gap)}
                states.setdefault((members, window.time), {"running": running, "reported": set(), "bits": 0, "leaked": 0})
            for qubit, window in inputs.windows.items():
                if window.line != line:
                    continue
                tone = qubit - 8 * line
                record, record_gap = records[tone]
                if window.late or window.gap:
                    # a muted window takes no samples and reports in the cycle before it is shown
                    result = dsp.Result(tone, 0, bool(window.late), bool(window.gap), 0, 0, window.time,
                                        bool(window.first), window.mask, bool(window.credit), 0, 0, record, record_gap)
                    self.muted_results.setdefault((line, window.shown - 1), []).append(result)
                else:
                    windows[tone] = dsp.WindowEvent(
                        window.pos, window.len_m1, window.wstart, False, False, bool(window.first), window.mask,
                        bool(window.credit), record=record, record_gap=record_gap
                    )
                members = frozenset(other for other in line_windows if window.mask >> other & 1)
                state = states[(members, window.time)]
                self.window_queue[qubit].append((window, self.window_shots[qubit].popleft(), state))
                if window.first:
                    self.windows.append((cycle, window))
            if any(window.line == line for window in inputs.windows.values()):
                self.pulse_starts[LANE_ACQ0 + line] += 1
            marker = inputs.marker_counts.get(line, 0)
            adc = self.adc(cycle, line) if self.adc else [(0, 0)] * 4
            timebase = 4 * cycle & TIME_MASK
            results = self.feedlines[line].step(adc, self.ro_lines[line].acc, self.ro_lines[line].freq, timebase, windows, marker)
            results = sorted(results + self.muted_results.pop((line, cycle), []), key=lambda result: result.tone)
            self._results(line, results)
            busy = busy or self.feedlines[line].busy or any(key[0] == line for key in self.muted_results)

        self.idle_cycles = 0 if busy else self.idle_cycles + 1
        self.cycle += 1
        self._move()

    def _tone_inputs(self, inputs, base, count, lane):
        pulses = {}
        phases = {}
        for tone in range(count):
            pulse = inputs.tone_pulse.get(base + tone)
            if pulse is not None:
                pulses[tone] = dsp.PulseEvent(pulse.pos, pulse.start, pulse.length, pulse.amp, pulse.flat)
                self.pulses.append(PulseStart(lane, tone, pulse.time, pulse.start, pulse.length, pulse.flat, pulse.amp))
            if base + tone in inputs.tone_phase:
                phases[tone] = list(inputs.tone_phase[base + tone])
        return pulses, phases

    def _line_output(self, cycle, kind, line, output):
        self.dac[kind][line].append(output.word)
        if output.sat:
            self.sat_lines |= 1 << (line if kind == "xy" else 4 + line)
            self.errors.add("SAT")
        if output.cuts:
            self.errors.add("CUT")

    def _tone_starts(self, cycle, lane, pulses, output):
        """Activity start count and ERR_INFO reports of the cuts of one tone line."""
        if pulses:
            self.pulse_starts[lane] += 1
        for tone in output.cuts:
            qubit = tone_qubit(lane, tone)
            self.info_events.append((cycle + 1, (INFO_TONE_CUT, qubit + 16 * (lane >= LANE_RO0)), qubit | lane << 8))

    def _results(self, line, results):
        states = {}
        for result in results:
            qubit = 8 * line + result.tone
            window, shot, state = self.window_queue[qubit].popleft()
            states[result.tone] = state
            state["reported"].add(result.tone)
            value = result_state(result)
            state["bits"] |= int(value == 1) << result.tone
            state["leaked"] |= int(value == 2) << result.tone
            if result.time != window.time:
                raise AssertionError(f"model: qubit {qubit} reports the window at {result.time} before the one at {window.time}")
            result.event_time = window.time
            result.shot = shot
            self.completed[qubit] += 1
            sequence = self.completed[qubit] & 0xFF
            self.registers[qubit] = (int(value == 1) | int(result.late) << 1 | int(result.gap) << 2
                                     | int(value == 2) << 3 | sequence << 8)
            self.register_history[qubit].add(self.registers[qubit])
        # The record holds the bit of every tone the window ran on, all of which have reported by now
        for result in results:
            if not result.record or not result.credit:
                continue
            state = states[result.tone]
            if not state["running"] <= state["reported"]:
                raise AssertionError(f"model: the record of the window at {result.event_time} is built before "
                                     f"tones {sorted(state['running'] - state['reported'])} report")
            self.records.append(Record(result.event_time, self.version, result.mask, state["bits"], int(result.late),
                                       int(result.record_gap), line, result.shot, state["leaked"]))


def record_reserve(value):
    """Credits a shot boundary waits for: RECORD_CFG[5:0], where values above 32 act as 32."""
    return min(value & 0x3F, RECORD_DEPTH)


def result_state(result):
    """State 0, 1 or 2 of a readout result."""
    if result.state not in (0, 1, 2) or result.bit != int(result.state == 1):
        raise AssertionError(f"model: result of tone {result.tone} with bit {result.bit} and state {result.state}")
    return result.state


def _envelope(envelopes, tone):
    return list(envelopes.get(tone, [(0, 0)] * dsp.ENV_SAMPLES))


class DeviceLoop:
    """Closes the loop in Python: XY pulses rotate qubits, readout drive makes ADC samples.

    It watches the lane inputs of a TopModel (pulses start eight cycles after
    they are presented), applies each XY pulse's drive area in the cycle it
    starts, measures a qubit when its readout-drive pulse starts, and returns
    that state's response on the feedline while the readout drive plays.
    """

    def __init__(self, device):
        self.device = device
        self.starts = {}
        self.readout = {}
        self.state = [0] * NUM_QUBITS

    def attach(self, top):
        top.observer = self
        top.adc = lambda cycle, line: self.adc(top, cycle, line)
        return top

    def __call__(self, top, cycle, inputs):
        for tone, pulse in inputs.tone_pulse.items():
            self.starts.setdefault(cycle + dsp.LANE_LEAD, []).append((tone, pulse))
        for tone, pulse in self.starts.pop(cycle, []):
            if tone < 16:
                line = top.xy_lines[tone // 4]
                gain = dsp.tone_gain(line.amp[tone % 4], pulse.amp)
                envelope = line.envelopes[tone % 4]
                area = drive_area(envelope, pulse.start, pulse.length, pulse.flat, gain, line.frame[tone % 4])
                self.device.drive(tone, area)
            else:
                qubit = tone - 16
                self.state[qubit] = self.device.measure(qubit)
                first = 4 * cycle + pulse.pos
                self.readout[qubit] = (first, first + pulse.length + pulse.flat)

    def adc(self, top, cycle, line):
        ro = top.ro_lines[line]
        phases = []
        drive = []
        states = []
        for tone in range(8):
            qubit = 8 * line + tone
            first, end = self.readout.get(qubit, (0, 0))
            phases.append([(ro.acc[tone] + k * ro.freq[tone]) & 0xFFFFFFFF for k in range(4)])
            drive.append([1.0 if first <= 4 * cycle + k < end else 0.0 for k in range(4)])
            states.append(self.state[qubit])
        samples = self.device.feedline_adc(line, phases, drive, states)
        return [(int(i), int(q)) for i, q in samples]
