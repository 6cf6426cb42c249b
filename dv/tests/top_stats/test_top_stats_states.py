"""Shot states, leaked counts and the ternary histogram at the top, with a leaking device on the pins."""

import copy
import itertools
import os

import cocotb
from cocotb.triggers import ClockCycles, Lock

# stats_bench puts the top-level benches on the path, so it comes first
from stats_bench import (
    BUSY,
    CHOICE_SLACK,
    CLEAR,
    EXCITED,
    HIST_CFG,
    IQ,
    READY,
    SNAP_SHOTS,
    SNAPSHOT,
    SWEEP_CYCLES,
    TAKE,
    Reading,
    StatsBlock,
    StatsTopModel,
    random_subset,
    shot_seed,
    stats_setup,
)
import host as hostlib  # noqa: E402
import programs  # noqa: E402
from power_bench import check_placement  # noqa: E402
from test_top import adc_source  # noqa: E402
from test_top_review import EPOCH, OPCODES  # noqa: E402
from three_state_top import (  # noqa: E402
    RESULT_MASK,
    LeakyBridge,
    load_three_state,
    log_windows,
    samples_driven,
    set_device_lines,
    state_counts,
    window_scale,
)
from rqc_model.stats import HIST_BINS, HIST_QUBITS, QUBITS, TERNARY_BINS, TERNARY_QUBITS, HistConfig, hist_cfg_word  # noqa: E402
from rqc_model.top import Record  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WATCHDOG_US = 600

LEAKED = hostlib.RESULTS + 0x300
RECORD_DROPS = hostlib.RESULTS + 0x138
WEIGHT = 8000
# Probability that a pi pulse leaves a qubit in state 2; the shots' X90 halves it
LEAKAGE = 0.6
# Tones left in two-state mode, where a leaked qubit reads as 0 or 1
TWO_STATE_TONES = 2
POP_INTERVAL = 100
# The histogram window answers a beat every four cycles, so the 4 KiB of a
# snapshot would hold the read channel for about 2,000 cycles in one burst,
# and the records would run out of credits meanwhile
READ_PIECE = 64
# Samples from one shot's measurement to its marker. A snapshot takes about
# 1,200 cycles to request and read, so shots of about 220 cycles leave room
# for several snapshots in each histogram setting.
SHOT_GAP = 800
# Each shot fetches a result before its marker, so issue runs at most a shot
# ahead and never writes a window without a record credit
FETCHED_QUBIT = 0
UNLIMITED_CREDITS = 1 << 30
# A shot that closes this close to a HIST_CFG write may be counted under either setting
SWITCH_SLACK = 8


class StatesTopModel(StatsTopModel):
    """The statistics top model with each report's state, so Stats sees state 2 as leaked."""

    def _results(self, line, results):
        super()._results(line, results)
        for result in results:
            self.reports[8 * line + result.tone].leaked = int(result.state == 2)


class StatesBlock(StatsBlock):
    """The statistics block with three-state tones, a leaking device, LEAKED reads and HIST_CFG writes in a run."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.switches = []
        self.popped = []
        self.popping = False
        self.bridge = None
        self.windows = []
        # A write reaches the results unit only while no read holds the register bus, so the
        # record pops pause from a TAKE or CLEAR until BUSY clears, which keeps the boundary's cycles
        self.bus = Lock()

    async def bring_up(self, setup):
        await self.bench.start()
        await self.load(setup)
        await load_three_state(self.host, setup.calibration)
        self.faults.check("VERSION after the first commit", await self.host.commit(), setup.version)
        self.bridge = LeakyBridge(setup.calibration, EPOCH & ~3, programs.pi_areas(setup), seed=self.seed,
                                  leakage=LEAKAGE)
        self.bench.bridge = self.bridge
        await self.bench.sync(EPOCH)
        await self.host.clear_errors()
        self.stats.cycle = EPOCH >> 2

    async def configure(self, select, count, ternary=False):
        """HIST_CFG before the run, while no shot closes."""
        await self.host.write64(HIST_CFG, hist_cfg_word(select, count, ternary))
        self.stats.configure(select, count, ternary)

    async def switch(self, select, count, ternary):
        """HIST_CFG while shots close; the shot it first applies to is found after the run."""
        before = self.bench.cycle
        await self.host.write64(HIST_CFG, hist_cfg_word(select, count, ternary))
        self.switches.append((before, self.bench.cycle, HistConfig(0, tuple(select), count, ternary)))

    async def request(self, clear=False, limit=6000, poll=16):
        """TAKE or CLEAR, wait for BUSY to drop and read the snapshot, LEAKED included; None on time-out."""
        async with self.bus:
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
            data = await self.host.read(LEAKED, 8 * QUBITS)
            reading.leaked = [int.from_bytes(data[8 * q : 8 * q + 8], "little") for q in range(QUBITS)]
            data = await self.read_in_pieces(IQ, 0x20 * QUBITS)
            reading.iq = [int.from_bytes(data[8 * k : 8 * k + 8], "little") for k in range(4 * QUBITS)]
            data = await self.read_in_pieces(hostlib.HISTOGRAM, 4 * HIST_BINS)
            reading.bins = [int.from_bytes(data[4 * b : 4 * b + 4], "little") for b in range(HIST_BINS)]
        self.readings.append(reading)
        return reading

    async def read_in_pieces(self, address, length):
        """A long read as bursts of READ_PIECE bytes, so the record pops get the read channel between them."""
        data = b""
        for offset in range(0, length, READ_PIECE):
            data += await self.host.read(address + offset, min(READ_PIECE, length - offset))
        return data

    async def pop_records(self):
        while self.popping:
            await ClockCycles(self.dut.clk, POP_INTERVAL)
            async with self.bus:
                held = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT) & 0x3F
                for _ in range(held):
                    low = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_LO)
                    high = await self.host.read64(hostlib.RESULTS + hostlib.RECORD_HI)
                    if not high >> 63:
                        self.faults.add(f"RECORD_COUNT held {held} but a pop read an empty FIFO")
                        break
                    self.popped.append(Record.decode(low | high << 64))

    def model(self, setup, cursor, last):
        model = StatesTopModel(setup, self.stats, adc=adc_source(self.bench), sync_cycle=self.bench.epoch >> 2)
        self.windows = log_windows(model)
        expected = model.run(cursor, end_cycle=self.bench.timebase_cycle(last), credits=UNLIMITED_CREDITS)
        check_placement(self, expected)
        return expected

    def closed_by(self, bench_cycle):
        return min(self.stats.state_at(self.bench.timebase_cycle(bench_cycle)).counts)

    def switch_candidates(self):
        """For each HIST_CFG write in the run, the shots that can be the first one counted under it."""
        candidates = []
        for before, after, _ in self.switches:
            low = self.closed_by(before - SWITCH_SLACK)
            high = self.closed_by(after + SWITCH_SLACK)
            candidates.append(range(low, high + 1))
        return candidates

    def apply_switches(self, stats, firsts):
        for (_, _, config), first in zip(self.switches, firsts):
            stats.configure(config.select, config.count, config.ternary, first_shot=first)

    def resolve_switches(self):
        """Place every HIST_CFG write at the first shot of its span for which every histogram read matches.

        Returns the first shots chosen, or None when no placement gives the
        bins that were read.
        """
        for firsts in itertools.product(*self.switch_candidates()):
            trial = copy.deepcopy(self.stats)
            self.apply_switches(trial, firsts)
            matched = True
            for reading in self.readings:
                expected = trial.snapshot(self.bench.timebase_cycle(reading.before), reading.end, discard=reading.clear)
                if not reading.clear and reading.bins != [expected.bin(b) for b in range(HIST_BINS)]:
                    matched = False
                    break
            if matched:
                self.apply_switches(self.stats, firsts)
                return firsts
        return None

    def check_readings(self):
        """Every reading against the Stats model, LEAKED included."""
        for number, reading in enumerate(self.readings, 1):
            label = f"snapshot {number} ({'CLEAR' if reading.clear else 'TAKE'})"
            first = self.bench.timebase_cycle(reading.before) + SWEEP_CYCLES
            last = self.bench.timebase_cycle(reading.after) + SWEEP_CYCLES + CHOICE_SLACK
            allowed = {self.stats.boundary(cycle) for cycle in range(first, last + 1)}
            ends = sorted({end for end, done in allowed if done is not None})
            if reading.end not in ends:
                later = [cycle for cycle in range(first, last + 4 * SWEEP_CYCLES) if self.stats.boundary(cycle)[0] == reading.end]
                when = ""
                if later:
                    when = (f", which the rule gives from {later[0] - first} cycles after the earliest choice (markers "
                            f"passed {self.stats.state_at(first).counts} at the earliest choice, "
                            f"{self.stats.state_at(later[0]).counts} then)")
                self.faults.add(f"{label}: END {reading.end}, the boundary rule allows {ends} "
                                f"for a choice in timebase cycles {first} to {last}{when}")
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
            self.faults.check(f"{label}: LEAKED", reading.leaked, expected.leaked)
            for qubit in range(QUBITS):
                words = reading.iq[4 * qubit : 4 * qubit + 4]
                want = [expected.sum_i[qubit], expected.sum_q[qubit], expected.windows[qubit], 0]
                self.faults.check(f"{label}: IQ words of qubit {qubit}", words, want)
            self.faults.check(f"{label}: histogram", reading.bins, [expected.bin(b) for b in range(HIST_BINS)])
            reading.expected = expected
            reading.first_shot = previous
        self.checked = len(self.readings)


def fetching_shots(rng, shots, gap):
    """Shots of a random X90 layer and a measurement of every qubit, each fetching a result before its marker."""
    lines = [f"        ADDI    r5, r0, {gap}"]
    for _ in range(shots):
        mask = rng.randrange(1, 1 << QUBITS)
        lines += [
            "        QBUNDLE 1, wait 32",
            f"          X90   0x{mask:04x}",
            "        QBUNDLE 1, wait 32",
            "          MEASRO 0xffff",
            "        QWAITR  r5",
            f"        FMR     r1, q{FETCHED_QUBIT}",
            "        QSHOT",
        ]
    lines.append("        HALT")
    return "\n".join(lines) + "\n"


def states_setup(rng, shots):
    setup = stats_setup(fetching_shots(rng, shots, SHOT_GAP))
    scale = window_scale(WEIGHT, samples_driven(setup.opcode_table[OPCODES["MEASRO"]]))
    set_device_lines(setup.calibration, range(QUBITS), scale)
    for qubit in rng.sample(range(QUBITS), TWO_STATE_TONES):
        setup.calibration.disc_mode[qubit] = 0
    return setup


async def wait_shots(block, count):
    while await block.shot_count() < count:
        await ClockCycles(block.dut.clk, 32)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def leaked_shots_and_ternary_histogram(dut):
    """Snapshots while a program with leakage runs, records popped as it goes, and HIST_CFG from binary to ternary and back."""
    rng = shot_seed(SEED, "states")
    shots = 100
    setup = states_setup(rng, shots)
    block = StatesBlock(dut, SEED)
    await block.bring_up(setup)
    binary = random_subset(rng, HIST_QUBITS)
    await block.configure(binary, HIST_QUBITS)
    ternary_count = rng.choice((rng.randint(2, TERNARY_QUBITS), rng.randint(TERNARY_QUBITS + 1, HIST_QUBITS)))
    ternary = random_subset(rng, ternary_count)
    later = random_subset(rng, rng.randint(2, 9))
    dut._log.info(f"two-state tones {[q for q in range(QUBITS) if not setup.calibration.disc_mode[q]]}; histogram "
                  f"binary over {binary}, then ternary over {ternary}, then binary over {later}")

    cursor = await block.run()
    block.popping = True
    popper = cocotb.start_soon(block.pop_records())
    await wait_shots(block, 8)
    await block.request()
    await block.switch(ternary, ternary_count, True)
    await block.snapshots_while_running(rng, 40, (100, 500))
    await block.request(clear=True)
    await block.snapshots_while_running(rng, 70, (100, 500))
    await block.switch(later, len(later), False)
    await block.snapshots_while_running(rng, shots - 8, (100, 500))
    last = await block.finish()
    await ClockCycles(dut.clk, 2 * POP_INTERVAL)
    block.popping = False
    await popper
    expected = block.model(setup, cursor, last)
    await block.request()

    firsts = block.resolve_switches()
    if firsts is None:
        block.faults.add(f"no placement of the HIST_CFG writes in shots {[list(c) for c in block.switch_candidates()]} "
                         "gives the histograms read")
        block.apply_switches(block.stats, [span.start for span in block.switch_candidates()])
    block.check_readings()

    # Results, records and counters of the run
    results = [value & RESULT_MASK for value in await block.host.results()]
    block.faults.check("RESULT", results, expected.registers)
    block.faults.check("records", block.popped + await block.records(), expected.records)
    block.faults.check("SHOT_COUNT", await block.shot_count(), shots)
    block.faults.check("RECORD_DROPS", await block.host.read64(RECORD_DROPS) & 0xFFFFFFFF, 0)
    block.faults.check("ERR", sorted(await block.errors()), sorted(expected.errors))

    # What the run exercised
    counts = state_counts(block.windows)
    leaked_total = sum(sum(reading.leaked) for reading in block.readings if not reading.clear)
    ternary_bins = [b for reading in block.readings if hasattr(reading, "expected")
                    and all(block.stats.config_of(shot).ternary for shot in range(reading.first_shot, reading.end))
                    for b in range(TERNARY_BINS) if reading.bins[b] and any_digit_two(b, ternary_count)]
    sensitive = mode_sensitive(block)
    dut._log.info(f"{len(block.readings)} snapshots, ENDs {[r.end for r in block.readings]}, switches at shots "
                  f"{firsts}, windows in states 0, 1 and 2: {counts}, {block.bridge.leaked()} leaked measurements on "
                  f"the device, {leaked_total} leaked shot counts read, {len(ternary_bins)} bins with a qubit in "
                  f"state 2 read from snapshots of ternary shots alone, {sensitive} snapshots whose bins differ between the two modes, "
                  f"{len(block.popped)} records popped while running")
    if not all(counts) or not leaked_total:
        block.faults.add(f"the run shows too little of state 2: windows {counts}, LEAKED sum {leaked_total}")
    if not ternary_bins:
        block.faults.add("no ternary bin with a qubit in state 2 was read")
    if not sensitive:
        block.faults.add("no snapshot's bins tell the binary setting from the ternary one, so the switch is unchecked")
    if not block.popped:
        block.faults.add("no record was popped while the program ran")
    block.faults.finish()


def any_digit_two(number, count):
    for _ in range(min(count, TERNARY_QUBITS)):
        if number % 3 == 2:
            return True
        number //= 3
    return False


def mode_sensitive(block):
    """Snapshots with ternary shots whose bins would differ had those shots been counted in binary mode."""
    stats = block.stats
    ternary = [config for config in stats.configs if config.ternary]
    if not ternary:
        return 0
    binary = copy.copy(stats)
    binary.configs = [HistConfig(0, ternary[0].select, ternary[0].count, False)]
    differing = 0
    for reading in block.readings:
        expected = getattr(reading, "expected", None)
        if expected is None:
            continue
        shots = range(reading.first_shot, reading.end)
        if any(stats.config_of(shot).ternary for shot in shots) and binary.histogram(shots.start, shots.stop) != expected.bins:
            differing += 1
    return differing
