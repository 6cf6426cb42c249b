"""Feedback latency on three-state tones: every state set at W + 20 and W + 19, and branches on the leaked bit."""

import os
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_states"))

import cocotb  # noqa: E402

import host as hostlib  # noqa: E402
import states_bench as states  # noqa: E402
from chosen import ChosenReadout  # noqa: E402
from reset_bench import EPOCH, OPCODES, review  # noqa: E402
from rqc_model import asm  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.device import Device  # noqa: E402
from test_top_latency import (  # noqa: E402
    BLOCK_SPACING,
    BRANCH_QUBIT,
    BRANCH_TARGET,
    CONDITIONAL_TARGET,
    FEEDBACK_QUBITS,
    FIRST_WAIT,
    ROUND_SPACING,
    WINDOW,
    branch_outcomes,
    first_sample,
    latency_setup,
    smallest_on_time,
    start_with_outcomes,
)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WATCHDOG_US = 400

# One pulse opcode per COND_SET, each with an amplitude of its own
SET_OPS = {f"CS{cond_set}": 0x46 + cond_set for cond_set in range(4)}
SET_AMPLITUDES = (0x4000, 0x3400, 0x2800, 0x1C00)
SET_ENTRIES = {
    0x46 + cond_set: OpEntry(xy_pulse_en=1, xy_start=review.X90_START, xy_len=review.DRIVE_LENGTH,
                             xy_amp=SET_AMPLITUDES[cond_set], cond_set=cond_set)
    for cond_set in range(4)
}
LINES = ((0, 1, 2, 3), (8, 9, 10, 11))
XY_LINE = {0: 0, 1: 2}
LEADS = (CONDITIONAL_TARGET, CONDITIONAL_TARGET - 1)
# Leads searched below the branch target. With the six target blocks that makes 32 windows, one credit each
LEAK_SEARCH = range(BRANCH_TARGET - 4, BRANCH_TARGET - 17, -1)


def three_state_setup(program, rng):
    """The release 1.1 latency setup with every feedback tone in three-state mode, and its readout points."""
    setup = latency_setup("HALT")
    setup.program = asm.assemble(program, dict(OPCODES, **SET_OPS))
    for opcode, entry in SET_ENTRIES.items():
        setup.opcode_table[opcode] = entry
    points = states.response_points(rng)
    states.set_three_state(setup.calibration, FEEDBACK_QUBITS, points, EPOCH & ~3, WINDOW)
    return setup, points


def chosen_readout(points):
    bridge = ChosenReadout(EPOCH & ~3, seed=SEED)
    bridge.device = Device(seed=SEED, response=points, noise_sigma=40.0)
    return bridge


def state_bits(states_of_line):
    return (sum(1 << tone for tone, state in enumerate(states_of_line) if state == 1),
            sum(1 << tone for tone, state in enumerate(states_of_line) if state == 2))


# Conditional pulses on three-state tones


def set_rounds(rng):
    """Rounds of (lead, {qubit: (COND_SET, polarity, state)}).

    Each feedline takes every COND_SET, polarity and state once at W + 20
    and once at W + 19, four of them a round, and the rounds alternate
    between the two leads.
    """
    combos = [(cond_set, polarity, state) for cond_set in range(4) for polarity in (0, 1) for state in range(3)]
    per_lead = len(combos) // 4
    rounds = []
    for lead in LEADS:
        shuffled = []
        for line in range(2):
            order = list(combos)
            rng.shuffle(order)
            shuffled.append(order)
        for index in range(per_lead):
            plan = {}
            for line, qubits in enumerate(LINES):
                for tone, qubit in enumerate(qubits):
                    plan[qubit] = shuffled[line][4 * index + tone]
            rounds.append((lead, plan))
    return [rounds[index // 2 + per_lead * (index % 2)] for index in range(len(rounds))]


def set_program(rounds):
    """Each round measures, then names every qubit in a condition of its own set and polarity.

    A fetch after each round holds issue back until the round's window is
    done, so no queue fills with rounds still to come.
    """
    lines = []
    wait = FIRST_WAIT
    for lead, plan in rounds:
        pulse_wait = 60 + 4 * lead
        lines += [f"QBUNDLE 1, wait {wait}", "  MEAS64  0x0f0f"]
        for index, qubits in enumerate(LINES):
            lines.append(f"QBUNDLE 4, wait {pulse_wait if index == 0 else 0}")
            for qubit in qubits:
                cond_set, polarity, _ = plan[qubit]
                condition = "if" if polarity else "ifnot"
                lines.append(f"  CS{cond_set}     0x{1 << qubit:04x} {condition} q{qubit}")
        lines.append("FMR     r1, q0")
        wait = ROUND_SPACING - pulse_wait
    lines.append("HALT")
    return "\n".join(lines)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def state_sets_at_deadline(dut):
    """Every COND_SET and polarity against states 0, 1 and 2 plays at C = W + 20 and is unresolved at W + 19."""
    rng = random.Random(f"{SEED}-latency-state-sets")
    rounds = set_rounds(rng)
    setup, points = three_state_setup(set_program(rounds), rng)
    top = states.StatesTop(dut, SET_ENTRIES)
    top.bench.bridge = chosen_readout(points)
    await top.bring_up(setup)
    before = await top.host.lane_counts()

    windows = []
    for index, (_, plan) in enumerate(rounds):
        windows += [(qubit, FIRST_WAIT + ROUND_SPACING * index, state) for qubit, (_, _, state) in plan.items()]
    cursor = await start_with_outcomes(top, setup, windows)
    last = await top.finish()
    expected = top.expect(setup, cursor, last)

    # The model read the chosen states
    for line in range(2):
        want = [state_bits([plan[qubit][2] for qubit in LINES[line]]) for _, plan in rounds]
        seen = [(record.bits, record.leaked) for record in expected.records if record.line == line]
        top.faults.check(f"model: state and leaked bits of feedline {line}", seen, want)

    # The model played exactly the pulses that the state rule passes
    want_pulses = []
    for index, (lead, plan) in enumerate(rounds):
        pulse_time = FIRST_WAIT + ROUND_SPACING * index + 60 + 4 * lead
        for qubit, (cond_set, polarity, state) in plan.items():
            if lead >= CONDITIONAL_TARGET and states.plays(state, cond_set, polarity):
                want_pulses.append((qubit // 4, qubit % 4, pulse_time, SET_AMPLITUDES[cond_set]))
    played = sorted((pulse.lane, pulse.tone, pulse.time - cursor, pulse.amp) for pulse in expected.pulses
                    if pulse.lane < 4)
    top.faults.check("model: conditional pulses", played, sorted(want_pulses))

    # At the pins: last window sample to the first DAC sample of the round on each XY line
    for index, (lead, plan) in enumerate(rounds):
        window_last = (cursor >> 2) + (FIRST_WAIT + ROUND_SPACING * index) // 4 + WINDOW // 4 - 1
        for line, qubits in enumerate(LINES):
            found = first_sample(top.bench, XY_LINE[line], top.bench.bench_cycle(window_last + 1),
                                 top.bench.bench_cycle(window_last + 60))
            seen = None if found is None else found[0] - window_last + found[1] / 4
            passing = [qubit for qubit in qubits if states.plays(plan[qubit][2], *plan[qubit][:2])]
            want = lead if lead >= CONDITIONAL_TARGET and passing else None
            top.faults.check(f"round {index}, feedline {line}: cycles from window to pulse", seen, want)

    # Each W + 19 event is unresolved, whatever its set, polarity and state
    after = await top.host.lane_counts()
    early = sum(lead < CONDITIONAL_TARGET for lead, _ in rounds)
    unresolved = [new - old for old, new in zip(before[1], after[1])]
    top.faults.check("unresolved on XY lines 0 and 2", (unresolved[0], unresolved[2]), (4 * early, 4 * early))
    top.check_counts("run", before, after, expected)
    top.faults.check("ERR", sorted(await top.errors()), ["HALT", "UNRESOLVED"])
    top.faults.check("model: ERR", sorted(expected.errors), ["HALT", "UNRESOLVED"])
    await top.check_results_full("results", expected)
    top.check_records("records", await top.records(), expected.records)
    covered = {(line, lead) + plan[qubit] for lead, plan in rounds for line, qubits in enumerate(LINES)
               for qubit in qubits}
    top.faults.check("cases covered (feedline, lead, set, polarity, state)", len(covered), 2 * 2 * 4 * 2 * 3)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.items += top.bench.faults
    top.faults.finish()


# Branch feedback on the leaked bit


def leak_blocks():
    """(cycles from the window's last sample to the chosen pulse, state) of every block."""
    blocks = [(BRANCH_TARGET, state) for state in (2, 0, 1, 2, 1, 0)]
    blocks += [(lead, state) for lead in LEAK_SEARCH for state in (2, 1)]
    return blocks


def leak_program(blocks):
    """Measure qubit 8, fetch it, and branch to X90 (leaked) or Y90 (state 0 or 1) on qubit 0."""
    lines = []
    wait = FIRST_WAIT
    for index, (lead, _) in enumerate(blocks):
        pulse_wait = 60 + 4 * lead
        lines += [
            f"QBUNDLE 1, wait {wait}",
            "  MEAS64  0x0100",
            "FMR     r1, q8",
            "ANDI    r2, r1, 8",
            f"BEQ     r2, r0, kept{index}",
            f"QBUNDLE 1, wait {pulse_wait}",
            "  X90     0x0001",
            f"JAL     r0, done{index}",
            f"kept{index}: QBUNDLE 1, wait {pulse_wait}",
            "  Y90     0x0001",
            f"done{index}: SW r1, {4 * index}(r0)",
        ]
        wait = BLOCK_SPACING - pulse_wait
    lines.append("HALT")
    return "\n".join(lines)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def branch_on_leaked_bit(dut):
    """A branch on bit 3 of the FMR word picks the next pulse, on time at 48 cycles for states 0, 1 and 2.

    Leads below 48 cycles search for the smallest one that still plays on
    time, as the release 1.1 branch test does, so a pulse there may either
    play exactly as the model says or be late and muted.
    """
    rng = random.Random(f"{SEED}-latency-leaked-branch")
    blocks = leak_blocks()
    setup, points = three_state_setup(leak_program(blocks), rng)
    top = states.StatesTop(dut, {})
    top.bench.bridge = chosen_readout(points)
    await top.bring_up(setup)
    bench = top.bench
    before = await top.host.lane_counts()

    windows = [(BRANCH_QUBIT, FIRST_WAIT + BLOCK_SPACING * index, state) for index, (_, state) in enumerate(blocks)]
    cursor = await start_with_outcomes(top, setup, windows)
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    seen = [(record.bits >> 0 & 1, record.leaked >> 0 & 1) for record in expected.records if record.line == 1]
    top.faults.check("model: state of qubit 8", seen, [(int(state == 1), int(state == 2)) for _, state in blocks])

    outcome, muted_cycles = branch_outcomes(dut, top, bench, expected, cursor, blocks)

    # The path each block took, from the pulse the model played
    chosen = {pulse.time - cursor: pulse.start for pulse in expected.pulses if pulse.lane == 0}
    for index, (lead, state) in enumerate(blocks):
        time = FIRST_WAIT + BLOCK_SPACING * index + 60 + 4 * lead
        want = review.X90_START if state == 2 else review.Y90_START
        top.faults.check(f"model: block {index}, state {state}: envelope of the chosen pulse", chosen.get(time), want)

    smallest_on_time(dut, top, blocks, outcome,
                     ((2, "leaked, branch not taken"), (1, "state 1, branch taken")), "branch on the leaked bit")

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

    # FMR words: bit 0 for state 1, bit 3 for state 2, and the sequence number
    data = await top.host.read(hostlib.SCRATCHPAD, 4 * len(blocks))
    words = [int.from_bytes(data[4 * index : 4 * index + 4], "little") for index in range(len(blocks))]
    top.faults.check("scratchpad FMR words", words, expected.scratchpad[: len(blocks)])
    top.faults.check("FMR words", [word & states.RESULT_FIELDS for word in words],
                     [int(state == 1) | int(state == 2) << 3 | (index + 1) << 8
                      for index, (_, state) in enumerate(blocks)])

    late_blocks = [index for index, text in outcome.items() if text == "late"]
    after = await top.host.lane_counts()
    top.faults.check("late on lane 0", after[0][0] - before[0][0], len(late_blocks))
    errors = ["HALT", "LATE"] if late_blocks else ["HALT"]
    top.faults.check("ERR", sorted(await top.errors()), errors)
    if late_blocks:
        index = late_blocks[0]
        window_last = (cursor >> 2) + (FIRST_WAIT + BLOCK_SPACING * index) // 4 + WINDOW // 4 - 1
        top.faults.check("LATE_INFO", await top.host.csr(hostlib.LATE_INFO), 4 * (window_last + blocks[index][0]))
    await top.check_results_full("results", expected)
    top.check_records("records", await top.records(), expected.records)
    top.faults.items += bench.faults
    top.faults.finish()
