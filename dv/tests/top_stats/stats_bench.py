"""Shot programs, the statistics model fed from the top model, and the snapshot reader."""

import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(TESTS / "top"))
sys.path.insert(0, str(TESTS / "top_review"))
sys.path.insert(0, str(TESTS / "top_power"))

from cocotb.triggers import ClockCycles  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from bridge import DeviceBridge  # noqa: E402
from power_bench import check_placement  # noqa: E402
from test_top import adc_source  # noqa: E402
from test_top_review import EPOCH, Block, review_setup  # noqa: E402
from rqc_model.stats import HIST_BINS, QUBITS, Report, Stats, hist_cfg_word  # noqa: E402
from rqc_model.issue import EV_WINDOW, LANE_ACQ0, mask_bits  # noqa: E402
from rqc_model.top import TopModel  # noqa: E402

HIST_CFG = hostlib.RESULTS + 0x120
SNAPSHOT = hostlib.RESULTS + 0x128
SNAP_SHOTS = hostlib.RESULTS + 0x130
EXCITED = hostlib.RESULTS + 0x200
IQ = hostlib.RESULTS + 0x400
TAKE = 1
CLEAR = 2
READY = 1
BUSY = 2

# The boundary is chosen after the 512-cycle sweep of the histogram copy. We
# allow a few cycles of pipeline on top, both for the write and the choice.
SWEEP_CYCLES = 512
CHOICE_SLACK = 16
XY_AMPLITUDE = 0x4000


class StatsTopModel(TopModel):
    """The top model with its window results and markers fed to a Stats model.

    Stats carries over from run to run, so each run's model adds its feedline
    shot numbers to the shots the feedline had closed before it, and feeds
    only the cycles that Stats has not seen yet.
    """

    def __init__(self, setup, stats, adc=None, sync_cycle=0):
        super().__init__(setup, adc=adc, sync_cycle=sync_cycle)
        self.stats = stats
        self.shot_base = list(stats.line_count)
        self.reports = {}
        self.markers_taken = [0, 0]
        self.markers_due = []
        self.outstanding = [{}, {}]
        self.core_done = False
        core_run = self.core.run

        def run_and_mark(*args, **kwargs):
            result = core_run(*args, **kwargs)
            self.core_done = True
            return result

        self.core.run = run_and_mark

    def drained(self):
        if self.issue is None:
            return True
        return (self.core_done and self.pushed == len(self.core.fifo) and self.idle_cycles > 0
                and self.timeline.idle())

    def _count_shots(self, event):
        super()._count_shots(event)
        if event.type == EV_WINDOW:
            line = event.lane - LANE_ACQ0
            shot = self.markers_written[line]
            self.outstanding[line][shot] = self.outstanding[line].get(shot, 0) + len(mask_bits(event.tones))

    def _results(self, line, results):
        super()._results(line, results)
        for result in results:
            self.outstanding[line][result.shot] -= 1
            self.reports[8 * line + result.tone] = Report(
                bit=result.bit, late=int(result.late), gap=int(result.gap),
                i=result.acc_i, q=result.acc_q, shot=result.shot + self.shot_base[line],
            )

    def _marker_free(self, line, shot):
        """Every window queued before the marker that closes ``shot`` has reported."""
        return all(count == 0 for earlier, count in self.outstanding[line].items() if earlier <= shot)

    def step(self):
        cycle = self.cycle
        self.reports = {}
        super().step()

        # feedline cycles count from the model's first cycle
        for line, feedline in enumerate(self.feedlines):
            while self.markers_taken[line] < len(feedline.markers):
                marker = feedline.markers[self.markers_taken[line]]
                self.markers_taken[line] += 1
                shot = self.markers_taken[line] - 1
                self.markers_due.append((marker.not_before + self.sync_cycle, line, shot))

        # a marker also waits for windows queued before it that play after its time
        passing = []
        waiting = []
        for due, line, shot in self.markers_due:
            if due <= cycle and self._marker_free(line, shot) and line not in passing:
                passing.append(line)
            else:
                waiting.append((due, line, shot))
        self.markers_due = waiting
        passing = tuple(sorted(passing))

        if cycle < self.stats.cycle:
            if self.reports or passing:
                raise AssertionError(f"traffic in cycle {cycle}, which an earlier run already fed")
            return
        self.stats.cycle = cycle
        self.stats.step(self.reports, passing, drained=self.drained())


@dataclass
class Reading:
    """One snapshot as the host read it, with the bench cycles around its request."""

    clear: bool
    before: int
    after: int
    value: int = 0
    shots: int = 0
    excited: list = field(default_factory=list)
    iq: list = field(default_factory=list)
    bins: list = field(default_factory=list)

    @property
    def end(self):
        return self.value >> 32


def random_subset(rng, count):
    return rng.sample(range(QUBITS), count)


def shot_program(rng, shots, gap, tail_measure=False, marker_gap=True, gaps=None):
    """Shots of a random X90 layer and a measurement of every qubit.

    With marker_gap the marker is placed ``gap`` samples after the
    measurement (or ``gaps[shot]``), otherwise it follows the measurement at
    once with an earlier time than its windows. With tail_measure the
    program measures once more after the last marker, which leaves a shot
    open with windows when it halts.
    """
    lines = [f"        ADDI    r5, r0, {gap}"]
    for shot in range(shots):
        if gaps is not None:
            lines.append(f"        ADDI    r5, r0, {gaps[shot]}")
        mask = rng.randrange(1, 1 << QUBITS)
        lines += [
            "        QBUNDLE 1, wait 32",
            f"          X90   0x{mask:04x}",
            "        QBUNDLE 1, wait 32",
            "          MEASRO 0xffff",
        ]
        if marker_gap:
            lines.append("        QWAITR  r5")
        lines.append("        QSHOT")
    if tail_measure:
        lines += ["        QBUNDLE 1, wait 32", "          MEASRO 0xffff"]
    lines.append("        HALT")
    return "\n".join(lines) + "\n"


def stats_setup(program):
    setup = review_setup(program, xy_tones=range(16), ro_qubits=range(16), weight_qubits=range(16))
    for tone in range(16):
        setup.calibration.tone_amp[tone] = XY_AMPLITUDE
    return setup


class StatsBlock(Block):
    """The block with a device in the loop, a shared Stats model and the snapshot reader."""

    def __init__(self, dut, seed):
        super().__init__(dut)
        self.seed = seed
        self.stats = Stats()
        self.readings = []
        self.checked = 0

    async def bring_up(self, setup):
        await self.bench.start()
        await self.load(setup)
        self.faults.check("VERSION after the first commit", await self.host.commit(), setup.version)
        self.bench.bridge = DeviceBridge(setup.calibration, EPOCH & ~3, programs.pi_areas(setup), seed=self.seed)
        await self.bench.sync(EPOCH)
        await self.host.clear_errors()
        self.stats.cycle = EPOCH >> 2

    async def configure(self, select):
        """HIST_CFG while no shot closes, so the model can apply it at once."""
        await self.host.write64(HIST_CFG, hist_cfg_word(select, len(select)))
        self.stats.configure(select, len(select))

    async def request(self, clear=False, limit=6000, poll=16):
        """TAKE or CLEAR, wait for BUSY to drop and read the snapshot. Returns the Reading or None on time-out."""
        before = self.bench.cycle
        await self.host.write64(SNAPSHOT, CLEAR if clear else TAKE)
        reading = Reading(clear, before, self.bench.cycle)
        waited = 0
        value = await self.host.read64(SNAPSHOT)
        while value & BUSY:
            if waited >= limit:
                self.faults.add(f"snapshot requested in bench cycles {before} to {reading.after} still BUSY "
                                f"after {waited} cycles: SNAPSHOT 0x{value:x}")
                return None
            await ClockCycles(self.dut.clk, poll)
            waited += poll
            value = await self.host.read64(SNAPSHOT)
        reading.value = value
        if not clear:
            reading.shots = await self.host.read64(SNAP_SHOTS)
            data = await self.host.read(EXCITED, 8 * QUBITS)
            reading.excited = [int.from_bytes(data[8 * q : 8 * q + 8], "little") for q in range(QUBITS)]
            data = await self.host.read(IQ, 0x20 * QUBITS)
            reading.iq = [int.from_bytes(data[8 * k : 8 * k + 8], "little") for k in range(4 * QUBITS)]
            data = await self.host.read(hostlib.HISTOGRAM, 4 * HIST_BINS)
            reading.bins = [int.from_bytes(data[4 * b : 4 * b + 4], "little") for b in range(HIST_BINS)]
        self.readings.append(reading)
        return reading

    def model(self, setup, cursor, last):
        """Run the model of one program run, feeding the shared Stats model."""
        model = StatsTopModel(setup, self.stats, adc=adc_source(self.bench), sync_cycle=self.bench.epoch >> 2)
        expected = model.run(cursor, end_cycle=self.bench.timebase_cycle(last))
        check_placement(self, expected)
        return expected

    def check_readings(self):
        """Every reading not yet checked, in order, against the Stats model."""
        while self.checked < len(self.readings):
            reading = self.readings[self.checked]
            self.checked += 1
            label = f"snapshot {self.checked} ({'CLEAR' if reading.clear else 'TAKE'})"
            first = self.bench.timebase_cycle(reading.before) + SWEEP_CYCLES
            last = self.bench.timebase_cycle(reading.after) + SWEEP_CYCLES + CHOICE_SLACK
            allowed = {self.stats.boundary(cycle) for cycle in range(first, last + 1)}
            ends = sorted({end for end, done in allowed if done is not None})
            if reading.end not in ends:
                self.faults.add(f"{label}: END {reading.end}, the boundary rule allows {ends} "
                                f"for a choice in timebase cycles {first} to {last}")
            previous = self.stats.last_end
            expected = self.stats.snapshot(self.bench.timebase_cycle(reading.before), reading.end, discard=reading.clear)
            if reading.clear:
                self.faults.check(f"{label}: SNAPSHOT", reading.value, reading.end << 32)
                continue
            self.faults.check(f"{label}: SNAPSHOT", reading.value, expected.end << 32 | READY)
            self.faults.check(f"{label}: COUNTED", reading.shots & 0xFFFFFFFF, expected.counted)
            self.faults.check(f"{label}: LOST", reading.shots >> 32, expected.lost)
            self.faults.check(f"{label}: COUNTED + LOST", expected.counted + expected.lost, reading.end - previous)
            self.faults.check(f"{label}: EXCITED", reading.excited, expected.excited)
            for qubit in range(QUBITS):
                words = reading.iq[4 * qubit : 4 * qubit + 4]
                want = [expected.sum_i[qubit], expected.sum_q[qubit], expected.windows[qubit], 0]
                self.faults.check(f"{label}: IQ words of qubit {qubit}", words, want)
            self.faults.check(f"{label}: histogram", reading.bins, [expected.bin(b) for b in range(HIST_BINS)])

    async def snapshots_while_running(self, rng, shots, spacing):
        """TAKE at random moments while SHOT_COUNT is below ``shots``."""
        while await self.shot_count() < shots:
            await ClockCycles(self.dut.clk, rng.randint(*spacing))
            if await self.shot_count() >= shots:
                break
            await self.request()


def shot_seed(seed, salt):
    return random.Random(f"{seed}-{salt}")
