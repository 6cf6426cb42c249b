"""Random calibration commits at random moments: no pulse or window mixes versions."""

import bisect
import os
import random
import sys
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(TESTS / "top"))
sys.path.insert(0, str(TESTS / "top_review"))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

import host as hostlib  # noqa: E402
import programs  # noqa: E402
from bench import XY_LINES  # noqa: E402
from bridge import DeviceBridge  # noqa: E402
from commit_check import (  # noqa: E402
    MEASURE_OP,
    MEASURE_WAIT,
    PULSE_OP,
    READOUT_FREQ,
    READOUT_QUBITS,
    WINDOW_DELAY,
    frequency_word,
    matches,
    random_version,
    window_bits,
)
from test_top_review import EPOCH, Block, complex_bytes, drive_envelope  # noqa: E402
from rqc_model import asm, dsp  # noqa: E402
from rqc_model.top import Calibration, Record  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
COMMITS = int(os.environ.get("COMMIT_COUNT", "8"))
SHOTS_PER_RUN = 128
MAX_DELAY = 400
# The first commits take every mode once, later ones draw them
MODES = ("running", "copy", "stopped", "halted")
MODE_WEIGHTS = (6, 2, 1, 1)
SHOT_GAP = 160
WATCHDOG_US_PER_COMMIT = 12
POP_INTERVAL = 120
OPCODES = {"P": PULSE_OP, "M": MEASURE_OP}


def commit_program(rng):
    """Short shots in a loop: one random tone per XY line, then a measurement of qubits 0 and 8."""
    lines = [f"        ADDI    r5, r0, {SHOT_GAP}", f"        LSET    lc0, {SHOTS_PER_RUN // 4}", "body:"]
    for _ in range(4):
        mask = sum(1 << (4 * line + rng.randrange(4)) for line in range(XY_LINES))
        lines += [
            "        QBUNDLE 1, wait 32",
            f"          P     0x{mask:04x}",
            f"        QBUNDLE 1, wait {MEASURE_WAIT}",
            "          M     0x0101",
            "        QWAITR  r5",
            "        QSHOT",
        ]
    lines += ["        LOOP    lc0, body", "        HALT"]
    return asm.assemble("\n".join(lines) + "\n", OPCODES)


def base_calibration(version):
    calibration = Calibration()
    calibration.tone_freq[:16] = version.tone_freq
    calibration.tone_amp[:16] = version.tone_amp
    for qubit in range(16):
        calibration.tone_freq[16 + qubit] = frequency_word(READOUT_FREQ.get(qubit, 0.1))
        calibration.tone_amp[16 + qubit] = 0x8000
    for qubit, (cos, sin, threshold) in version.disc.items():
        calibration.disc_cos[qubit] = cos & 0xFFFF
        calibration.disc_sin[qubit] = sin & 0xFFFF
        calibration.disc_thr[qubit] = threshold & 0xFFFFFFFF
    return calibration


class CommitBench(Block):
    """The block with the version table, the host's VERSION reads and the popped records."""

    def __init__(self, dut):
        super().__init__(dut)
        self.envelope = drive_envelope()
        self.weights = [(8000, 0)] * 64
        self.versions = {}
        self.version_reads = []
        self.records = []
        self.popping = True
        self.copies = 0

    async def write_version(self, version):
        words = version.register_words()
        for offset in sorted(words):
            await self.host.write64(hostlib.CAL_SHADOW + offset, words[offset])
        await self.host.write(hostlib.OPTABLE + 32 * PULSE_OP, version.pulse.to_bytes())
        await self.host.write(hostlib.OPTABLE + 32 * MEASURE_OP, version.measure.to_bytes())

    async def bring_up(self, program, first):
        await self.bench.start()
        await self.host.load_program(program)
        calibration = base_calibration(first)
        await self.host.load_calibration(calibration)
        await self.write_version(first)
        for tone in range(16):
            await self.host.write(hostlib.TONE_ENV + 0x2000 * tone, complex_bytes(self.envelope[:64]))
        readout = programs.readout_drive()
        for qubit in READOUT_QUBITS:
            await self.host.write(hostlib.TONE_ENV + 0x2000 * (16 + qubit), complex_bytes(readout))
            await self.host.write(hostlib.WEIGHTS + 0x1000 * qubit, complex_bytes(self.weights))
        await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
        await self.commit_and_wait(1)
        self.versions[1] = first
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

    async def start_run(self):
        await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)

    async def one_commit(self, rng, number, mode):
        """New shadow values, a random wait and a commit in ``mode``; returns the mode taken and the copies."""
        version = random_version(rng, number, self.versions[number - 1])
        await self.write_version(version)
        if mode == "halted":
            await self.host.wait_status(lambda status: status & 3 == hostlib.HALTED, "the program to halt", 20_000)
        else:
            await ClockCycles(self.dut.clk, rng.randint(0, MAX_DELAY))
        if await self.state() != hostlib.RUNNING:
            mode = "halted"
        if mode == "stopped":
            await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
        await self.host.set_csr(hostlib.CTRL, hostlib.CTRL_COMMIT)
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
        await self.commit_and_wait(steps)
        if await self.state() != hostlib.RUNNING:
            await self.host.wait_drained()
            await self.start_run()
        return mode, steps


def pulses_on_lines(bench, first, last):
    """(line, first sample time, complex samples) of every run of non-zero XY samples."""
    found = []
    for line in range(XY_LINES):
        current = None
        for cycle in range(first, last + 1):
            samples = dsp.unpack_complex_word(bench.xy_word(cycle, line))
            time = 4 * bench.timebase_cycle(cycle)
            for k, (i, q) in enumerate(samples):
                if i or q:
                    if current is None:
                        current = (line, time + k, [])
                    current[2].append(complex(i, q))
                elif current is not None:
                    found.append(current)
                    current = None
        if current is not None:
            found.append(current)
    return found


def active_versions(reads, bench, time):
    """Versions that can be active at sample ``time``: from the last read before it to the first after it."""
    cycles = [bench.timebase_cycle(cycle) for cycle, _ in reads]
    index = bisect.bisect_right(cycles, time >> 2)
    low = reads[index - 1][1] if index else reads[0][1]
    high = reads[index][1] if index < len(reads) else reads[-1][1]
    return range(low, high + 1)


@cocotb.test(timeout_time=WATCHDOG_US_PER_COMMIT * COMMITS + 200, timeout_unit="us")
async def random_commits(dut):
    """Random shadow values committed at random moments; every pulse and window checked for one version."""
    rng = random.Random(f"{SEED}-commits")
    block = CommitBench(dut)
    first = random_version(rng, 1)
    await block.bring_up(commit_program(rng), first)
    await block.start_run()
    popper = cocotb.start_soon(block.pop_records())

    modes = {}
    number = 2
    made = 0
    while number <= COMMITS + 1:
        mode = MODES[made] if made < len(MODES) else rng.choices(MODES, weights=MODE_WEIGHTS)[0]
        made += 1
        mode, steps = await block.one_commit(rng, number, mode)
        modes[mode] = modes.get(mode, 0) + 1
        dut._log.info(f"version {number} committed {mode}, {steps} copies, in bench cycle {block.bench.cycle}")
        number += steps
    await block.host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
    await block.host.wait_drained()
    await ClockCycles(dut.clk, 2 * POP_INTERVAL)
    block.popping = False
    await popper
    last = block.bench.cycle
    dut._log.info(f"{block.copies} copies, modes {modes}, {len(block.records)} records")

    check_versions(block, block.bench.sync_cycle, last)
    block.faults.finish()


def check_versions(block, first, last):
    bench = block.bench
    faults = block.faults
    by_time = {}
    sensitive = 0
    for index, record in enumerate(block.records):
        if record.version not in block.versions:
            faults.add(f"record {index} carries version {record.version}, which was never committed")
            continue
        allowed = active_versions(block.version_reads, bench, record.time)
        if record.version not in allowed:
            faults.add(f"record {index} at t={record.time} has version {record.version}, active were {list(allowed)}")
        qubit = READOUT_QUBITS[record.line]
        candidates = {v: block.versions[v] for v in allowed if v in block.versions} | {
            record.version: block.versions[record.version]
        }
        bits = window_bits(bench.adc_words, bench.bench_cycle, bench.epoch >> 2, record.time, qubit, block.weights,
                           candidates)
        if bits is None:
            faults.add(f"record {index}: no ADC words for its window")
            continue
        if record.bits & 1 != bits[record.version]:
            faults.add(f"record {index} (version {record.version}): bit {record.bits & 1}, the version's "
                       f"discriminator gives {bits[record.version]}")
        if len(set(bits.values())) > 1:
            sensitive += 1
        by_time.setdefault(record.time, set()).add(record.version)
    for time, versions in by_time.items():
        if len(versions) > 1:
            faults.add(f"the two feedlines' windows at t={time} carry versions {sorted(versions)}")

    paired = 0
    pulses = pulses_on_lines(bench, first, last)
    for line, time, samples in pulses:
        window_versions = by_time.get(time + MEASURE_WAIT + WINDOW_DELAY)
        allowed = active_versions(block.version_reads, bench, time)
        fits = [
            (number, tone)
            for number in allowed if number in block.versions
            for tone in range(4 * line, 4 * line + 4)
            if matches(block.versions[number], tone, block.envelope, samples)
        ]
        numbers = {number for number, _ in fits}
        if not numbers:
            faults.add(f"pulse on XY line {line} at t={time} ({len(samples)} samples) fits no single version "
                       f"of {list(allowed)}")
        elif window_versions is not None:
            paired += 1
            if not numbers & window_versions:
                faults.add(f"pulse on XY line {line} at t={time} fits versions {sorted(numbers)}, "
                           f"its window runs under {sorted(window_versions)}")
    block.log.info(f"{len(block.records)} records checked, {sensitive} of them would change bit under another "
                   f"active version; {len(pulses)} pulses checked, {paired} paired with their window")
    if not pulses or not block.records:
        faults.add("no pulse or no record to check")
