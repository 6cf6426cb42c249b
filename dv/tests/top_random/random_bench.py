"""Bench for random programs: rst_n between programs, loading, host traffic and the comparison."""

import copy
import os
import random
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_power"))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge  # noqa: E402
from cocotbext.axi import AxiResp  # noqa: E402

import host as hostlib  # noqa: E402
import random_program as generator  # noqa: E402
from bench import TopBench  # noqa: E402
from bench import FLUX_CHANNELS, RO_LINES, XY_LINES  # noqa: E402
from flux_filters import FILTER_SETTLING, commit_filters, filter_channels  # noqa: E402
from test_top import Faults, compare_dac, compare_registers  # noqa: E402
from rqc_model import dsp  # noqa: E402
from rqc_model.timeline import REBASE_LEAD  # noqa: E402
from rqc_model.top import Record, TopModel  # noqa: E402

# Proposed register with the cursor of the last RUN or shot boundary
REBASE = 0x078

PROGRAMS = int(os.environ.get("RANDOM_PROGRAMS", "20"))
FIRST_SEED = int(os.environ.get("RANDOM_FIRST_SEED", "1"))
# How often a program follows the one before without rst_n: RUN after HALT,
# or a core reset and RUN
FOLLOW_CHANCES = (("run", 0.25), ("core_reset", 0.15))
# Cycles after the CORE_RESET write in which a flux bus may still hold the value from before it
CORE_RESET_SETTLE = 4
TAIL_CYCLES = 32
# Events the model writes less than this many cycles before their late limit
# could turn late with a slower issue, so a case with any is not used.
TIGHT_MARGIN = 24
# Cycles after RUN for which the backpressure programs keep the core running
HOLD_CYCLES = 700
REFUSE_MARGIN = 150
# Simulated-time watchdog, per program
WATCHDOG_US_PER_PROGRAM = 60
# FILTER_SETTLING is compared with the model's state this many cycles either side of the read
SETTLING_MARGIN = 8
# RANDOM_STATES=1 gives a block three-state cases unless its test says otherwise
STATES = os.environ.get("RANDOM_STATES", "") == "1"
RESULT_FIELDS = 0xFF07
RESULT_FIELDS_LEAKED = 0xFF0F


def program_seeds(count, first):
    return range(first, first + count)


class PatternBridge:
    """Feeds the seeded ADC pattern to both feedlines, keyed by the timebase."""

    def __init__(self, pattern):
        self.pattern = pattern

    def step(self, time, xy_words, ro_words):
        return self.pattern.words(time >> 2)


class RandomBlock:
    """The block on its pins across a series of random programs, with rst_n between them."""

    def __init__(self, dut, seed, faults, three_state=None):
        self.dut = dut
        self.bench = TopBench(dut)
        self.host = self.bench.host
        self.faults = faults
        self.log = dut._log
        self.three_state = STATES if three_state is None else three_state
        self.memories = generator.random_memories(seed, self.three_state)
        self.scratchpad = [random.Random(seed).randrange(1 << 32) for _ in range(1024)]
        self.started = False
        self.result_reads = []
        self.model = None
        self.last_case = None
        self.compare_from = None
        self.reset_window = None
        self.reset_continuation = {}
        self.activity = None

    async def restart(self):
        """rst_n for a few cycles; memories keep their contents."""
        bench = self.bench
        if not self.started:
            await bench.start()
            await self.load_memories()
            self.started = True
            return
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        bench.bridge = None
        bench.sync_cycle = None
        bench.epoch = 0
        await ClockCycles(self.dut.clk, 4)
        await FallingEdge(self.dut.clk)
        bench.capture.clear()
        bench.adc_words.clear()
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        while bench.cycle is None:
            await RisingEdge(self.dut.clk)
            await ReadOnly()

    async def load_memories(self):
        host = self.host
        memories = self.memories
        for tone, samples in sorted(memories.tone_envelopes.items()):
            await host.write(hostlib.TONE_ENV + 0x2000 * tone, complex_bytes(samples[: generator.TONE_SAMPLES]))
        for channel, samples in sorted(memories.flux_envelopes.items()):
            data = b"".join((value & 0xFFFF).to_bytes(2, "little") for value in samples[: generator.FLUX_SAMPLES])
            await host.write(hostlib.FLUX_ENV + 0x1000 * channel, data)
        for qubit, values in sorted(memories.weights.items()):
            await host.write(hostlib.WEIGHTS + 0x1000 * qubit, complex_bytes(values[: generator.WEIGHT_SAMPLES]))
        await host.write(hostlib.SCRATCHPAD, b"".join(word.to_bytes(4, "little") for word in self.scratchpad))

    def follow_mode(self, seed):
        """How the program of ``seed`` starts: None after rst_n, or one of FOLLOW_CHANCES."""
        if self.model is None:
            return None
        draw = random.Random(f"{seed}-follow").random()
        for mode, chance in FOLLOW_CHANCES:
            if draw < chance:
                return mode
            draw -= chance
        return None

    def case(self, seed, follow=None, **options):
        state = None
        if follow:
            masks = list(self.model.issue.masks)
            held = [0] * len(masks) if follow == "core_reset" else masks
            options["previous"] = (self.last_case, held, masks)
            state = self.model if follow == "run" else None
        if self.three_state:
            options["three_state"] = True
        case, attempt = generator.settled_case(seed, self.memories, self.scratchpad, TIGHT_MARGIN, state=state, **options)
        case.follow = follow
        states = f", three-state tones {sorted(case.adc.points)}" if self.three_state else ""
        self.log.info(
            f"seed {seed}: candidate {attempt}, {len(case.setup.program)} words, "
            f"{case.windows} windows at most, {'after ' + follow if follow else 'after rst_n'}, "
            f"blocks {' '.join(case.blocks)}{states}"
        )
        return case

    async def bring_up(self, case):
        """rst_n, program, opcode table, calibration, commit and SYNC at the case's epoch."""
        await self.restart()
        host = self.host
        setup = case.setup
        await host.load_program(setup.program)
        for opcode, entry in enumerate(setup.opcode_table):
            if entry.to_bytes() != bytes(32):
                await host.write(hostlib.OPTABLE + 32 * opcode, entry.to_bytes())
        await host.load_calibration(setup.calibration)
        if self.three_state:
            words = setup.calibration.three_state_words()
            for offset in sorted(words):
                await host.write64(hostlib.CAL_SHADOW + offset, words[offset])
        await host.set_csr(hostlib.START_PC, setup.start_pc)
        await host.set_csr(hostlib.RECORD_CFG, setup.record_reserve)
        version = await host.commit()
        if filter_channels(setup.calibration):
            version = await commit_filters(host, setup.calibration)
        self.faults.check(f"seed {case.seed}: VERSION after the commits", version, setup.version)
        self.bench.bridge = PatternBridge(case.adc)
        await self.bench.sync(case.epoch)
        self.compare_from = self.bench.sync_cycle

    async def follow(self, case):
        """The next program after a drained one, without rst_n or SYNC, after a core reset if the case asks."""
        host = self.host
        setup = case.setup
        self.reset_window = None
        if case.follow == "core_reset":
            before = self.bench.cycle
            await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
            await host.set_csr(hostlib.CTRL, 0)
            self.reset_window = (before, self.bench.cycle + CORE_RESET_SETTLE)
        await host.clear_errors()
        await host.set_csr(hostlib.SAT, (1 << 22) - 1)
        await host.load_program(setup.program)
        await host.set_csr(hostlib.START_PC, setup.start_pc)
        await host.set_csr(hostlib.RECORD_CFG, setup.record_reserve)
        self.bench.bridge = PatternBridge(case.adc)

    async def run(self, case):
        """RUN and return CURSOR_START, checked against the cycles of the RUN write."""
        bench = self.bench
        before = bench.cycle
        cursor = await self.host.run()
        after = bench.cycle
        run_cycle = (cursor >> 2) - REBASE_LEAD
        if cursor & 3 or not bench.timebase_cycle(before) <= run_cycle <= bench.timebase_cycle(after):
            self.faults.add(f"seed {case.seed}: CURSOR_START 0x{cursor:x} is not TIMEBASE + 192 of the RUN write")
        return cursor

    async def finish(self):
        await self.host.wait_drained()
        await ClockCycles(self.dut.clk, TAIL_CYCLES)
        last = self.bench.cycle
        host = self.host
        readback = {
            "status": await host.csr(hostlib.STATUS),
            "halt_info": await host.csr(hostlib.HALT_INFO),
            "err": await host.csr(hostlib.ERR),
            "late_info": await host.csr(hostlib.LATE_INFO),
            "sat": await host.csr(hostlib.SAT),
            "version": await host.csr(hostlib.VERSION),
            "lanes": await host.lane_counts(),
            "err_info": await host.csr(hostlib.ERR_INFO),
            "activity": await host.read(hostlib.CSR + hostlib.ACTIVITY, 8 * 24),
            "results": await host.results(),
            "record_count": await host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT),
            "shot_count": await host.read64(hostlib.RESULTS + hostlib.SHOT_COUNT),
            "records": await host.pop_records(),
            "scratchpad": await host.read(hostlib.SCRATCHPAD, 4096),
            "last": last,
        }
        before = self.bench.cycle
        readback["settling"] = (await host.read64(FILTER_SETTLING), before, self.bench.cycle)
        readback["record_count_after"] = await host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT)
        return readback

    def expect(self, case, cursor, last, rebase=None, settling_read=None):
        bench = self.bench

        def adc(timebase_cycle, line):
            words = bench.adc_words.get(bench.bench_cycle(timebase_cycle), [0, 0])
            return dsp.unpack_complex_word(words[line], 12)

        if case.follow:
            model = self.model
            if self.reset_window is not None:
                first, settled = (bench.timebase_cycle(cycle) for cycle in self.reset_window)
                model.step_to(first)
                self.reset_continuation = continuation(model, first, settled)
                model.core_reset(first)
            model.clear_errors()
            model.load(case.setup)
        else:
            model = TopModel(case.setup, adc=adc, sync_cycle=case.epoch >> 2, rebase=rebase, tight_margin=TIGHT_MARGIN)
        self.model = model
        self.last_case = case
        end = bench.timebase_cycle(last)
        if settling_read is not None:
            end = max(end, bench.timebase_cycle(settling_read[2]) + SETTLING_MARGIN)
        return model.run(cursor, end_cycle=end)

    def compare(self, case, expected, readback, popped=(), extra_errors=()):
        """Every DAC word, register, record, scratchpad word, error bit and counter."""
        label = f"seed {case.seed}"
        faults = Faults(self.log)
        if expected.uncertain:
            faults.add(f"the model cannot place these events exactly: {expected.uncertain}")
        if expected.tight:
            faults.add(f"events too close to their late limit for an exact check: {expected.tight[:4]}")
        if expected.rebase_faults:
            faults.add(f"REBASE values that no rebase of the specification gives: {expected.rebase_faults}")
        self.compare_outputs(expected, readback["last"], faults)
        self.compare_counters(case, expected, readback, faults)

        faults.check("VERSION", readback["version"], case.setup.version)
        self.compare_settling(expected, readback, faults)
        if self.three_state:
            # compare_registers leaves the leaked bit out of RESULT, so it sees the model's without it
            for qubit in range(16):
                faults.check(f"RESULT[{qubit}] with the leaked bit", readback["results"][qubit] & RESULT_FIELDS_LEAKED,
                             expected.registers[qubit])
            words = compare_registers(replace(expected, registers=[value & RESULT_FIELDS for value in expected.registers]),
                                      readback, faults, extra_errors)
        else:
            words = compare_registers(expected, readback, faults, extra_errors)

        records = [Record.decode(value) for value in list(popped) + readback["records"]]
        held = len(readback["records"])
        faults.check("records held", readback["record_count"] & 0x3F, held)
        faults.check("free credits before the pops", readback["record_count"] >> 8 & 0x3F, 32 - held)
        faults.check("free credits after the pops", readback["record_count_after"] >> 8 & 0x3F, 32)
        faults.check("records", records, expected.records)
        if expected.credits != 32 - len(expected.records):
            faults.add(f"the model dropped records ({expected.credits} credits left), which the generator avoids")
        faults.check("SHOT_COUNT", readback["shot_count"] & 0xFFFFFFFF, expected.shot_count)
        faults.items += self.bench.faults
        self.bench.faults.clear()

        self.log.info(
            f"{label}: {len(expected.pulses)} pulses, {len(expected.records)} records, "
            f"{expected.shot_count} shots, errors {sorted(expected.errors)}, "
            f"ERR_INFO from {len(expected.err_info)} candidate(s), "
            f"{readback['last'] - self.bench.sync_cycle + 1} cycles compared, {len(faults.items)} mismatches"
        )
        for item in faults.items[:12]:
            self.log.error(f"{label}: {item}")
        self.faults.items += [f"{label}: {item}" for item in faults.items]
        self.scratchpad = words

    def compare_outputs(self, expected, last, faults):
        """Every DAC word since the last compared cycle; across a core reset a flux bus may still show its old value."""
        bench = self.bench
        if self.reset_window is None:
            compare_dac(bench, expected, self.compare_from, last, faults)
        else:
            first, settled = self.reset_window
            compare_dac(bench, expected, self.compare_from, first - 1, faults)
            before = bench.timebase_cycle(first - 1)
            for cycle in range(first, settled + 1):
                now = bench.timebase_cycle(cycle)
                for line in range(XY_LINES):
                    faults.check(f"XY line {line} in core reset, bench cycle {cycle}", bench.xy_word(cycle, line), expected.dac_word("xy", line, now))
                for line in range(RO_LINES):
                    faults.check(f"readout line {line} in core reset, bench cycle {cycle}", bench.ro_word(cycle, line), expected.dac_word("ro", line, now))
                for channel in range(FLUX_CHANNELS):
                    allowed = {expected.dac_word("flux", channel, now), expected.dac_word("flux", channel, before)}
                    # a filtered channel would have gone on with its tail
                    allowed.add(self.reset_continuation.get(now, {}).get(channel))
                    seen = bench.flux_word(cycle, channel)
                    if seen not in allowed:
                        faults.add(f"flux channel {channel} in core reset, bench cycle {cycle}: 0x{seen:016x}, expected one of {sorted(allowed)}")
            compare_dac(bench, expected, settled + 1, last, faults)
        self.compare_from = last + 1

    def compare_settling(self, expected, readback, faults):
        """FILTER_SETTLING after the run against the model's state near the cycles of the read."""
        value, before, after = readback["settling"]
        first = self.bench.timebase_cycle(before) - SETTLING_MARGIN
        last = self.bench.timebase_cycle(after) + SETTLING_MARGIN
        allowed = {expected.settling_register(cycle) for cycle in range(first, last + 1)}
        if value not in allowed:
            faults.add(f"FILTER_SETTLING 0x{value:04x}, the model shows {sorted(allowed)} around the read")

    def compare_counters(self, case, expected, readback, faults):
        """ERR_INFO, LATE_INFO with no late event, and the ACTIVITY words.

        The start counts run on from program to program without rst_n, so
        each program is checked for what it added, which keeps a mismatch
        with the program that made it.
        """
        info = readback["err_info"]
        if info not in expected.err_info:
            faults.add(f"ERR_INFO 0x{info:x}, expected {'one of ' if len(expected.err_info) > 1 else ''}"
                       f"{', '.join(f'0x{value:x}' for value in sorted(expected.err_info))}")
        if expected.late_info is None and expected.late_info_known:
            faults.check("LATE_INFO with no late event since rst_n", readback["late_info"], 0)
        words = [int.from_bytes(readback["activity"][8 * lane : 8 * lane + 8], "little") for lane in range(24)]
        starts = [word >> 32 for word in words]
        seen_before, expected_before = self.activity if case.follow else ([0] * 24, [0] * 24)
        faults.check("ACTIVITY starts in this program", [now - before for now, before in zip(starts, seen_before)],
                     [now - before for now, before in zip(expected.pulse_starts, expected_before)])
        self.activity = (starts, expected.pulse_starts)
        short = [lane for lane, word in enumerate(words) if word & 0xFFFFFFFF < word >> 32]
        if short:
            faults.add(f"ACTIVITY of lanes {short} counts fewer enabled cycles than cycles with a start")

    async def program(self, case, traffic=None, rebase=False):
        if case.follow:
            await self.follow(case)
        else:
            await self.bring_up(case)
            self.reset_window = None
        poller = None
        if rebase:
            poller = RebasePoller(self)
            poller.task = cocotb.start_soon(poller.run())
        cursor = await self.run(case)
        extra = ()
        popped = []
        if traffic is not None:
            extra, popped = await traffic(self, case, cursor)
        readback = await self.finish()
        reported = None
        if poller is not None:
            poller.stop = True
            await poller.task
            reported = poller.since_run(cursor)
            if reported is None:
                self.faults.add(f"seed {case.seed}: REBASE never read CURSOR_START {cursor} with count 0 after RUN")
        expected = self.expect(case, cursor, readback["last"], rebase=reported, settling_read=readback["settling"])
        self.compare(case, expected, readback, popped, extra)
        return expected


def continuation(model, first, last):
    """{timebase cycle: {channel: flux word}} of the drained block's filtered channels, had no reset come.

    The block is drained, so each channel holds its word x and only a
    filter's tail still moves. Copies of the channel and its output step on
    from ``first`` to ``last``; the model itself is left untouched.
    """
    words = {}
    channels = [channel for channel, output in enumerate(model.flux_out) if output.filter is not None]
    copies = {channel: (copy.deepcopy(model.flux[channel]), copy.deepcopy(model.flux_out[channel]))
              for channel in channels}
    for cycle in range(first, last + 1):
        words[cycle] = {}
        for channel, (flux, output) in copies.items():
            samples, word, _, _ = flux.step(None, offset=output.offset())
            words[cycle][channel] = output.step(samples, word)[0]
    return words


class RebasePoller:
    """Reads REBASE while the program runs and keeps one cursor per boundary count.

    Polling starts before RUN, so the first reads may still show the value the
    previous run left. Reads count from the first one that shows this run's
    CURSOR_START with count zero.
    """

    def __init__(self, block):
        self.block = block
        self.reads = []
        self.stop = False
        self.task = None

    async def run(self):
        while not self.stop:
            value = await self.block.host.csr(REBASE)
            self.reads.append((value >> 48, value & ((1 << 48) - 1)))

    def since_run(self, cursor_start):
        if (0, cursor_start) not in self.reads:
            return None
        values = {}
        for count, cursor in self.reads[self.reads.index((0, cursor_start)):]:
            if values.setdefault(count, cursor) != cursor:
                self.block.faults.add(f"REBASE count {count} read with cursors {values[count]} and {cursor}")
        return values


def complex_bytes(samples):
    return b"".join(((q & 0xFFFF) << 16 | (i & 0xFFFF)).to_bytes(4, "little") for i, q in samples)


# Host traffic during a program


async def host_traffic(block, case, cursor):
    """Status, result and record reads, shadow writes and refused lane-memory writes.

    Runs until the block drains. Refused writes are only sent while the
    held measurement keeps the core running. Returns the extra ERR bits and
    the records popped.
    """
    host = block.host
    bench = block.bench
    rng = random.Random(case.seed ^ 0x5A5A)
    faults = block.faults
    label = f"seed {case.seed}"
    refuse_until = (cursor >> 2) + HOLD_CYCLES - REFUSE_MARGIN
    popped = []
    shadow = {}
    refused = 0
    shots = 0
    reads = []

    while True:
        status = await host.csr(hostlib.STATUS)
        if status & 3 == hostlib.STOPPED:
            faults.add(f"{label}: STATUS reads STOPPED during the program")
        if status & 3 != hostlib.RUNNING and status & hostlib.STATUS_DRAINED:
            break
        action = rng.random()
        now = bench.timebase_cycle(bench.cycle)
        if action < 0.15:
            before, value, after = await bench.read_timebase()
            if not 4 * bench.timebase_cycle(before) <= value <= 4 * bench.timebase_cycle(after):
                faults.add(f"{label}: TIMEBASE 0x{value:x} outside bench cycles {before} to {after}")
        elif action < 0.35:
            qubit = rng.randrange(16)
            fields = RESULT_FIELDS_LEAKED if block.three_state else RESULT_FIELDS
            reads.append((qubit, await host.read64(hostlib.RESULTS + 8 * qubit) & fields))
        elif action < 0.5:
            # Only this loop pops, so a record counted here stays at the head until RECORD_HI is read
            held = await host.read64(hostlib.RESULTS + hostlib.RECORD_COUNT) & 0x3F
            if held:
                low = await host.read64(hostlib.RESULTS + hostlib.RECORD_LO)
                high = await host.read64(hostlib.RESULTS + hostlib.RECORD_HI)
                if high >> 63:
                    popped.append(low | high << 64)
                else:
                    faults.add(f"{label}: RECORD_HI reads no valid record with RECORD_COUNT at {held}")
        elif action < 0.6:
            count = await host.read64(hostlib.RESULTS + hostlib.SHOT_COUNT) & 0xFFFFFFFF
            if count < shots:
                faults.add(f"{label}: SHOT_COUNT went back from {shots} to {count}")
            shots = count
        elif action < 0.75:
            tone = rng.randrange(32)
            value = rng.randrange(1 << 48)
            await host.write64(hostlib.CAL_SHADOW + 8 * tone, value)
            shadow[tone] = value
        elif now < refuse_until:
            refused += 1
            kind = rng.randrange(4)
            if kind == 0:
                address = hostlib.PROGRAM + 8 * rng.randrange(len(case.setup.program) // 2 + 1)
            elif kind == 1:
                address = hostlib.TONE_ENV + 0x2000 * rng.randrange(32) + 8 * rng.randrange(generator.TONE_SAMPLES // 2)
            elif kind == 2:
                address = hostlib.FLUX_ENV + 0x1000 * rng.randrange(16) + 8 * rng.randrange(generator.FLUX_SAMPLES // 4)
            else:
                address = hostlib.WEIGHTS + 0x1000 * rng.randrange(16) + 8 * rng.randrange(generator.WEIGHT_SAMPLES // 2)
            response = await host.write(address, rng.randbytes(8), expect=None)
            faults.check(f"{label}: refused write to 0x{address:05x}", response, AxiResp.SLVERR)
        await ClockCycles(block.dut.clk, rng.randint(0, 6))

    # Nothing a refused write touched may have changed
    program = await host.read(hostlib.PROGRAM, 4 * len(case.setup.program))
    words = [int.from_bytes(program[4 * index : 4 * index + 4], "little") for index in range(len(case.setup.program))]
    faults.check(f"{label}: program after the refused writes", words, case.setup.program)
    memories = block.memories
    for tone in range(32):
        data = await host.read(hostlib.TONE_ENV + 0x2000 * tone, 4 * generator.TONE_SAMPLES)
        if data != complex_bytes(memories.tone_envelopes[tone][: generator.TONE_SAMPLES]):
            faults.add(f"{label}: tone {tone} envelope changed by a refused write")
    for channel in range(16):
        data = await host.read(hostlib.FLUX_ENV + 0x1000 * channel, 2 * generator.FLUX_SAMPLES)
        want = b"".join((value & 0xFFFF).to_bytes(2, "little") for value in memories.flux_envelopes[channel][: generator.FLUX_SAMPLES])
        if data != want:
            faults.add(f"{label}: flux channel {channel} envelope changed by a refused write")
    for qubit in range(16):
        data = await host.read(hostlib.WEIGHTS + 0x1000 * qubit, 4 * generator.WEIGHT_SAMPLES)
        if data != complex_bytes(memories.weights[qubit][: generator.WEIGHT_SAMPLES]):
            faults.add(f"{label}: weights of qubit {qubit} changed by a refused write")

    # Shadow writes stay in the shadow copy
    active = case.setup.calibration.register_words()
    for tone, value in sorted(shadow.items()):
        faults.check(f"{label}: shadow TONE[{tone}]", await host.read64(hostlib.CAL_SHADOW + 8 * tone), value)
        faults.check(f"{label}: active TONE[{tone}]", await host.read64(hostlib.CAL_ACTIVE + 8 * tone), active[8 * tone])

    block.result_reads = reads
    block.log.info(f"{label}: {len(popped)} records popped, {len(shadow)} shadow writes, {refused} refused writes during the run")
    if refused == 0:
        faults.add(f"{label}: no refused write was sent while the core ran")
    return ({"BUSY_WRITE"} if refused else set()), popped
