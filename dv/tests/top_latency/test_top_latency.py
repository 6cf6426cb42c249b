"""Feedback latency at the pins: conditional pulses 20 cycles and branches 48 cycles after a window."""

import os
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_reset"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_power"))

import cocotb  # noqa: E402

import host as hostlib  # noqa: E402
from chosen import ChosenReadout, readout_frequency  # noqa: E402
from flux_filters import commit_filters, line_stages, set_line, setup_version  # noqa: E402
from reset_bench import EPOCH, Top, review, setup_for  # noqa: E402
from rqc_model import dsp  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

WATCHDOG_US = 400

CONDITIONAL_TARGET = 20
BRANCH_TARGET = 48
WINDOW = 64
# The first window waits for the host to read CURSOR_START and set the outcomes
FIRST_WAIT = 1200
FEEDBACK_QUBITS = (0, 1, 2, 3, 8, 9, 10, 11)
BRANCH_QUBIT = 8
# Leads searched below the target, for each outcome
SEARCH = range(BRANCH_TARGET - 4, BRANCH_TARGET - 19, -1)


def latency_setup(program):
    setup = setup_for(program, xy_tones=FEEDBACK_QUBITS, weight_qubits=FEEDBACK_QUBITS)
    for qubit in FEEDBACK_QUBITS:
        setup.calibration.tone_freq[16 + qubit] = readout_frequency(qubit)
        setup.calibration.disc_cos[qubit] = -32767 & 0xFFFF
    return setup


def first_sample(bench, line, first, last):
    """(timebase cycle, position) of the first non-zero sample of an XY line between two bench cycles."""
    for cycle in range(first, last + 1):
        for position, sample in enumerate(dsp.unpack_complex_word(bench.xy_word(cycle, line))):
            if sample != (0, 0):
                return bench.timebase_cycle(cycle), position
    return None


async def start_with_outcomes(top, setup, windows):
    """RUN, then give each window (qubit, offset from CURSOR_START, state) its outcome; return CURSOR_START."""
    cursor = await top.run()
    installed = top.bench.timebase_cycle(top.bench.cycle)
    for qubit, offset, state in windows:
        top.bench.bridge.expect(qubit, cursor + offset, WINDOW, state)
    earliest = min(offset for _, offset, _ in windows)
    if installed + 8 >= (cursor + earliest) >> 2:
        top.faults.add(f"outcomes set in timebase cycle {installed}, too close to the first window")
    return cursor


def record_bits(expected, line):
    return [record.bits for record in expected.records if record.line == line]


# Conditional pulses


def conditional_rounds():
    """(cycles from the window's last sample to the pulse, outcome per qubit) of every round."""
    split = dict(zip(FEEDBACK_QUBITS, (1, 0, 1, 0, 0, 1, 0, 1)))
    swapped = {qubit: 1 - state for qubit, state in split.items()}
    ones = dict.fromkeys(FEEDBACK_QUBITS, 1)
    zeros = dict.fromkeys(FEEDBACK_QUBITS, 0)
    rounds = [(CONDITIONAL_TARGET, split), (CONDITIONAL_TARGET, swapped), (CONDITIONAL_TARGET, ones),
              (CONDITIONAL_TARGET, zeros)]
    rounds += [(lead, split if lead % 2 else swapped) for lead in (17, 18, 19, 21, 22)]
    return rounds


ROUND_SPACING = 400


def conditional_program(rounds):
    """Active reset of qubits 0 to 3 and 8 to 11: measure, then X180 if excited, or FLAG if not.

    A window at sample T (a multiple of four) has its last sample in cycle
    W = T / 4 + 15, so a pulse ``lead`` cycles after it needs a wait of
    60 + 4 lead samples after the measurement.
    """
    lines = []
    wait = FIRST_WAIT
    for lead, _ in rounds:
        pulse_wait = 60 + 4 * lead
        lines += [
            f"QBUNDLE 1, wait {wait}",
            "  MEAS64  0x0f0f",
            f"QBUNDLE 1, wait {pulse_wait}",
            "  X180    0x0f0f if own",
            "QBUNDLE 1, wait 0",
            "  FLAG    0x0f0f ifnot own",
        ]
        wait = ROUND_SPACING - pulse_wait
    lines.append("HALT")
    return "\n".join(lines)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def conditional_active_reset(dut):
    """Conditional pulses on both feedlines start exactly 20 cycles after their windows' last samples, for both outcomes."""
    top = Top(dut)
    rounds = conditional_rounds()
    setup = latency_setup(conditional_program(rounds))
    top.bench.bridge = ChosenReadout(EPOCH & ~3)
    await top.bring_up(setup)
    before = await top.host.lane_counts()

    windows = []
    for index, (_, states) in enumerate(rounds):
        windows += [(qubit, FIRST_WAIT + ROUND_SPACING * index, state) for qubit, state in states.items()]
    cursor = await start_with_outcomes(top, setup, windows)
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)

    # The discriminators saw the chosen outcomes
    for line in range(2):
        want = [sum(states[8 * line + tone] << tone for tone in range(4)) for _, states in rounds]
        top.faults.check(f"model: result bits of feedline {line}", record_bits(expected, line), want)

    # Measured at the pins: last window sample to the first DAC sample of the conditional pulse
    played = []
    for index, (lead, _) in enumerate(rounds):
        window_last = ((cursor >> 2) + (FIRST_WAIT + ROUND_SPACING * index) // 4) + WINDOW // 4 - 1
        for line in (0, 2):
            found = first_sample(top.bench, line, top.bench.bench_cycle(window_last + 1),
                                 top.bench.bench_cycle(window_last + 60))
            seen = None if found is None else found[0] - window_last + found[1] / 4
            want = lead if lead >= CONDITIONAL_TARGET else None
            top.faults.check(f"round {index}, XY line {line}: cycles from window to pulse", seen, want)
            if seen is not None:
                played.append(lead)
    smallest = min(played) if played else None
    dut._log.info(f"conditional pulse: smallest lead that plays is {smallest} cycles after the window's last sample"
                  f" (target {CONDITIONAL_TARGET})")
    top.faults.check("smallest conditional lead that plays", smallest, CONDITIONAL_TARGET)

    # Early rounds are unresolved, one X180 and one FLAG event per line each
    after = await top.host.lane_counts()
    early = sum(lead < CONDITIONAL_TARGET for lead, _ in rounds)
    unresolved = [new - old for old, new in zip(before[1], after[1])]
    top.faults.check("unresolved on XY lines 0 and 2", (unresolved[0], unresolved[2]), (2 * early, 2 * early))
    top.check_counts("run", before, after, expected)
    top.faults.check("ERR", sorted(await top.errors()), ["HALT", "UNRESOLVED"])
    await top.check_results("results", expected)
    top.check_records("records", await top.records(), expected.records)
    top.faults.finish()


# Branch feedback


BLOCK_SPACING = 600


def branch_outcomes(dut, top, bench, expected, cursor, blocks):
    """Whether each block's chosen XY pulse played on time or was muted as late, and the muted cycles.

    A block is a (lead, outcome) pair, and its window on the branch qubit
    ends ``lead`` cycles before the pulse that the branch chooses.
    """
    outcome = {}
    muted_cycles = set()
    for index, (lead, state) in enumerate(blocks):
        window_last = (cursor >> 2) + (FIRST_WAIT + BLOCK_SPACING * index) // 4 + WINDOW // 4 - 1
        start = window_last + lead
        span = range(bench.bench_cycle(start - 4), bench.bench_cycle(start + 8) + 1)
        seen = [bench.xy_word(cycle, 0) for cycle in span]
        want = [expected.dac_word("xy", 0, bench.timebase_cycle(cycle)) for cycle in span]
        found = first_sample(bench, 0, bench.bench_cycle(window_last + 1), bench.bench_cycle(window_last + 80))
        if not any(want):
            top.faults.add(f"model: no pulse for block {index} near cycle {start}")
        if seen == want and found == (start, 0):
            outcome[index] = "on time"
        elif not any(seen) and found is None:
            outcome[index] = "late"
            muted_cycles.update(span)
        else:
            outcome[index] = f"wrong, first sample at {found}, expected cycle {start}"
            top.faults.add(f"block {index} (lead {lead}, outcome {state}): the chosen pulse is neither on time nor muted")
        dut._log.info(f"branch block {index}: lead {lead} cycles, outcome {state}: {outcome[index]}")
    for index, (lead, state) in enumerate(blocks):
        if lead >= BRANCH_TARGET:
            top.faults.check(f"block {index}, outcome {state}, at the {BRANCH_TARGET}-cycle target", outcome[index],
                             "on time")
    return outcome, muted_cycles


def smallest_on_time(dut, top, blocks, outcome, paths, label):
    """Per (outcome, path), the smallest lead from which every longer lead played on time."""
    for state, path in paths:
        leads = sorted({lead for lead, other in blocks if other == state}, reverse=True)
        smallest = None
        for lead in leads:
            if all(outcome[index] == "on time" for index, block in enumerate(blocks) if block == (lead, state)):
                smallest = lead
            else:
                break
        if smallest == leads[-1]:
            top.faults.add(f"{path}: every lead down to {smallest} cycles played on time, so the search missed the limit")
        wait = None if smallest is None else 60 + 4 * smallest
        dut._log.info(f"{label}, {path}: smallest lead on time is {smallest} cycles after the window's"
                      f" last sample (wait {wait} samples, target at most {BRANCH_TARGET})")


def branch_blocks():
    """(cycles from the window's last sample to the chosen pulse, outcome) of every block."""
    blocks = [(BRANCH_TARGET, 1), (BRANCH_TARGET, 0)]
    blocks += [(lead, state) for lead in SEARCH for state in (1, 0)]
    return blocks


def branch_program(blocks):
    """Measure qubit 8, fetch it, and branch to X90 (excited) or Y90 (ground) on qubit 0."""
    lines = []
    wait = FIRST_WAIT
    for index, (lead, _) in enumerate(blocks):
        pulse_wait = 60 + 4 * lead
        lines += [
            f"QBUNDLE 1, wait {wait}",
            "  MEAS64  0x0100",
            "FMR     r1, q8",
            "ANDI    r2, r1, 1",
            f"BEQ     r2, r0, ground{index}",
            f"QBUNDLE 1, wait {pulse_wait}",
            "  X90     0x0001",
            f"JAL     r0, done{index}",
            f"ground{index}: QBUNDLE 1, wait {pulse_wait}",
            "  Y90     0x0001",
            f"done{index}: ADDI r3, r3, 1",
        ]
        wait = BLOCK_SPACING - pulse_wait
    lines.append("HALT")
    return "\n".join(lines)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def branch_feedback(dut):
    """A branch on a fetched result picks the next pulse, which starts 48 cycles after the window, for both outcomes.

    Leads below 48 cycles search for the smallest one that still plays on
    time. There issue timing decides, which the specification leaves open, so
    a pulse may either play exactly as the model says or be late and muted.
    """
    top = Top(dut)
    blocks = branch_blocks()
    setup = latency_setup(branch_program(blocks))
    top.bench.bridge = ChosenReadout(EPOCH & ~3)
    await top.bring_up(setup)
    bench = top.bench
    before = await top.host.lane_counts()

    windows = [(BRANCH_QUBIT, FIRST_WAIT + BLOCK_SPACING * index, state) for index, (_, state) in enumerate(blocks)]
    cursor = await start_with_outcomes(top, setup, windows)
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.faults.check("model: results of qubit 8", record_bits(expected, 1), [state for _, state in blocks])

    outcome, muted_cycles = branch_outcomes(dut, top, bench, expected, cursor, blocks)
    smallest_on_time(dut, top, blocks, outcome,
                     ((1, "excited, branch not taken"), (0, "ground, branch taken")), "branch feedback")

    # Everything else matches the model
    for cycle in range(top.run_cycle(cursor), last + 1):
        timebase_cycle = bench.timebase_cycle(cycle)
        for line in range(4):
            if line == 0 and cycle in muted_cycles:
                continue
            if bench.xy_word(cycle, line) != expected.dac_word("xy", line, timebase_cycle):
                top.faults.add(f"XY line {line} in bench cycle {cycle} differs from the model")
        for line in range(2):
            if bench.ro_word(cycle, line) != expected.dac_word("ro", line, timebase_cycle):
                top.faults.add(f"readout line {line} in bench cycle {cycle} differs from the model")
        for channel in range(16):
            if bench.flux_word(cycle, channel) != expected.dac_word("flux", channel, timebase_cycle):
                top.faults.add(f"flux channel {channel} in bench cycle {cycle} differs from the model")

    # Late pulses are counted on lane 0, the first is captured
    late_blocks = [index for index, text in outcome.items() if text == "late"]
    after = await top.host.lane_counts()
    top.faults.check("late on lane 0", after[0][0] - before[0][0], len(late_blocks))
    errors = ["HALT", "LATE"] if late_blocks else ["HALT"]
    top.faults.check("ERR", sorted(await top.errors()), errors)
    if late_blocks:
        index = late_blocks[0]
        window_last = (cursor >> 2) + (FIRST_WAIT + BLOCK_SPACING * index) // 4 + WINDOW // 4 - 1
        top.faults.check("LATE_INFO", await top.host.csr(hostlib.LATE_INFO), 4 * (window_last + blocks[index][0]))
    await top.check_results("results", expected)
    top.check_records("records", await top.records(), expected.records)
    top.faults.finish()


# Filtered flux channels

FLUX_OPCODES = {"FLUXE": 0x38, "FLUXG": 0x39}
FLUX_PULSE_LENGTH = 16
FLUX_ENTRIES = {
    FLUX_OPCODES["FLUXE"]: OpEntry(flux_en=1, flux_start=0, flux_len=FLUX_PULSE_LENGTH, flux_amp=0xFFFF),
    FLUX_OPCODES["FLUXG"]: OpEntry(flux_en=1, flux_start=FLUX_PULSE_LENGTH, flux_len=FLUX_PULSE_LENGTH,
                                   flux_amp=0xC000),
}
FLUX_QUBITS = FEEDBACK_QUBITS
# Both pulses open with a jump of several thousand LSB, and a tail moves far less in one sample
FLUX_JUMP = 1000


def flux_pulses():
    """Two pulses that start on their first sample and end at zero: a plateau for ground, a ramp for excited."""
    samples = [0] * dsp.ENV_SAMPLES
    samples[:FLUX_PULSE_LENGTH] = [18000 - 1200 * n for n in range(FLUX_PULSE_LENGTH)]
    samples[FLUX_PULSE_LENGTH : 2 * FLUX_PULSE_LENGTH] = [14000] * (FLUX_PULSE_LENGTH - 1) + [0]
    return samples


def filtered_setup(program, channels):
    """The latency setup with the flux opcodes, both pulses on ``channels`` and their filters on modelled lines."""
    setup = latency_setup(program.replace("FLUXE", f"0x{FLUX_OPCODES['FLUXE']:02x}")
                          .replace("FLUXG", f"0x{FLUX_OPCODES['FLUXG']:02x}"))
    for opcode, entry in FLUX_ENTRIES.items():
        setup.opcode_table[opcode] = entry
    rng = random.Random(f"{SEED}-latency-lines")
    for channel in channels:
        setup.flux_envelopes[channel] = flux_pulses()
        set_line(setup.calibration, channel, line_stages(rng))
    setup.version = setup_version(setup.calibration)
    return setup


class FilteredTop(Top):
    """The latency block with the flux opcodes, and the filters of the setup in a commit of their own."""

    async def load(self, setup, weights=review.WEIGHTS_SHORT):
        await super().load(setup, weights)
        for opcode in sorted(FLUX_ENTRIES):
            await self.host.write(hostlib.OPTABLE + 32 * opcode, setup.opcode_table[opcode].to_bytes())

    async def bring_up(self, setup, weights=review.WEIGHTS_SHORT):
        await self.bench.start()
        self.ports.start()
        await self.load(setup, weights)
        await self.host.commit()
        self.faults.check("VERSION after the commits", await commit_filters(self.host, setup.calibration),
                          setup.version)
        await self.bench.sync(EPOCH)
        await self.host.clear_errors()


def flux_samples(word):
    return [dsp.signed(word >> (16 * position), 16) for position in range(4)]


def first_flux_change(bench, channel, first, last):
    """(timebase cycle, position) of the first flux sample of a channel that jumps from the one before it.

    The tails of earlier pulses still move the bus by a few LSB a sample, so
    only a jump of more than FLUX_JUMP counts as a pulse's first sample.
    """
    before = flux_samples(bench.flux_word(first - 1, channel))[-1]
    for cycle in range(first, last + 1):
        for position, sample in enumerate(flux_samples(bench.flux_word(cycle, channel))):
            if abs(sample - before) > FLUX_JUMP:
                return bench.timebase_cycle(cycle), position
            before = sample
    return None


def flux_conditional_rounds():
    split = dict(zip(FLUX_QUBITS, (1, 0, 1, 0, 0, 1, 0, 1)))
    swapped = {qubit: 1 - state for qubit, state in split.items()}
    return [(CONDITIONAL_TARGET, split), (CONDITIONAL_TARGET, swapped), (CONDITIONAL_TARGET - 1, split),
            (CONDITIONAL_TARGET - 1, swapped), (CONDITIONAL_TARGET + 1, split)]


def flux_conditional_program(rounds):
    """Measure qubits 0 to 3 and 8 to 11, then FLUXE on each own channel if excited, or FLUXG if not."""
    lines = []
    wait = FIRST_WAIT
    for lead, _ in rounds:
        pulse_wait = 60 + 4 * lead
        lines += [
            f"QBUNDLE 1, wait {wait}",
            "  MEAS64  0x0f0f",
            f"QBUNDLE 1, wait {pulse_wait}",
            "  FLUXE   0x0f0f if own",
            "QBUNDLE 1, wait 0",
            "  FLUXG   0x0f0f ifnot own",
        ]
        wait = ROUND_SPACING - pulse_wait
    lines.append("HALT")
    return "\n".join(lines)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def conditional_flux_filtered(dut):
    """Conditional flux pulses on filtered channels start 20 cycles after their windows for both outcomes, 19 is unresolved."""
    top = FilteredTop(dut)
    rounds = flux_conditional_rounds()
    setup = filtered_setup(flux_conditional_program(rounds), FLUX_QUBITS)
    top.bench.bridge = ChosenReadout(EPOCH & ~3)
    await top.bring_up(setup)
    before = await top.host.lane_counts()

    windows = []
    for index, (_, states) in enumerate(rounds):
        windows += [(qubit, FIRST_WAIT + ROUND_SPACING * index, state) for qubit, state in states.items()]
    cursor = await start_with_outcomes(top, setup, windows)
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    for line in range(2):
        want = [sum(states[8 * line + tone] << tone for tone in range(4)) for _, states in rounds]
        top.faults.check(f"model: result bits of feedline {line}", record_bits(expected, line), want)

    # At the pins: last window sample to the first flux sample that moves
    played = []
    for index, (lead, _) in enumerate(rounds):
        window_last = ((cursor >> 2) + (FIRST_WAIT + ROUND_SPACING * index) // 4) + WINDOW // 4 - 1
        for channel in FLUX_QUBITS:
            found = first_flux_change(top.bench, channel, top.bench.bench_cycle(window_last + 1),
                                      top.bench.bench_cycle(window_last + 60))
            seen = None if found is None else found[0] - window_last + found[1] / 4
            want = lead if lead >= CONDITIONAL_TARGET else None
            top.faults.check(f"round {index}, flux channel {channel}: cycles from window to pulse", seen, want)
            if seen is not None:
                played.append(lead)
    smallest = min(played) if played else None
    dut._log.info(f"conditional flux pulse on filtered channels: smallest lead that plays is {smallest} cycles "
                  f"after the window's last sample (target {CONDITIONAL_TARGET})")
    top.faults.check("smallest conditional lead that plays on a filtered channel", smallest, CONDITIONAL_TARGET)

    # Each early round mutes one FLUXE and one FLUXG event per channel
    after = await top.host.lane_counts()
    early = sum(lead < CONDITIONAL_TARGET for lead, _ in rounds)
    unresolved = [new - old for old, new in zip(before[1], after[1])]
    top.faults.check("unresolved on the filtered flux lanes", [unresolved[6 + channel] for channel in FLUX_QUBITS],
                     [2 * early] * len(FLUX_QUBITS))
    top.check_counts("run", before, after, expected)
    top.faults.check("ERR", sorted(await top.errors()), ["HALT", "UNRESOLVED"])
    await top.check_results("results", expected)
    top.check_records("records", await top.records(), expected.records)
    top.faults.finish()


FLUX_BRANCH_CHANNEL = 5


def flux_branch_program(blocks):
    """Measure qubit 8, fetch it, and branch to FLUXE (excited) or FLUXG (ground) on a filtered channel."""
    mask = f"0x{1 << FLUX_BRANCH_CHANNEL:04x}"
    lines = []
    wait = FIRST_WAIT
    for index, (lead, _) in enumerate(blocks):
        pulse_wait = 60 + 4 * lead
        lines += [
            f"QBUNDLE 1, wait {wait}",
            "  MEAS64  0x0100",
            "FMR     r1, q8",
            "ANDI    r2, r1, 1",
            f"BEQ     r2, r0, ground{index}",
            f"QBUNDLE 1, wait {pulse_wait}",
            f"  FLUXE   {mask}",
            f"JAL     r0, done{index}",
            f"ground{index}: QBUNDLE 1, wait {pulse_wait}",
            f"  FLUXG   {mask}",
            f"done{index}: ADDI r3, r3, 1",
        ]
        wait = BLOCK_SPACING - pulse_wait
    lines.append("HALT")
    return "\n".join(lines)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def branch_feedback_flux_filtered(dut):
    """A branch on a fetched result picks a flux pulse on a filtered channel, which starts 48 cycles after the window."""
    top = FilteredTop(dut)
    blocks = [(BRANCH_TARGET, 1), (BRANCH_TARGET, 0), (BRANCH_TARGET, 0), (BRANCH_TARGET, 1)]
    setup = filtered_setup(flux_branch_program(blocks), (FLUX_BRANCH_CHANNEL,))
    top.bench.bridge = ChosenReadout(EPOCH & ~3)
    await top.bring_up(setup)
    bench = top.bench
    before = await top.host.lane_counts()

    windows = [(BRANCH_QUBIT, FIRST_WAIT + BLOCK_SPACING * index, state) for index, (_, state) in enumerate(blocks)]
    cursor = await start_with_outcomes(top, setup, windows)
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.faults.check("model: results of qubit 8", record_bits(expected, 1), [state for _, state in blocks])
    top.compare_dac(expected, top.run_cycle(cursor), last)

    for index, (lead, state) in enumerate(blocks):
        window_last = (cursor >> 2) + (FIRST_WAIT + BLOCK_SPACING * index) // 4 + WINDOW // 4 - 1
        found = first_flux_change(bench, FLUX_BRANCH_CHANNEL, bench.bench_cycle(window_last + 1),
                                  bench.bench_cycle(window_last + 80))
        seen = None if found is None else found[0] - window_last + found[1] / 4
        top.faults.check(f"block {index}, outcome {state}: cycles from window to the flux pulse", seen, lead)
        dut._log.info(f"branch to a filtered flux pulse, block {index}, outcome {state}: first sample {seen} cycles "
                      f"after the window's last sample (target {lead})")

    after = await top.host.lane_counts()
    top.check_counts("run", before, after, expected)
    top.faults.check("ERR", sorted(await top.errors()), ["HALT"])
    await top.check_results("results", expected)
    top.check_records("records", await top.records(), expected.records)
    top.faults.finish()
