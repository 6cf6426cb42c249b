"""Random calibration commits at random moments, checked word for word against the model."""

import bisect
import os
import random
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(TESTS / "top"))
sys.path.insert(0, str(TESTS / "top_review"))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from bench import XY_LINES  # noqa: E402
from bridge import DeviceBridge  # noqa: E402
from commit_check import (  # noqa: E402
    DISABLED,
    MEASURE_OP,
    MEASURE_WAIT,
    PULSE_OP,
    READOUT_FREQ,
    READOUT_QUBITS,
    WINDOW_DELAY,
    WINDOW_LENGTH,
    flux_envelope,
    frequency_word,
    random_version,
    write_tail_channel,
)
from flux_filters import FILTER_DIRTY, FILTER_SETTLING  # noqa: E402
from test_top import adc_source, compare_dac  # noqa: E402
from test_top_review import EPOCH, Block, complex_bytes, drive_envelope  # noqa: E402
from rqc_model import asm, dsp  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.timeline import REBASE_LEAD  # noqa: E402
from rqc_model.top import COMMIT_WRITE_START, COPY_ACTIVE, Calibration, Record, Setup, TopModel  # noqa: E402

REBASE = 0x078
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
COMMITS = int(os.environ.get("COMMIT_COUNT", "8"))
SHOTS_PER_RUN = 128
MAX_DELAY = 400
# A STOP comes at least this long after the last commit, so the shot after a
# commit at a boundary always reaches its measurement
MIN_STOP_DELAY = 64
# The first commits take every mode once, later ones draw them
MODES = ("running", "copy", "stopped", "halted")
MODE_WEIGHTS = (6, 2, 1, 1)
SHOT_GAP = 160
# A commit may wait for a 2 us tail, about 9,000 cycles
WATCHDOG_US_PER_COMMIT = 40
POP_INTERVAL = 120
OPCODES = {"P": PULSE_OP, "M": MEASURE_OP}
READOUT_SAMPLES = 32

# A running commit is requested only while at least this many boundaries of
# the run are still to come, so it takes effect at one of them
BOUNDARY_MARGIN = 4
# Each shot hands issue six entries: two bundle headers with their operation
# words, the QWAITR and the QSHOT
ENTRIES_PER_SHOT = 6
PULSE_ENTRIES = 2
MEASURE_ENTRIES = 4
# From the cursor a shot boundary leaves to the window of the next shot
WINDOW_OFFSET = 32 + MEASURE_WAIT + WINDOW_DELAY
# For a commit at a shot boundary the interface specification does not give
# the copy's start, so this is quantum issue's timing from the
# microarchitecture notes: issue leaves the boundary in S + 259.
COPY_LEAVE = 259
# Records never run out of credit here: RECORD_CFG holds back a shot until
# both of its windows have one
RECORD_RESERVE = 2
UNLIMITED_CREDITS = 1 << 30
FLUX_SCALE = 0x4000
# Cycles after FILTER_SETTLING clears before a COMMIT to a stopped block, so
# that its copy starts in the cycle after the write
SETTLED_MARGIN = 16
SETTLE_BOUND = 8
# Bring-up commits version 1 without filters and this one with them
FIRST_VERSION = 2
# A COMMIT to a stopped or halted block is written either once the written
# channels have settled or at once; the first such commit goes at once, the
# second waits, and later ones draw
UNWAITED_SHARE = 0.5
WATCH_INTERVAL = 8
# COPY_BUSY is set from S + 1 and the opcode table copy takes 256 cycles
COPY_BUSY_CYCLES = 250
# With three-state versions, this share of the commits to a running program
# is written half way through a window, about four cycles after the CTRL
# write is sent
MID_WINDOW_SHARE = 0.5
MID_WINDOW_LEAD = 4


def commit_program(rng):
    """Short shots in a loop: one random qubit per XY line, XY and flux, then a measurement of qubits 0 and 8.

    Returns the program and the flux channels it pulses.
    """
    lines = [f"        ADDI    r5, r0, {SHOT_GAP}", f"        LSET    lc0, {SHOTS_PER_RUN // 4}", "body:"]
    pulsed = set()
    for _ in range(4):
        mask = sum(1 << (4 * line + rng.randrange(4)) for line in range(XY_LINES))
        pulsed |= {qubit for qubit in range(16) if mask >> qubit & 1}
        lines += [
            "        QBUNDLE 1, wait 32",
            f"          P     0x{mask:04x}",
            f"        QBUNDLE 1, wait {MEASURE_WAIT}",
            "          M     0x0101",
            "        QWAITR  r5",
            "        QSHOT",
        ]
    lines += ["        LOOP    lc0, body", "        HALT"]
    return asm.assemble("\n".join(lines) + "\n", OPCODES), sorted(pulsed)


def base_calibration(version):
    calibration = Calibration()
    calibration.tone_freq[:16] = version.tone_freq
    calibration.tone_amp[:16] = version.tone_amp
    for channel in range(16):
        calibration.flux_scale[channel] = FLUX_SCALE
        calibration.flux_offset[channel] = (211 * channel - 1500) & 0xFFFF
    version.apply_filters(calibration)
    for qubit in range(16):
        calibration.tone_freq[16 + qubit] = frequency_word(READOUT_FREQ.get(qubit, 0.1))
        calibration.tone_amp[16 + qubit] = 0x8000
    for qubit, (cos, sin, threshold) in version.disc.items():
        calibration.disc_cos[qubit] = cos & 0xFFFF
        calibration.disc_sin[qubit] = sin & 0xFFFF
        calibration.disc_thr[qubit] = threshold & 0xFFFFFFFF
    for qubit, mode in version.disc_mode.items():
        calibration.disc_mode[qubit] = mode
    for qubit, (cos, sin, threshold) in version.disc2.items():
        calibration.disc2_cos[qubit] = cos & 0xFFFF
        calibration.disc2_sin[qubit] = sin & 0xFFFF
        calibration.disc2_thr[qubit] = threshold & 0xFFFFFFFF
    return calibration


def opcode_table(version):
    table = [OpEntry() for _ in range(256)]
    table[PULSE_OP] = version.pulse
    table[MEASURE_OP] = version.measure
    return table


@dataclass
class CopyRead:
    """VERSION, STATUS and FILTER_SETTLING, read in turn while a commit waits, each as (value, first, last cycle)."""

    number: int
    dirty: int
    version: tuple
    status: tuple
    settling: tuple


@dataclass
class Run:
    """One RUN: its CURSOR_START, whether STOP ended it, and REBASE once it drained."""

    cursor: int
    stopped: bool = False
    boundaries: int = 0
    last_cursor: int = 0
    polled: dict = field(default_factory=dict)


class CommitBench(Block):
    """The block with the version table, the runs, the host's VERSION reads and the popped records."""

    def __init__(self, dut):
        super().__init__(dut)
        self.envelope = drive_envelope()
        self.weights = [(8000, 0)] * WINDOW_LENGTH
        self.versions = {}
        self.version_reads = []
        self.records = []
        self.popping = True
        self.copies = 0
        self.runs = []
        self.between = []
        self.requests = []
        self.pulsed = range(16)
        self.settle_rng = random.Random(f"{SEED}-settle")
        self.planned_between = 0
        self.copy_reads = []
        self.unwaited = []
        # Three-state versions draw from a generator of their own, None in release 1.1 runs
        self.states = None
        # (version, bench cycle the COMMIT was sent in, bench cycle it was done in, aimed at a window)
        self.running_requests = []

    async def write_version(self, version):
        words = version.register_words()
        for offset in sorted(words):
            await self.host.write64(hostlib.CAL_SHADOW + offset, words[offset])
        await self.host.write(hostlib.OPTABLE + 32 * PULSE_OP, version.pulse.to_bytes())
        await self.host.write(hostlib.OPTABLE + 32 * MEASURE_OP, version.measure.to_bytes())
        # The copy before cleared every bit, so the bits are this version's writes
        self.faults.check(f"FILTER_DIRTY after writing version {version.number}", await self.host.read64(FILTER_DIRTY),
                          version.written)

    async def wait_settled(self, channels):
        """Wait until none of ``channels`` is settling; a COMMIT to a stopped block then starts its copy at once."""
        for _ in range(2000):
            if not await self.host.read64(FILTER_SETTLING) & channels:
                await ClockCycles(self.dut.clk, SETTLED_MARGIN)
                return
            await ClockCycles(self.dut.clk, 16)
        self.faults.add(f"channels 0x{channels:04x} never settled before a COMMIT")

    async def bring_up(self, program, first):
        """Version 1 without filters, then version 2, ``first``, with them.

        A commit loads a filter with the offset from before it, so filters
        committed with the first offsets would start on a step. In a commit of
        their own they start settled, as the model starts them.
        """
        await self.bench.start()
        await self.host.load_program(program)
        calibration = base_calibration(first)
        await self.host.load_calibration(calibration)
        plain = replace(first, number=1, filters=[DISABLED] * 16, written=0)
        await self.write_version(plain)
        for tone in range(16):
            await self.host.write(hostlib.TONE_ENV + 0x2000 * tone, complex_bytes(self.envelope[:64]))
        flux = b"".join((value & 0xFFFF).to_bytes(2, "little") for value in flux_envelope())
        for channel in range(16):
            await self.host.write(hostlib.FLUX_ENV + 0x1000 * channel, flux)
        readout = programs.readout_drive()
        for qubit in READOUT_QUBITS:
            await self.host.write(hostlib.TONE_ENV + 0x2000 * (16 + qubit), complex_bytes(readout))
            await self.host.write(hostlib.WEIGHTS + 0x1000 * qubit, complex_bytes(self.weights))
        await self.host.set_csr(hostlib.RECORD_CFG, RECORD_RESERVE)
        await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
        await self.commit_and_wait(1)
        await self.write_version(first)
        await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
        await self.commit_and_wait(1)
        self.faults.check("FILTER_DIRTY after the first commits", await self.host.read64(FILTER_DIRTY), 0)
        self.versions[1] = plain
        self.versions[FIRST_VERSION] = first
        areas = [1.0] * 16
        self.bench.bridge = DeviceBridge(calibration, EPOCH & ~3, areas, seed=SEED)
        await self.bench.sync(EPOCH)
        await self.host.clear_errors()

    async def version(self):
        value = await self.host.csr(hostlib.VERSION)
        self.version_reads.append((self.bench.cycle, value))
        return value

    async def commit_and_wait(self, steps, limit=40_000):
        before = self.version_reads[-1][1] if self.version_reads else 0
        busy = hostlib.STATUS_COMMIT_PENDING | hostlib.STATUS_COPY_BUSY
        await self.host.wait_status(lambda status: not status & busy, "the commit", limit)
        after = await self.version()
        self.faults.check(f"VERSION after {steps} copies from {before}", after, (before + steps) & 0xFFFF)
        self.copies += steps

    async def commit_write_cycle(self):
        """Write COMMIT and return its write cycle, from the cycles whose closing edges accept its AW and W beats.

        No other write is in flight, so by the interface specification the
        write cycle is the later of the second cycle after the AW beat and the
        first cycle after the W beat.
        """
        dut = self.dut
        beats = {"aw": [], "w": []}

        async def watch():
            while True:
                await FallingEdge(dut.clk)
                await ReadOnly()
                for channel, cycles in beats.items():
                    valid = getattr(dut, f"s_axi_{channel}valid").value
                    ready = getattr(dut, f"s_axi_{channel}ready").value
                    if valid == 1 and ready == 1:
                        cycles.append(self.bench.cycle)

        watcher = cocotb.start_soon(watch())
        await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
        watcher.cancel()
        if len(beats["aw"]) != 1 or len(beats["w"]) != 1:
            self.faults.add(f"the COMMIT write took AW beats {beats['aw']} and W beats {beats['w']}")
            return self.bench.cycle
        return max(beats["aw"][0] + 2, beats["w"][0] + 1)

    async def pop_records(self):
        while self.popping:
            await ClockCycles(self.dut.clk, POP_INTERVAL)
            # pop only what RECORD_COUNT holds, so the two halves are of one record
            held = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT) & 0x3F
            for _ in range(held):
                low = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_LO)
                high = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_HI)
                value = low | high << 64
                if not value >> 127:
                    self.faults.add(f"RECORD_COUNT held {held} but a pop read an empty FIFO")
                    break
                self.records.append(Record.decode(value))

    async def state(self):
        return await self.host.csr(hostlib.STATUS) & 3

    async def rebase(self):
        value = await self.host.csr(REBASE)
        return value >> 48, value & ((1 << 48) - 1)

    async def start_run(self):
        """RUN once both windows of the first shot can have a credit; keep CURSOR_START."""
        for _ in range(1000):
            free = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT) >> 8 & 0x3F
            if free >= RECORD_RESERVE:
                break
            await ClockCycles(self.dut.clk, POP_INTERVAL)
        await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)
        self.runs.append(Run(await self.host.csr(hostlib.CURSOR_START)))

    async def end_run(self, stopped):
        """The drained block's REBASE: boundaries of the run and the cursor of the last."""
        run = self.runs[-1]
        run.stopped = stopped
        run.boundaries, run.last_cursor = await self.rebase()

    async def boundaries_left(self):
        count, _ = await self.rebase()
        return SHOTS_PER_RUN - count

    def settle_wait(self):
        """Whether a COMMIT planned for a stopped or halted block waits until its written channels have settled."""
        self.planned_between += 1
        if self.planned_between <= 2:
            return self.planned_between == 2
        return self.settle_rng.random() >= UNWAITED_SHARE

    async def timed_read(self, address):
        """A register read as (value, bench cycle it was sent in, bench cycle its data came back in)."""
        first = self.bench.cycle
        value = await self.host.read64(address)
        return value, first, self.bench.cycle

    async def watch_copy(self, number, dirty, limit=20_000):
        """Read VERSION, STATUS and FILTER_SETTLING in turn until the copy is done, and keep every read.

        A FILTER_SETTLING read that still shows a written channel was served
        before the copy could start, so the two reads before it must show
        the old version and the commit pending with no copy running.
        """
        busy = hostlib.STATUS_COMMIT_PENDING | hostlib.STATUS_COPY_BUSY
        old = (number - 1) & 0xFFFF
        for _ in range(limit):
            version = await self.timed_read(hostlib.CSR + hostlib.VERSION)
            status = await self.timed_read(hostlib.CSR + hostlib.STATUS)
            settling = await self.timed_read(FILTER_SETTLING)
            self.copy_reads.append(CopyRead(number, dirty, version, status, settling))
            if settling[0] & dirty and (version[0] & 0xFFFF != old or status[0] & busy != hostlib.STATUS_COMMIT_PENDING):
                self.faults.add(f"version {number}: VERSION {version[0] & 0xFFFF} and STATUS 0x{status[0]:x} read in "
                                f"bench cycles {version[1]} to {status[2]}, before FILTER_SETTLING "
                                f"0x{settling[0] & 0xFFFF:04x} still showed written channels 0x{dirty:04x}")
            if not status[0] & busy:
                return
            await ClockCycles(self.dut.clk, WATCH_INTERVAL)
        self.faults.add(f"the copy of version {number} did not finish in {limit} reads")

    async def one_commit(self, rng, number, mode):
        """New shadow values, a random wait and a commit in ``mode``; returns the mode taken and the copies."""
        previous = self.versions[number - 1]
        version = random_version(rng, number, previous, self.pulsed, states=self.states)
        wait = True
        if mode in ("stopped", "halted"):
            wait = self.settle_wait()
            if not wait:
                write_tail_channel(self.settle_rng, version, previous, self.pulsed)
        await self.write_version(version)
        delay = rng.randint(0, MAX_DELAY)
        if mode == "halted":
            await self.host.wait_status(lambda status: status & 3 == hostlib.HALTED, "the program to halt", 20_000)
        else:
            await ClockCycles(self.dut.clk, max(delay, MIN_STOP_DELAY) if mode == "stopped" else delay)
        if await self.state() != hostlib.RUNNING:
            mode = "halted"
        elif mode != "stopped" and await self.boundaries_left() < BOUNDARY_MARGIN:
            await self.host.wait_status(lambda status: status & 3 == hostlib.HALTED, "the program to halt", 20_000)
            mode = "halted"
        if mode == "stopped":
            await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
        between = mode in ("stopped", "halted")
        if between:
            await self.host.wait_drained()
            await self.end_run(mode == "stopped")
            if wait:
                await self.wait_settled(version.written)
            self.requests.append((number, self.bench.cycle))
            self.between.append((await self.commit_write_cycle(), number, wait))
        else:
            aimed = False
            if self.states is not None and self.states.random() < MID_WINDOW_SHARE:
                aimed = await self.wait_mid_window()
            self.requests.append((number, self.bench.cycle))
            sent = self.bench.cycle
            await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
            self.running_requests.append((number, sent, self.bench.cycle, aimed))
        steps = 1
        self.versions[number] = version
        if mode == "copy":
            mode = "copy missed"
            for _ in range(1000):
                status = await self.host.csr(hostlib.STATUS)
                if status & hostlib.STATUS_COPY_BUSY:
                    await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
                    steps = 2
                    mode = "copy"
                    self.versions[number + 1] = version
                    break
                if not status & hostlib.STATUS_COMMIT_PENDING:
                    break
                await ClockCycles(self.dut.clk, 2)
        if between and not wait:
            mode = f"{mode} unsettled"
            self.unwaited.append(number)
            await self.watch_copy(number, version.written)
        await self.commit_and_wait(steps)
        if between:
            await self.start_run()
        return mode, steps

    async def wait_mid_window(self, limit=64):
        """Wait until the CTRL write sent next lands half way through the window of the shot in progress.

        The window of the shot after a boundary starts WINDOW_OFFSET samples
        after the cursor that REBASE shows for it. Returns False when no
        such window came within ``limit`` reads of REBASE.
        """
        bench = self.bench
        for _ in range(limit):
            _, cursor = await self.rebase()
            middle = ((cursor + WINDOW_OFFSET) >> 2) + WINDOW_LENGTH // 8 - MID_WINDOW_LEAD
            now = bench.timebase_cycle(bench.cycle)
            if now <= middle:
                await ClockCycles(self.dut.clk, middle - now)
                return True
            await ClockCycles(self.dut.clk, 4)
        return False


def active_versions(reads, bench, time):
    """Versions that can be active at sample ``time``: from the last read before it to the first after it."""
    cycles = [bench.timebase_cycle(cycle) for cycle, _ in reads]
    index = bisect.bisect_right(cycles, time >> 2)
    low = reads[index - 1][1] if index else reads[0][1]
    high = reads[index][1] if index < len(reads) else reads[-1][1]
    return range(low, high + 1)


@cocotb.test(timeout_time=WATCHDOG_US_PER_COMMIT * COMMITS + 200, timeout_unit="us")
async def random_commits(dut):
    """Random shadow values committed at random moments; every DAC word and record checked against the model."""
    block = await commit_run(dut)
    block.faults.finish()


async def commit_run(dut, states=False, observe=None):
    """The random commits; returns the bench with its faults, which the caller finishes.

    With ``states`` every version also draws the readout tones' mode and
    second line from a generator of its own, and ``observe(model)`` sees
    the model before it runs.
    """
    rng = random.Random(f"{SEED}-commits")
    block = CommitBench(dut)
    if states:
        block.states = random.Random(f"{SEED}-states")
    program, block.pulsed = commit_program(rng)
    first = random_version(rng, FIRST_VERSION, pulsed=block.pulsed, states=block.states)
    await block.bring_up(program, first)
    await block.start_run()
    popper = cocotb.start_soon(block.pop_records())

    modes = {}
    number = FIRST_VERSION + 1
    made = 0
    while number <= COMMITS + FIRST_VERSION:
        mode = MODES[made] if made < len(MODES) else rng.choices(MODES, weights=MODE_WEIGHTS)[0]
        made += 1
        mode, steps = await block.one_commit(rng, number, mode)
        modes[mode] = modes.get(mode, 0) + 1
        dut._log.info(f"version {number} committed {mode}, {steps} copies, in bench cycle {block.bench.cycle}")
        number += steps
    await block.host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
    await block.host.wait_drained()
    await block.end_run(True)
    await ClockCycles(dut.clk, 2 * POP_INTERVAL)
    block.popping = False
    await popper
    last = block.bench.cycle
    dut._log.info(f"{block.copies} copies, modes {modes}, {len(block.runs)} runs, {len(block.records)} records")

    check_commits(block, program, last, observe)
    return block


class CommitPlan:
    """Where each commit took effect, each run's cursors and where each STOP cut issue, from the records and REBASE.

    A stopped run's last shot has no marker, so it shares its shot number
    with the next run's first shot. Records are therefore grouped by run
    first, by their window times.
    """

    def __init__(self, block):
        self.block = block
        self.faults = block.faults
        # Timebase cycle S of the copy that made each version
        self.copy_starts = {}
        starts = [run.cursor for run in block.runs]
        self.shots = [{} for _ in block.runs]
        for index, record in enumerate(block.records):
            run = bisect.bisect_right(starts, record.time) - 1
            known = self.shots[run].setdefault(record.shot, (record.version, record.time))
            if known != (record.version, record.time):
                self.faults.add(f"record {index}: shot {record.shot} at t={record.time} with version "
                                f"{record.version}, its other window at t={known[1]} with version {known[0]}")

    def version(self, run, shot):
        return self.shots[run][shot][0] if shot in self.shots[run] else None

    def cursor_after(self, run, shot):
        """Cursor that the boundary closing shot ``shot - 1`` left, from the window of shot ``shot``."""
        return self.shots[run][shot][1] - WINDOW_OFFSET if shot in self.shots[run] else None

    def place(self, model):
        """Give the model every commit and return (run, rebase map, entries left to issue) per run."""
        block = self.block
        bench = block.bench
        plans = []
        first_shot = 0
        for run_index, run in enumerate(block.runs):
            rebase = {}
            for number in range(1, run.boundaries):
                cursor = self.cursor_after(run_index, first_shot + number)
                if cursor is not None:
                    rebase[number] = cursor
            if run.boundaries:
                rebase[run.boundaries] = run.last_cursor
            for number in range(1, run.boundaries):
                shot = first_shot + number
                before, after = self.version(run_index, shot - 1), self.version(run_index, shot)
                if before is None or after is None or after == before:
                    continue
                copies = after - before
                leave = (rebase[number] >> 2) - REBASE_LEAD
                start = leave - COPY_LEAVE * copies
                version = block.versions[after]
                model.commit(start + COPY_ACTIVE, base_calibration(version), opcode_table(version), after,
                             boundary=shot, dirty=block.versions[before + 1].written)
                self.copy_starts[before + 1] = start
            entries = None
            if run.stopped:
                partial = first_shot + run.boundaries
                entries = ENTRIES_PER_SHOT * run.boundaries
                if partial in self.shots[run_index]:
                    entries += MEASURE_ENTRIES
                elif self.pulse_after(run.last_cursor if run.boundaries else run.cursor):
                    entries += PULSE_ENTRIES
            plans.append((run, rebase, entries))
            first_shot += run.boundaries
        # The model starts each copy once the written channels have settled
        for write_cycle, number, _ in block.between:
            version = block.versions[number]
            model.commit_written(bench.timebase_cycle(write_cycle), base_calibration(version), opcode_table(version),
                                 number, dirty=version.written)
        return plans

    def take_copy_starts(self, model):
        """The start of each copy the model held for settling channels; a waited one starts after its write cycle."""
        bench = self.block.bench
        starts = dict(model.copy_starts)
        for write_cycle, number, waited in self.block.between:
            if number not in starts:
                self.faults.add(f"the model never started the copy of version {number}")
                continue
            self.copy_starts[number] = starts[number]
            after_write = bench.timebase_cycle(write_cycle) + COMMIT_WRITE_START
            if waited and starts[number] != after_write:
                self.faults.add(f"version {number}: the host waited for its channels, but the model starts the copy "
                                f"in timebase cycle {starts[number]}, not {after_write}")
        if model.waiting_copies:
            self.faults.add(f"copies the model never started: {[item[3] for item in model.waiting_copies]}")

    def pulse_after(self, cursor):
        """True when an XY line plays where the first pulse after ``cursor`` would start.

        STOP leaves issue a number of entries that the specification leaves to
        pipeline timing. The records show whether the measurement of the last
        shot was issued; without it, this tells whether its pulse bundle was.
        """
        bench = self.block.bench
        first = bench.bench_cycle((cursor + 32) >> 2)
        for cycle in range(first, first + 2):
            for line in range(XY_LINES):
                if cycle in bench.capture and bench.xy_word(cycle, line):
                    return True
        return False


def commit_setup(block, program):
    first = block.versions[FIRST_VERSION]
    envelopes = {tone: block.envelope for tone in range(16)}
    readout = programs.readout_drive() + [(0, 0)] * (dsp.ENV_SAMPLES - READOUT_SAMPLES)
    for qubit in READOUT_QUBITS:
        envelopes[16 + qubit] = readout
    weights = {qubit: block.weights + [(0, 0)] * (dsp.WEIGHT_SAMPLES - WINDOW_LENGTH) for qubit in READOUT_QUBITS}
    flux = flux_envelope()
    flux += [0] * (dsp.ENV_SAMPLES - len(flux))
    return Setup(program, opcode_table(first), base_calibration(first), tone_envelopes=envelopes,
                 flux_envelopes={channel: flux for channel in range(16)}, weights=weights, version=FIRST_VERSION)


def check_commits(block, program, last, observe=None):
    bench = block.bench
    faults = block.faults
    model = TopModel(commit_setup(block, program), adc=adc_source(bench), sync_cycle=bench.epoch >> 2)
    if observe is not None:
        observe(model)
    plan = CommitPlan(block)
    plans = plan.place(model)
    uncertain = []
    rebase_faults = []
    for index, (run, rebase, entries) in enumerate(plans):
        final = index == len(plans) - 1
        # Earlier runs stop as soon as the queues are empty, since the model steps on through the next RUN
        expected = model.run(run.cursor, end_cycle=bench.timebase_cycle(last) if final else None, tail=0,
                             credits=UNLIMITED_CREDITS, rebase=rebase, stop_after=entries)
        uncertain += [item for item in expected.uncertain if item[0] != "queue full, issue stalls"]
        rebase_faults += expected.rebase_faults
        shots = len(expected.shots)
        if shots != run.boundaries:
            faults.add(f"run {index}: REBASE counts {run.boundaries} boundaries, the model leaves {shots}")
    if uncertain:
        faults.add(f"the model cannot place these exactly: {uncertain[:4]}")
    if rebase_faults:
        faults.add(f"cursors that no rebase of the specification gives: {rebase_faults[:4]}")
    if model.commits:
        faults.add(f"commits the model never reached: {sorted(model.commits)}")
    plan.take_copy_starts(model)
    check_filter_waits(block, plan, expected)
    check_copy_reads(block, plan, expected)

    compare_dac(bench, expected, bench.sync_cycle, last, faults)
    faults.check("records", block.records, model.records)
    for index, record in enumerate(block.records):
        allowed = active_versions(block.version_reads, bench, record.time)
        if record.version not in allowed:
            faults.add(f"record {index} at t={record.time} has version {record.version}, VERSION read {list(allowed)}")
    versions = sorted({record.version for record in block.records})
    block.log.info(f"{len(block.records)} records under {len(versions)} versions, {len(model.pulses)} pulses, "
                   f"{len(plans)} runs ({sum(run.stopped for run, _, _ in plans)} stopped), "
                   f"{last - bench.sync_cycle + 1} cycles compared")
    if len(versions) < 2 or not model.pulses:
        faults.add("fewer than two versions or no pulse to check")


def check_filter_waits(block, plan, expected):
    """No copy starts while a channel it takes is settling, and some copies had to wait for one."""
    bench = block.bench
    faults = block.faults
    if not hasattr(expected, "commit_faults"):
        faults.add("the model gives no commit_faults, so the settle wait is not checked")
        return
    for cycle, mask in expected.commit_faults:
        faults.add(f"a copy active from timebase cycle {cycle} took channels 0x{mask:04x} while their tails still ran")
    asked, bound = [], []
    for number, request in block.requests:
        dirty = block.versions[number].written
        start = plan.copy_starts.get(number)
        if not dirty or start is None:
            continue
        if expected.settling(bench.timebase_cycle(request)) & dirty:
            asked.append(number)
        # a copy that starts within a lane depth of a written channel's settling waited for it
        if any(expected.settling(start - back) & dirty for back in range(1, SETTLE_BOUND + 1)):
            bound.append(number)
    written = sum(1 for number, version in block.versions.items() if version.written and number > FIRST_VERSION)
    block.log.info(f"{written} later versions wrote filter registers; a written channel was settling when versions "
                   f"{asked} were asked for, and the copies of versions {bound} started as it settled")
    if COMMITS >= len(MODES) * 2 and not bound:
        faults.add("no copy waited for a settling channel, so the wait for dirty channels was not exercised")

    # Commits written to a stopped or halted block while a written channel settled
    writes = {number: bench.timebase_cycle(cycle) + COMMIT_WRITE_START for cycle, number, _ in block.between}
    held = {}
    for number in block.unwaited:
        start = plan.copy_starts.get(number)
        if start is not None and start > writes[number]:
            held[number] = start - writes[number]
    seen = sorted({read.number for read in block.copy_reads
                   if read.settling[0] & read.dirty and read.status[0] & hostlib.STATUS_COMMIT_PENDING})
    block.log.info(f"{len(block.unwaited)} commits to a stopped or halted block were written without waiting; the "
                   f"copies of {len(held)} waited for a written channel to settle, by cycles {held}, and the registers "
                   f"showed the commit pending while FILTER_SETTLING showed the channel for versions {seen}")
    if COMMITS >= len(MODES) * 2 and not (held and seen):
        faults.add("no commit to a stopped or halted block waited for a settling written channel at the registers, "
                   "so the bank's own wait was not exercised there")


def check_copy_reads(block, plan, expected):
    """The reads taken while each unwaited commit waited, against the copy start and the settling of the model.

    A read is served somewhere between the cycle it was sent in and the
    cycle its data came back in. Served before ``S`` it must show the old
    version and the commit pending with no copy, and served from ``S + 1``
    while the opcode table is still being copied it must show COPY_BUSY.
    FILTER_SETTLING is compared on the channels whose model bit stays the
    same over that span.
    """
    bench = block.bench
    faults = block.faults
    busy = hostlib.STATUS_COMMIT_PENDING | hostlib.STATUS_COPY_BUSY
    for read in block.copy_reads:
        start = plan.copy_starts.get(read.number)
        if start is None:
            continue
        spans = {name: (value, bench.timebase_cycle(first), bench.timebase_cycle(last))
                 for name, (value, first, last) in (("VERSION", read.version), ("STATUS", read.status),
                                                    ("FILTER_SETTLING", read.settling))}
        value, first, last = spans["VERSION"]
        if last <= start and value & 0xFFFF != (read.number - 1) & 0xFFFF:
            faults.add(f"version {read.number}: VERSION read {value & 0xFFFF} in timebase cycles {first} to {last}, "
                       f"before the copy starts in {start}")
        value, first, last = spans["STATUS"]
        if last <= start and value & busy != hostlib.STATUS_COMMIT_PENDING:
            faults.add(f"version {read.number}: STATUS 0x{value:x} in timebase cycles {first} to {last}, before the "
                       f"copy starts in {start}, shows no pending commit or a copy running")
        if start + 1 <= first and last <= start + COPY_BUSY_CYCLES and not value & hostlib.STATUS_COPY_BUSY:
            faults.add(f"version {read.number}: STATUS 0x{value:x} in timebase cycles {first} to {last}, while the "
                       f"copy started in {start} still runs, shows no COPY_BUSY")
        value, first, last = spans["FILTER_SETTLING"]
        masks = [expected.settling_register(cycle) for cycle in range(first, last + 1)]
        stable = 0xFFFF
        for mask in masks:
            stable &= ~(mask ^ masks[0])
        if (value ^ masks[0]) & stable:
            faults.add(f"version {read.number}: FILTER_SETTLING 0x{value & 0xFFFF:04x} in timebase cycles {first} "
                       f"to {last}, the model 0x{masks[0]:04x}")
