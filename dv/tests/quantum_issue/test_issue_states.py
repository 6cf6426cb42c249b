"""Quantum issue test of the state set: COND_SET copied into every pulse and phase update of its operation."""

import random
from dataclasses import replace

import cocotb

from rqc_model import asm
from rqc_model.isa import KIND_ADVANCE, KIND_MASK, KIND_OP
from rqc_model.issue import EV_MARKER, EV_PHASE, EV_PULSE, EV_WINDOW, QueueEvent
from test_quantum_issue import ACQ, ALL, CZ, H, MEAS, WATCHDOG_US, X90, Z90, EntryGen, check_run, make_table, run_stream

KINDS = (X90, Z90, H, CZ, MEAS, ALL)
SET_BASE = 0x80


def set_opcode(state_set, kind):
    return SET_BASE + 8 * state_set + KINDS.index(kind)


def state_table(seed):
    """The unit test's table, with a copy of each directed entry under every COND_SET and random sets on 0x40 to 0x5f."""
    rng = random.Random(seed)
    table = make_table()
    for state_set in range(4):
        for kind in KINDS:
            table[set_opcode(state_set, kind)] = replace(table[kind], cond_set=state_set)
    for code in range(0x40, 0x60):
        table[code] = replace(table[code], cond_set=rng.randrange(4))
    return table


def compare_sets(env, model, label):
    """Every written entry carries its operation's COND_SET, or zero in windows and markers."""
    faults = []
    expected = [step for step in model.steps if step.events]
    for index, (step, (cycle, written)) in enumerate(zip(expected, env.writes)):
        for event in step.events:
            value = written.get(event.lane)
            if value is None:
                continue
            if not event.matches(value, state_set=True):
                faults.append(f"{label} step {index} (cycle {cycle}) lane {event.lane}: got "
                              f"{QueueEvent.decode(event.lane, value)}, expected {event}")
        if len(faults) > 10:
            break
    return faults


def kinds_seen(model):
    """(event type, COND_SET, condition kind) of every event the model wrote."""
    seen = set()
    for event in model.events():
        kind = "own" if event.cond_own else "named" if event.cond_en else "none"
        seen.add((event.type, event.cond_set, kind))
    return seen


def uneven_counts():
    """Measurements that leave the qubits of every line with different issued counts."""
    entries = []
    for qubit in range(16):
        for _ in range(qubit % 3 + (qubit // 8)):
            entries += [(KIND_ADVANCE, 8), (KIND_OP, asm.operation(ACQ, mask=1 << qubit))]
    return entries


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def state_set_in_every_event(dut):
    """Random bundles of operations with every COND_SET, conditional on a named or their own qubit or not."""
    table = state_table(21)
    opcodes = [set_opcode(state_set, kind) for state_set in range(4) for kind in KINDS] + list(range(0x40, 0x60))
    gen = EntryGen(21, opcodes, cond_prob=0.6, own_prob=0.5, sparse_prob=0.5, shot_prob=0.1)
    entries = uneven_counts() + gen.stream(160)
    env = await run_stream(dut, entries, seed=21, table=table, ready_prob=0.85)
    faults, model = check_run(env, entries, "state sets")
    faults += compare_sets(env, model, "state sets")
    assert not faults, "\n".join(faults)
    seen = kinds_seen(model)
    for state_set in range(4):
        for kind in (EV_PULSE, EV_PHASE):
            for condition in ("own", "named", "none"):
                assert (kind, state_set, condition) in seen, f"no {condition} event of type {kind} with set {state_set}"
    assert (EV_WINDOW, 0, "none") in seen and (EV_MARKER, 0, "none") in seen


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def state_set_in_own_qubit_splits(dut):
    """Own-qubit conditionals on masks over several lines split by sequence number, every step with its set."""
    table = state_table(22)
    rng = random.Random(22)
    entries = uneven_counts()
    masks = [0xFFFF, 0x0F0F, 0xF0F0, 0x8421, 0x1248, 0x00FF, 0xFF00, 0x3C3C]
    for state_set in range(4):
        for kind in KINDS:
            mask = rng.choice(masks)
            entries += [(KIND_MASK, 3 << 16 | mask), (KIND_ADVANCE, 24)]
            entries.append((KIND_OP, asm.operation(set_opcode(state_set, kind), mask_register=3, cond=True, own=True,
                                                   polarity=rng.getrandbits(1))))
            entries += [(KIND_ADVANCE, 24),
                        (KIND_OP, asm.operation(set_opcode(state_set, kind), mask=rng.choice(masks), cond=True,
                                                polarity=rng.getrandbits(1), qubit=rng.randrange(16)))]
        # one more measurement between sets moves the counts the next splits see
        entries += [(KIND_ADVANCE, 8), (KIND_OP, asm.operation(ACQ, mask=1 << (5 * state_set + 1) % 16))]
    env = await run_stream(dut, entries, seed=22, table=table, ready_prob=0.7)
    faults, model = check_run(env, entries, "own splits")
    faults += compare_sets(env, model, "own splits")
    assert not faults, "\n".join(faults)

    # every set went through multi-step splits on more than one line
    split_sets = set()
    for step in model.steps:
        for event in step.events:
            if event.cond_own and event.type in (EV_PULSE, EV_PHASE):
                others = [other for other in model.events()
                          if other.op == event.op and other.lane == event.lane and other.type == event.type]
                if len(others) > 1:
                    split_sets.add(event.cond_set)
    assert split_sets == {0, 1, 2, 3}, f"own-qubit splits seen only with sets {sorted(split_sets)}"
