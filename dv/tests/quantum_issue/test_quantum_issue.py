"""Quantum issue unit tests against the issue model.

Every written step (the events of one cycle, all queues together) is compared
with the model's expansion of the same FIFO entries, under random queue
backpressure and FIFO gaps. Shot re-bases use the cycle at which the
testbench saw issue leave its shot boundary, and the rule of the
specification (at least the timebase plus 96 samples).
"""

import random
from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from issue_env import REBASE_SAMPLES, IssueEnv, compare_rebase, compare_steps, model_issue
from rqc_model import asm
from rqc_model.asm import OpEntry
from rqc_model.isa import KIND_ADVANCE, KIND_HALT, KIND_MASK, KIND_OP, KIND_SHOT, FifoEntry
from rqc_model.issue import EV_WINDOW, TIME_MASK, Issue, QueueEvent, earlier, later_time

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 100

X90 = 0x01
Z90 = 0x02
H = 0x03
CZ = 0x04
MEAS = 0x10
ACQ = 0x11
SHORT_ACQ = 0x12
ALL = 0x20
EMPTY = 0x00
Z180 = 0x05
Z270 = 0x06


def make_table(seed=1):
    rng = random.Random(seed)
    table = []
    for code in range(256):
        entry = OpEntry(
            xy_pulse_en=rng.getrandbits(1), xy_phase_en=rng.getrandbits(1), flux_en=rng.getrandbits(1),
            ro_en=rng.getrandbits(1), acq_en=rng.getrandbits(1), xy_phase=rng.getrandbits(16),
            xy_start=rng.getrandbits(11), xy_len=rng.getrandbits(12), xy_amp=rng.getrandbits(16),
            xy_flat=rng.getrandbits(12), flux_start=rng.getrandbits(11), flux_len=rng.getrandbits(12),
            flux_amp=rng.getrandbits(16), flux_flat=rng.getrandbits(12), ro_start=rng.getrandbits(11),
            ro_len=rng.getrandbits(12), ro_amp=rng.getrandbits(16), ro_flat=rng.getrandbits(12),
            acq_len=rng.randrange(31, 4096), acq_wstart=rng.getrandbits(10), acq_delay=rng.getrandbits(10))
        table.append(entry)
    table[EMPTY] = OpEntry()
    table[X90] = OpEntry(xy_pulse_en=1, xy_start=5, xy_len=24, xy_amp=0x7000, xy_flat=3)
    table[Z90] = OpEntry(xy_phase_en=1, xy_phase=0x4000)
    table[Z180] = OpEntry(xy_phase_en=1, xy_phase=0x8000)
    table[Z270] = OpEntry(xy_phase_en=1, xy_phase=0xC000)
    table[H] = OpEntry(xy_phase_en=1, xy_pulse_en=1, xy_phase=0x8000, xy_start=40, xy_len=24, xy_amp=0x7FFF)
    table[CZ] = OpEntry(flux_en=1, flux_start=7, flux_len=40, flux_amp=0x8000, flux_flat=12)
    table[MEAS] = OpEntry(ro_en=1, ro_start=1, ro_len=64, ro_amp=0x4000, ro_flat=200, acq_en=1, acq_len=255,
                          acq_wstart=7, acq_delay=40)
    table[ACQ] = OpEntry(acq_en=1, acq_len=100, acq_wstart=3, acq_delay=1000)
    table[SHORT_ACQ] = OpEntry(acq_en=1, acq_len=10, acq_wstart=9, acq_delay=4)
    table[ALL] = OpEntry(xy_pulse_en=1, xy_phase_en=1, flux_en=1, ro_en=1, acq_en=1, xy_phase=0x1234,
                         xy_start=2047, xy_len=2048, xy_amp=0xFFFF, xy_flat=4095, flux_start=1, flux_len=1,
                         flux_amp=1, flux_flat=1, ro_start=100, ro_len=1000, ro_amp=0x8001, ro_flat=0,
                         acq_len=4095, acq_wstart=1023, acq_delay=1023)
    return table


def partition(rng, count):
    """Split the 16 qubits into ``count`` disjoint non-empty random masks."""
    qubits = list(range(16))
    rng.shuffle(qubits)
    cuts = sorted(rng.sample(range(1, 16), count - 1))
    masks = []
    for low, high in zip([0] + cuts, cuts + [16]):
        masks.append(sum(1 << qubit for qubit in qubits[low:high]))
    return masks


class EntryGen:
    """Random FIFO entry streams with a mirror of the mask registers."""

    def __init__(self, seed, opcodes, cond_prob=0.0, own_prob=0.5, dup_prob=0.0, shot_prob=0.0,
                 sparse_prob=0.3):
        self.rng = random.Random(seed)
        self.opcodes = opcodes
        self.cond_prob = cond_prob
        self.own_prob = own_prob
        self.dup_prob = dup_prob
        self.shot_prob = shot_prob
        self.sparse_prob = sparse_prob
        self.masks = [0] * 8

    def bundle(self):
        rng = self.rng
        entries = []
        if rng.random() < 0.5:
            register = rng.randrange(8)
            value = rng.randrange(65536)
            self.masks[register] = value
            entries.append((KIND_MASK, (register << 16) | value))
        entries.append((KIND_ADVANCE, rng.choice([0, 1, 4, 24, rng.randrange(1 << 24)])))
        count = rng.randrange(1, 5)
        masks = partition(rng, count)
        if rng.random() < self.sparse_prob:
            masks = [mask & rng.randrange(1, 65536) or mask for mask in masks]
        for mask in masks:
            if rng.random() < self.dup_prob:
                mask |= 1 << rng.randrange(16)
            opcode = rng.choice(self.opcodes)
            cond = {}
            if rng.random() < self.cond_prob:
                cond = dict(cond=True, own=rng.random() < self.own_prob, polarity=rng.getrandbits(1),
                            qubit=rng.randrange(16))
            registers = [index for index in range(8) if self.masks[index] == mask]
            if registers and rng.random() < 0.7:
                word = asm.operation(opcode, mask_register=rng.choice(registers), **cond)
            else:
                word = asm.operation(opcode, mask=mask, **cond)
            entries.append((KIND_OP, word))
        if rng.random() < self.shot_prob:
            entries.append((KIND_SHOT, 0))
        if rng.random() < 0.02:
            entries.append((KIND_HALT, 0))
        return entries

    def stream(self, bundles):
        entries = []
        for _ in range(bundles):
            entries += self.bundle()
        return entries


async def run_stream(dut, entries, seed=1, table=None, settle=True, **kwargs):
    env = IssueEnv(dut, table or make_table(), seed=seed, **kwargs)
    await env.start()
    env.run()
    await env.cycles(2)
    env.send(entries)
    if settle:
        await env.drain()
    return env


def check_run(env, entries, label, credit=True):
    faults = []
    expected_start = (env.run_timebase + REBASE_SAMPLES) & ((1 << 48) - 1)
    if env.cursor_start != expected_start:
        faults.append(f"{label} cursor start {env.cursor_start:#x}, expected {expected_start:#x}")
    model = model_issue(env, entries, expected_start)
    faults += compare_steps(env, model, label, credit=credit)
    if env.issued_counts() != model.issued:
        faults.append(f"{label} issued counts {env.issued_counts()}, expected {model.issued}")
    dups = [report.qubit for report in model.reports if report.name == "DUP_QUBIT"]
    if env.dup_reports != dups:
        faults.append(f"{label} DUP_QUBIT reports {env.dup_reports}, expected {dups}")
    # One RECORD_DROP per window without a credit in the model, one event pulse
    # per written step that has any such window in the design
    drops = sum(1 for report in model.reports if report.name == "RECORD_DROP")
    drop_steps = sum(1 for step in model.steps
                     if any(event.type == EV_WINDOW and not event.win_credit for event in step.events))
    if env.dropped_windows != drops or env.record_drops != drop_steps:
        faults.append(f"{label} RECORD_DROP: {env.dropped_windows} windows in {env.record_drops} steps, "
                      f"expected {drops} in {drop_steps}")
    if env.busy_violations:
        faults.append(f"{label} expansion while the copy ran, cycles {env.busy_violations[:5]}")
    return faults, model


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def masks_and_bundles(dut):
    """Bundles of one to four operations over all 16 qubits, immediate and register masks."""
    gen = EntryGen(3, [X90, Z90, H, CZ, MEAS, ACQ, ALL, EMPTY, Z180, Z270] + list(range(0x40, 0x48)))
    entries = gen.stream(150)
    env = await run_stream(dut, entries, seed=3, ready_prob=0.9)
    faults, model = check_run(env, entries, "bundles")
    assert not faults, "\n".join(faults)
    dut._log.info("%d steps, %d opcode reads", len(env.writes), env.reads)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def conditions_and_own_qubit_splits(dut):
    """Named and own-qubit conditions after uneven measurement counts."""
    gen = EntryGen(5, [X90, Z90, H, CZ, MEAS, ACQ, ALL] + list(range(0x50, 0x58)), cond_prob=0.6, own_prob=0.6,
                   sparse_prob=0.7)
    entries = []
    # Uneven counts across the tones of every line first
    for qubit in range(16):
        for _ in range(qubit % 4):
            entries += [(KIND_ADVANCE, 8), (KIND_OP, asm.operation(ACQ, mask=1 << qubit))]
    for code in (X90, Z90, H, CZ, MEAS, ALL):
        entries += [(KIND_ADVANCE, 16), (KIND_OP, asm.operation(code, mask=0xFFFF, cond=True, own=True,
                                                                 polarity=1))]
    entries += gen.stream(150)
    env = await run_stream(dut, entries, seed=5, ready_prob=0.8)
    faults, model = check_run(env, entries, "conditions")
    splits = sum(1 for step in model.steps for event in step.events if event.cond_own) 
    assert not faults, "\n".join(faults)
    assert splits > 100, f"only {splits} own-qubit events were made"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def duplicate_qubits(dut):
    """Later operations sharing a qubit in one bundle are dropped whole and reported."""
    gen = EntryGen(7, [X90, Z90, H, CZ, MEAS], dup_prob=0.4)
    entries = [(KIND_ADVANCE, 4), (KIND_OP, asm.operation(X90, mask=0x00F0)),
               (KIND_OP, asm.operation(Z90, mask=0x0F00)), (KIND_OP, asm.operation(MEAS, mask=0x0180)),
               (KIND_OP, asm.operation(CZ, mask=0x0001)),
               (KIND_ADVANCE, 4), (KIND_OP, asm.operation(MEAS, mask=0x0180))]
    entries += gen.stream(120)
    env = await run_stream(dut, entries, seed=7, ready_prob=0.7)
    faults, model = check_run(env, entries, "dup")
    assert not faults, "\n".join(faults)
    assert len(env.dup_reports) > 20, f"only {len(env.dup_reports)} duplicates were made"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def full_queues(dut):
    """Queues that stay full for long stretches stall issue without losing a step."""
    gen = EntryGen(9, [X90, Z90, H, CZ, MEAS, ALL, ACQ], cond_prob=0.3)
    entries = gen.stream(120)
    env = IssueEnv(dut, make_table(), seed=9, ready_prob=0.3)
    await env.start()
    rng = random.Random(99)

    def stall(env):
        if rng.random() < 0.05:
            env.stall_lanes[rng.randrange(24)] = rng.randrange(5, 80)

    env.cycle_hook = stall
    env.run()
    await env.cycles(2)
    env.send(entries)
    await env.drain(60000)
    faults, _ = check_run(env, entries, "full queues")
    assert not faults, "\n".join(faults)
    assert env.max_occupancy == 32, f"no queue filled up (deepest {env.max_occupancy})"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shots_and_credits(dut):
    """Shot markers, credit reserve stalls, credits per window and RECORD_DROP."""
    gen = EntryGen(11, [X90, MEAS, ACQ, ALL, Z90], shot_prob=0.3)
    entries = gen.stream(150)
    rng = random.Random(111)
    env = IssueEnv(dut, make_table(), seed=11, ready_prob=0.9, credits=6, reserve=4)
    await env.start()
    state = {"wait": 0, "seen": 0}
    release_credit = []

    def at_shot(env):
        # Return credits a while after issue stalls at a boundary, sometimes none
        if state["seen"] != len(env.rebase_times) + 1:
            state["seen"] = len(env.rebase_times) + 1
            state["wait"] = rng.randrange(0, 30)
            env.shot_returns.append(0)
        if state["wait"]:
            state["wait"] -= 1
            return
        if env.credits < env.reserve and env.shot_returns[-1] == 0:
            count = env.reserve - env.credits + rng.randrange(0, 3)
            env.credits += count
            env.shot_returns[-1] = count
        release_credit.append(env.credits)

    env.shot_policy = at_shot
    env.run()
    await env.cycles(2)
    env.send(entries)
    await env.drain(60000)
    faults, model = check_run(env, entries, "shots")
    shots = sum(1 for kind, _ in entries if kind == KIND_SHOT)
    if len(env.rebase_times) != shots:
        faults.append(f"{len(env.rebase_times)} shot boundaries released, expected {shots}")
    faults += compare_rebase(env, model, (env.run_timebase + REBASE_SAMPLES) & ((1 << 48) - 1), "shots")
    windows = sum(1 for event in model.events() if event.type == EV_WINDOW and event.win_credit)
    if env.credit_takes != windows:
        faults.append(f"{env.credit_takes} credits taken, expected {windows}")
    assert not faults, "\n".join(faults)
    assert env.record_drops > 0, "no window ran without a credit"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rebase_register(dut):
    """REBASE follows RUN and every shot boundary, whether the boundary moves the cursor or not."""
    # The first boundary finds the cursor far ahead. The second is held for
    # lack of credits until the timebase has passed the cursor, so it moves it.
    # The third follows at once and leaves the cursor where the second put it.
    op = asm.operation(X90, mask=0x0003)
    parts = [[(KIND_ADVANCE, 2000), (KIND_OP, op), (KIND_SHOT, 0)],
             [(KIND_ADVANCE, 8), (KIND_OP, op), (KIND_SHOT, 0)],
             [(KIND_ADVANCE, 400), (KIND_OP, op), (KIND_SHOT, 0)]]
    entries = [entry for part in parts for entry in part]
    env = IssueEnv(dut, make_table(), seed=17, valid_prob=1.0, ready_prob=1.0, credits=4, reserve=4)
    await env.start()
    env.run()
    await env.cycles(2)
    env.send(parts[0])
    await env.drain()
    env.credits = 0
    env.send(parts[1])
    await env.cycles(800)
    assert len(env.rebase_times) == 1, "the second boundary left without credits"
    env.credits = 4
    await env.drain()
    env.send(parts[2])
    await env.drain()
    faults, model = check_run(env, entries, "rebase")
    faults += compare_rebase(env, model, (env.run_timebase + REBASE_SAMPLES) & ((1 << 48) - 1), "rebase")
    moved = [after != before for before, after in model.boundary_cursors]
    if moved != [False, True, False]:
        faults.append(f"boundaries moved the cursor as {moved}, the case needs [False, True, False]")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rebase_across_run(dut):
    """A RUN while a boundary of the previous program is held for credits and more of its entries wait."""
    # The first boundary is held with an operation and a second boundary
    # behind it in the FIFO. The RUN comes while they wait, and the new
    # program's own entries queue up behind them. The old entries must play on
    # the old cursor, and REBASE must show only the new program's boundary.
    old_op = asm.operation(X90, mask=0x0003)
    new_op = asm.operation(X90, mask=0x0030)
    old_entries = [(KIND_ADVANCE, 100), (KIND_OP, old_op), (KIND_SHOT, 0),
                   (KIND_ADVANCE, 40), (KIND_OP, old_op), (KIND_SHOT, 0)]
    new_entries = [(KIND_ADVANCE, 24), (KIND_OP, new_op), (KIND_SHOT, 0),
                   (KIND_ADVANCE, 8), (KIND_OP, new_op)]
    env = IssueEnv(dut, make_table(), seed=23, valid_prob=1.0, ready_prob=1.0, credits=0, reserve=4)
    await env.start()
    env.run()
    await env.cycles(2)
    old_start = env.cursor_start
    env.send(old_entries)
    await env.cycles(200)
    assert int(dut.issue_at_shot.value), "the first boundary was not held"
    assert not env.rebase_times, "a boundary left without credits"

    env.cursor_start = None
    env._run_seen = False
    env.run()
    await env.cycles(2)
    new_start = env.cursor_start
    env.send(new_entries)
    await env.cycles(200)
    old_writes = len(env.writes)
    held_rebase = int(dut.rebase.value)

    env.credits = 4
    await env.drain()
    faults = []
    if held_rebase != new_start:
        faults.append(f"REBASE {held_rebase:#x} while the old boundary was held, expected {new_start:#x}")
    if len(env.rebase_times) != 3:
        faults.append(f"{len(env.rebase_times)} boundaries left, expected 3")
    old_model = model_issue(env, old_entries, old_start)
    new_model = model_issue(env, new_entries, new_start, first_shot=2)
    old_steps = [step for step in old_model.steps if step.events]
    if old_writes != 2:
        faults.append(f"{old_writes} steps written while the boundary was held, expected 2")

    class Both:
        steps = old_model.steps + new_model.steps

    faults += compare_steps(env, Both, "across RUN")
    faults += compare_rebase(env, new_model, new_start, "across RUN")
    if len(old_steps) != 4:
        faults.append(f"the old entries gave {len(old_steps)} steps, the case needs 4")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commit_at_shot(dut):
    """A pending commit holds issue at the boundary until the copy is done."""
    gen = EntryGen(13, [X90, MEAS, H], shot_prob=0.5)
    entries = gen.stream(60)
    rng = random.Random(131)
    env = IssueEnv(dut, make_table(), seed=13, ready_prob=0.9)
    await env.start()
    state = {"phase": "idle", "count": 0, "commits": 0, "held": 0}

    def commit(env):
        phase = state["phase"]
        if phase == "idle" and rng.random() < 0.02:
            env.commit_pending = 1
            state["phase"] = "pending"
        elif phase == "pending" and env.at_shot:
            state["held"] += 1
            if rng.random() < 0.2:
                env.copy_busy = 1
                state["count"] = rng.randrange(3, 40)
                state["phase"] = "copy"
        elif phase == "copy":
            state["count"] -= 1
            if state["count"] == 0:
                env.copy_busy = 0
                env.commit_pending = 0
                state["commits"] += 1
                state["phase"] = "idle"

    env.cycle_hook = commit
    env.run()
    await env.cycles(2)
    env.send(entries)
    await env.drain(60000)
    faults, _ = check_run(env, entries, "commits")
    assert not faults, "\n".join(faults)
    assert state["commits"] >= 3, f"only {state['commits']} commits ran"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def copy_while_idle(dut):
    """Entries that arrive during a copy wait for it; nothing is looked up meanwhile."""
    gen = EntryGen(15, [X90, MEAS, H, ALL])
    entries = gen.stream(40)
    env = IssueEnv(dut, make_table(), seed=15, ready_prob=1.0)
    await env.start()
    env.run()
    await env.cycles(2)
    env.copy_busy = 1
    env.send(entries)
    await env.cycles(300)
    if env.writes or env.reads:
        raise AssertionError("issue expanded while the copy ran")
    env.copy_busy = 0
    await env.drain()
    faults, _ = check_run(env, entries, "copy")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def window_length_floor(dut):
    """A window shorter than 32 samples is written with a length field of 31."""
    entries = [(KIND_ADVANCE, 100), (KIND_OP, asm.operation(SHORT_ACQ, mask=0x8001))]
    env = await run_stream(dut, entries, seed=17)
    assert len(env.writes) == 1, f"{len(env.writes)} steps written"
    _, step = env.writes[0]
    assert sorted(step) == [22, 23]
    start = env.cursor_start
    for lane in (22, 23):
        event = QueueEvent.decode(lane, step[lane])
        # From the specification: ACQ_LEN below 31 runs as 31, at T + ACQ_DELAY
        assert event.type == EV_WINDOW and event.win_len == 31 and event.win_wstart == 9
        assert event.time == start + 100 + 4, f"window time {event.time}"
        assert event.tones == (1 if lane == 22 else 0x80)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def layer_rate(dut):
    """Random single-qubit layers (a mask write and four masked operations) every 6 cycles."""
    rng = random.Random(19)
    entries = []
    layers = 200
    for _ in range(layers):
        masks = partition(rng, 4)
        register = rng.randrange(8)
        entries.append((KIND_MASK, (register << 16) | masks[0]))
        entries.append((KIND_ADVANCE, 26))
        codes = [Z90, Z180, Z270]
        rng.shuffle(codes)
        entries.append((KIND_OP, asm.operation(codes[0], mask_register=register)))
        entries.append((KIND_OP, asm.operation(codes[1], mask=masks[1])))
        entries.append((KIND_OP, asm.operation(codes[2], mask=masks[2])))
        entries.append((KIND_OP, asm.operation(X90, mask=masks[3])))
    env = IssueEnv(dut, make_table(), seed=19, valid_prob=1.0, ready_prob=1.0)
    await env.start()
    env.run()
    await env.cycles(2)
    env.send(entries)
    await env.drain()
    faults, model = check_run(env, entries, "rate")
    assert not faults, "\n".join(faults)
    assert len(env.writes) == 4 * layers, f"{len(env.writes)} steps for {layers} layers of four operations"
    # Sustained rate, away from the start, between the first steps of layers
    starts = [cycle for index, (cycle, _) in enumerate(env.writes) if index % 4 == 0]
    per_layer = (starts[-10] - starts[10]) / (layers - 20)
    dut._log.info("layer rate: %.2f cycles per layer (%d cycles for the whole stream of %d layers)",
                  per_layer, env.writes[-1][0] - env.writes[0][0], layers)
    assert per_layer <= 6.0, f"{per_layer:.2f} cycles per layer, target 6"


async def reset_under_traffic(dut, signal):
    gen = EntryGen(21, [X90, MEAS, H, ALL], shot_prob=0.1)
    entries = gen.stream(60)
    env = IssueEnv(dut, make_table(), seed=21, ready_prob=0.5)
    await env.start()
    env.run()
    await env.cycles(2)
    env.send(entries)
    await env.cycles(150)
    assert env.writes, "nothing written before the reset"
    rebase_before = int(dut.rebase.value)
    start_before = int(dut.cursor_start.value)
    dut.core_rst_n.value = 0
    if signal == "rst_n":
        dut.rst_n.value = 0
    await env.cycles(3)
    dut.core_rst_n.value = 1
    dut.rst_n.value = 1
    env.restart()
    # CURSOR_START and REBASE are kept through a core reset and cleared by rst_n
    for name, before in (("cursor_start", start_before), ("rebase", rebase_before)):
        after = int(getattr(dut, name).value)
        expected = 0 if signal == "rst_n" else before
        assert after == expected, f"{name} {after:#x} after the {signal} reset, expected {expected:#x}"
    assert int(dut.issue_idle.value) and int(dut.s_qi_ready.value), "issue not idle after the reset"
    assert env.issued_counts() == [0] * 16, "issued counts survived the reset"
    # Mask register 0 is clear again, so this operation makes nothing; the rest is compared
    after = [(KIND_ADVANCE, 5), (KIND_OP, asm.operation(X90, mask_register=0)),
             (KIND_ADVANCE, 5), (KIND_OP, asm.operation(MEAS, mask=0x0101))]
    env.valid_prob = 1.0
    env.run()
    env.send(after)
    await env.drain()
    faults, model = check_run(env, after, f"after {signal}")
    faults += compare_rebase(env, model, (env.run_timebase + REBASE_SAMPLES) & ((1 << 48) - 1),
                             f"after {signal}")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_under_traffic(dut):
    """A core reset clears masks, counts and the FIFO; the FIFO takes an entry right after."""
    await reset_under_traffic(dut, "core_rst_n")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def block_reset_under_traffic(dut):
    """The same with rst_n."""
    await reset_under_traffic(dut, "rst_n")


def marker_times(env):
    return [entry >> 80 for _, step in env.writes for lane, entry in sorted(step.items())
            if lane == 22 and (entry >> 78) & 3 == 3]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shot_boundary_across_wrap(dut):
    """A boundary takes the later of the cursor and the timebase plus 192 modulo 2^48.

    In the first run the cursor is advanced past 2^48 while the target is
    still below it, so the boundary leaves the cursor alone. In the second the
    boundary is held until the target has wrapped, with the cursor still below
    2^48, so the boundary moves the cursor to the target.
    """
    wrap = 1 << 48
    env = IssueEnv(dut, make_table(), seed=31, valid_prob=1.0, ready_prob=1.0, credits=4, reserve=4,
                   timebase=wrap - 4 * 1000)
    await env.start()
    env.run()
    await env.cycles(2)
    first_start = env.cursor_start
    env.send([(KIND_ADVANCE, 4000), (KIND_SHOT, 0)])
    await env.drain()
    first_cursor = (first_start + 4000) & TIME_MASK
    first_target = (env.rebase_times[0] + REBASE_SAMPLES) & TIME_MASK
    first_rebase = int(dut.rebase.value)

    env.cursor_start = None
    env._run_seen = False
    env.credits = 0
    env.run()
    await env.cycles(2)
    second_start = env.cursor_start
    env.send([(KIND_ADVANCE, 8), (KIND_SHOT, 0)])
    await env.cycles(1100)
    assert len(env.rebase_times) == 1, "the second boundary left without credits"
    env.credits = 4
    await env.drain()
    second_cursor = (second_start + 8) & TIME_MASK
    second_target = (env.rebase_times[1] + REBASE_SAMPLES) & TIME_MASK
    second_rebase = int(dut.rebase.value)
    env.send([(KIND_ADVANCE, 8), (KIND_SHOT, 0)])
    await env.drain()

    # The case needs the two times on either side of the wrap
    assert first_cursor < first_target and not earlier(first_cursor, first_target)
    assert second_cursor > second_target and earlier(second_cursor, second_target)
    faults = []
    if first_rebase != (1 << 48 | first_cursor):
        faults.append(f"REBASE {first_rebase:#x} after the first boundary, expected count 1, cursor {first_cursor:#x}")
    if second_rebase != (1 << 48 | second_target):
        faults.append(f"REBASE {second_rebase:#x} after the second boundary, expected count 1, "
                      f"cursor {second_target:#x}")
    expected = [first_cursor, second_cursor, (second_target + 8) & TIME_MASK]
    if marker_times(env) != expected:
        faults.append(f"marker times {[hex(time) for time in marker_times(env)]}, "
                      f"expected {[hex(time) for time in expected]}")
    assert not faults, "\n".join(faults)


# Long idles
# The testbench drives the timebase and moves it over an idle in jumps, as
# move_timebase does. Expected cursors come from the specification's pull,
# worked out over the timebase of every cycle the testbench drove.
HALF_RANGE = 1 << 47
HIGH_LSB = 32
LOW_MASK = (1 << HIGH_LSB) - 1


def cursor_age(now, cursor):
    """Bits 47:32 of the timebase less those of the cursor, modulo 2^16."""
    return ((now >> HIGH_LSB) - (cursor >> HIGH_LSB)) & 0xFFFF


def pulled(cursor, timebases):
    """The cursor after cycles with these timebases in which it takes no wait and meets no boundary.

    In every cycle in which the timebase's bits 47:32 run 3 to 2^15 - 1
    ahead of the cursor's, the cursor takes the timebase's bits minus 2 and
    keeps its low 32 bits.
    """
    for now in timebases:
        if 3 <= cursor_age(now, cursor) < 1 << 15:
            cursor = (((now >> HIGH_LSB) - 2) & 0xFFFF) << HIGH_LSB | cursor & LOW_MASK
    return cursor


async def idle_to(env, target):
    """Move the timebase to ``target``; returns the timebases driven on the way."""
    mark = len(env.timebase_log)
    await env.move_timebase(target)
    return env.timebase_log[mark:]


def model_parts(env, start, parts, first_shot=0):
    """The model's run of ``parts`` from the RUN cursor ``start``.

    Each part is (idle, entries). The cursor is pulled over the timebases of
    the idle before the part's entries, and a shot boundary moves it to the
    later of it and the timebase + 192 of the cycle in which the testbench
    saw issue leave the boundary. Every part must run within one epoch of
    2^32 samples, so that no pull is due while its entries are taken.
    ``first_shot`` is the number of boundaries left before these parts.
    """
    rebases = list(env.rebase_times[first_shot:])
    cursors = []

    def hook(issue, boundary):
        before = issue.cursor
        index = len(issue.shots) - 1
        if index < len(rebases):
            issue.cursor = later_time(issue.cursor, (rebases[index] + REBASE_SAMPLES) & TIME_MASK)
        cursors.append((before, issue.cursor))

    model = Issue(env.table, cursor=start, credits=env.initial_credits, shot_hook=hook)
    for idle, entries in parts:
        model.cursor = pulled(model.cursor, idle)
        model.expand([FifoEntry(kind, data, 0, 0) for kind, data in entries])
    model.boundary_cursors = cursors
    return model


async def run_part(env, entries):
    """Send ``entries`` and wait for issue to take them, all within one epoch of the timebase."""
    mark = len(env.timebase_log)
    env.send(entries)
    await env.drain()
    epochs = {now >> HIGH_LSB for now in env.timebase_log[mark:]}
    assert len(epochs) == 1, "the timebase's bits 47:32 stepped while a part ran"


def lag_faults(env, label):
    """The last step's events must lie more than 2^32 and less than 2^34 samples behind its timebase."""
    cycle, step = env.writes[-1]
    now = env.timebase_log[cycle]
    faults = []
    for lane, value in sorted(step.items()):
        time = QueueEvent.decode(lane, value).time
        lag = (now - time) & TIME_MASK
        if not (1 << HIGH_LSB) < lag < (1 << (HIGH_LSB + 2)):
            faults.append(f"{label} lane {lane}: event at {time:#x} with the timebase at {now:#x}")
    return faults


async def first_shot(dut, base, seed):
    """RUN with the timebase at base + 0x14 and a boundary left with it at base + 0x3C.

    Credits are short until the cycle before, so the boundary waits for it.
    """
    env = IssueEnv(dut, make_table(), seed=seed, valid_prob=1.0, ready_prob=1.0, credits=0, reserve=4,
                   timebase=(base + 0x10) & TIME_MASK)
    await env.start()
    leave = (base + 0x3C) & TIME_MASK

    def credits_for_the_shot(env):
        if env.timebase == (leave - 4) & TIME_MASK:
            env.credits = 4

    env.cycle_hook = credits_for_the_shot
    env.run()
    await env.cycles(2)
    env.send([(KIND_SHOT, 0)])
    await env.drain()
    env.cycle_hook = None
    assert env.run_timebase == (base + 0x14) & TIME_MASK, f"RUN with the timebase at {env.run_timebase:#x}"
    assert env.rebase_times == [leave], f"boundary left with the timebase at {env.rebase_times}"
    return env


async def shot_after_long_idle(dut, base, target, after_idle, seed):
    """The issue's shot boundary case from ``base``: an idle to ``target``, then a QSHOT.

    ``after_idle`` entries come before the QSHOT, and a wait and an X90 on
    qubit 0 after it. The QSHOT's markers carry the pulled cursor, the
    boundary must move the cursor to the timebase + 192 of its cycle, and the
    X90 must follow the new cursor. Returns a list of faults.
    """
    env = await first_shot(dut, base, seed)
    start = (base + 0xD4) & TIME_MASK
    cursor = (base + 0xFC) & TIME_MASK
    faults = []
    if env.cursor_start != start:
        faults.append(f"CURSOR_START {env.cursor_start:#x}, expected {start:#x}")
    idle = await idle_to(env, target)
    after = [(KIND_ADVANCE, 100), (KIND_OP, asm.operation(X90, mask=0x0001))]
    part = after_idle + [(KIND_SHOT, 0)] + after
    await run_part(env, part)
    assert len(env.rebase_times) == 2, f"{len(env.rebase_times)} boundaries left, expected 2"
    leave = env.rebase_times[1]
    assert 0 <= (leave - target) % (1 << 48) < 4 * 50, f"second boundary left at {leave:#x}"
    moved = (leave + REBASE_SAMPLES) & TIME_MASK

    # The case needs a cursor that, left where it was, the order modulo 2^48
    # would put ahead of the new one
    waits = sum(data for kind, data in after_idle if kind == KIND_ADVANCE)
    assert (moved - (cursor + waits)) % (1 << 48) > HALF_RANGE
    marker = (pulled(cursor, idle) + waits) & TIME_MASK
    if marker_times(env) != [start, marker]:
        faults.append(f"marker times {[hex(time) for time in marker_times(env)]}, "
                      f"expected {[hex(start), hex(marker)]}")
    expected = [(0, start), (1, cursor), (2, moved)]
    if rebase_tail(env, start) != expected:
        faults.append(f"REBASE (count, cursor) {[(count, hex(value)) for count, value in rebase_tail(env, start)]}, "
                      f"expected {[(count, hex(value)) for count, value in expected]}")

    model = model_parts(env, start, [([], [(KIND_SHOT, 0)]), (idle, part)])
    faults += compare_steps(env, model, "after the idle")
    return faults


def rebase_tail(env, cursor_start):
    """(count, cursor) values of REBASE from the RUN on."""
    seen = [(value >> 48, value & TIME_MASK) for _, value in env.rebase_seen]
    starts = [index for index, entry in enumerate(seen) if entry == (0, cursor_start)]
    assert starts, f"REBASE never showed the RUN cursor {cursor_start:#x}"
    return seen[starts[-1]:]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shot_boundary_after_long_idle(dut):
    """A QSHOT after 2^47 + 4,096 samples with no quantum instruction moves the cursor up to the timebase.

    RUN at 0x14 gives CURSOR_START 0xD4, and a QSHOT left at 0x3C moves the
    cursor to 0xFC. The next QSHOT, near 0x8000_0000_1080, must move it to the
    timebase + 192 of its cycle.
    """
    faults = await shot_after_long_idle(dut, 0, 0x3C + HALF_RANGE + 4096, [], seed=41)
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shot_boundary_after_long_idle_and_wait(dut):
    """The same with a QWAIT of 4,000 samples between the idle and the QSHOT."""
    faults = await shot_after_long_idle(dut, 0, 0x3C + HALF_RANGE + 4096, [(KIND_ADVANCE, 4000)], seed=43)
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shot_boundary_after_long_idle_across_wrap(dut):
    """The same with an idle that spans the wrap, from a quarter of the range below 2^48."""
    base = (1 << 48) - (1 << 46)
    target = (base + 0x3C + HALF_RANGE + 4096) & TIME_MASK
    faults = await shot_after_long_idle(dut, base, target, [], seed=47)
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shot_boundary_after_idle_of_almost_a_wrap(dut):
    """The same with an idle about 2.6 seconds short of a full wrap of the timebase.

    Left where it was, the cursor would lie about 0xE000_0000 samples ahead
    of the timebase + 192 modulo 2^48, so the boundary would keep it.
    """
    faults = await shot_after_long_idle(dut, 0xF000_0000, 0x1000_0000, [], seed=59)
    assert not faults, "\n".join(faults)


async def op_after_long_idle(dut, base, target, seed):
    """RUN, a wait and an X90, an idle to ``target``, then another wait and X90, with no QSHOT.

    The second X90 must be placed at the pulled cursor, late and never ahead
    of the timebase. Returns a list of faults.
    """
    env = IssueEnv(dut, make_table(), seed=seed, valid_prob=1.0, ready_prob=1.0,
                   timebase=(base + 0x10) & TIME_MASK)
    await env.start()
    env.run()
    await env.cycles(2)
    start = (base + 0xD4) & TIME_MASK
    faults = []
    if env.cursor_start != start:
        faults.append(f"CURSOR_START {env.cursor_start:#x}, expected {start:#x}")
    part = [(KIND_ADVANCE, 100), (KIND_OP, asm.operation(X90, mask=0x0001))]
    await run_part(env, part)
    idle = await idle_to(env, target)
    await run_part(env, part)

    # The case needs a cursor that, left where it was, would lie ahead of the
    # timebase in the order modulo 2^48
    now = env.timebase_log[env.writes[-1][0]]
    assert not earlier(start + 200, now)
    model = model_parts(env, start, [([], part), (idle, part)])
    faults += compare_steps(env, model, "after the idle")
    faults += lag_faults(env, "after the idle")
    return faults


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cursor_pulled_after_long_idle(dut):
    """An operation after 2^47 + 4,096 samples with no quantum instruction is placed at the pulled cursor."""
    faults = await op_after_long_idle(dut, 0, 0x3C + HALF_RANGE + 4096, seed=61)
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cursor_pulled_across_wrap(dut):
    """The same with an idle that spans the wrap, from a quarter of the range below 2^48."""
    base = (1 << 48) - (1 << 46)
    faults = await op_after_long_idle(dut, base, (base + 0x3C + HALF_RANGE + 4096) & TIME_MASK, seed=67)
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cursor_pull_meets_a_wait(dut):
    """A wait taken in the cycle in which issue pulls the cursor up adds on top of the pull.

    The cursor is pulled once with the timebase just below 2^34. Then a
    stream of 40 waits, one a cycle, runs while the timebase crosses 2^34, so
    that one of them meets the next pull. An X90 after them must lie at the
    pulled cursor plus every wait.
    """
    env = IssueEnv(dut, make_table(), seed=71, valid_prob=1.0, ready_prob=1.0)
    await env.start()
    env.run()
    await env.cycles(2)
    start = (env.run_timebase + REBASE_SAMPLES) & TIME_MASK
    op = asm.operation(X90, mask=0x0001)
    first = [(KIND_ADVANCE, 100), (KIND_OP, op)]
    await run_part(env, first)

    crossing = 1 << 34
    idle = await idle_to(env, crossing - 4 * 24)
    cursor = pulled(start + 100, idle)
    assert cursor_age(crossing, cursor) == 3, "the case needs a pull at the crossing"
    waits = [(KIND_ADVANCE, 1 + index) for index in range(40)]

    # Cycles in which issue takes a wait while the rule has a pull due
    meetings = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cursor_now = int(dut.cursor_reg.value)
            if int(dut.advance_go.value) and 3 <= cursor_age(env.timebase, cursor_now) < 1 << 15:
                meetings.append(env.cycle)

    watcher = cocotb.start_soon(watch())
    env.send(waits + [(KIND_OP, op)])
    await env.drain()
    watcher.cancel()
    assert meetings, "no wait was taken in the cycle of a pull"
    dut._log.info(f"waits taken with a pull due in cycles {meetings}")

    # The pull sets bits 47:32 alone and no wait carries into them, so the
    # X90 lies at the crossing's pull of the cursor plus every wait
    last = pulled(cursor, [crossing])
    assert (last & LOW_MASK) + sum(data for _, data in waits) <= LOW_MASK
    model = model_parts(env, start, [([], first), (idle + [crossing], waits + [(KIND_OP, op)])])
    faults = []
    if env.cursor_start != start:
        faults.append(f"CURSOR_START {env.cursor_start:#x}, expected {start:#x}")
    faults += compare_steps(env, model, "pull with a wait")
    faults += lag_faults(env, "pull with a wait")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shot_boundary_near_the_distance(dut):
    """Cursors near the distance at which issue pulls them up.

    A cursor that the timebase passed by a little under 2^32 samples, with
    the timebase's bits 47:32 one ahead of its own, is not pulled and is
    behind, so the boundary moves it. One 2^33 samples or more
    ahead of the timebase stays, and so does it once the timebase has come up
    to 2^32 samples short of it. With the timebase's bits 47:32 two ahead of
    the cursor's, the cursor is not pulled, and with them three ahead it is.
    Either is behind, so the boundary moves it. A cursor 2^47 - 2^33 samples
    behind, pulled on the way, is moved too. The QSHOT's markers carry the
    cursor as it was pulled or not.
    """
    env = await first_shot(dut, 0, seed=53)
    op = asm.operation(X90, mask=0x0001)
    parts = [([], [(KIND_SHOT, 0)])]

    async def boundary(entries, timebase=None):
        """Entries, a QSHOT, a wait of 100 and an X90, from ``timebase`` if given."""
        idle = [] if timebase is None else await idle_to(env, timebase)
        part = entries + [(KIND_SHOT, 0), (KIND_ADVANCE, 100), (KIND_OP, op)]
        await run_part(env, part)
        parts.append((idle, part))
        return idle

    # Passed by a little under 2^32 samples, with bits 47:32 one ahead
    cursor = 0xFC
    idle = await boundary([], 1 << 32)
    assert cursor_age(idle[-1], cursor) == 1 and pulled(cursor, idle) == cursor
    cursor = env.rebase_times[-1] + REBASE_SAMPLES + 100

    # Ahead by 2^33 samples and more, with the timebase where it is and then
    # 2^32 samples short of it
    wait = (1 << 32) - 1
    await boundary([(KIND_ADVANCE, wait)] * 3)
    cursor += 3 * wait
    assert cursor_age(env.timebase, cursor) >= 1 << 15
    idle = await boundary([], cursor - (1 << 32))
    assert pulled(cursor, idle) == cursor
    cursor += 200

    # Bits 47:32 two ahead, then three ahead
    idle = await boundary([], (((cursor >> HIGH_LSB) + 2) << HIGH_LSB) + 0x1000)
    assert cursor_age(idle[-1], cursor) == 2 and pulled(cursor, idle) == cursor
    cursor = env.rebase_times[-1] + REBASE_SAMPLES + 100
    idle = await boundary([], (((cursor >> HIGH_LSB) + 3) << HIGH_LSB) + 0x1000)
    assert cursor_age(idle[-1], cursor) == 3 and pulled(cursor, idle) == cursor + (1 << HIGH_LSB)
    cursor = env.rebase_times[-1] + REBASE_SAMPLES + 100

    # Just inside 2^47 behind, pulled on the way
    idle = await boundary([], cursor + HALF_RANGE - (1 << 33))
    assert pulled(cursor, idle) != cursor

    model = model_parts(env, 0xD4, parts)
    faults = compare_steps(env, model, "near the distance")
    faults += compare_rebase(env, model, 0xD4, "near the distance")
    moved = [after != before for before, after in model.boundary_cursors]
    want = [True, True, False, False, True, True, True]
    if moved != want:
        faults.append(f"boundaries moved the cursor as {moved}, expected {want}")
    assert not faults, "\n".join(faults)


# Held RUN
# A RUN waits behind the running program's boundary while that waits for
# record credits, and the new program's entries wait in the FIFO. Once the
# boundary leaves, issue loads CURSOR_START, in the pulled form if it was left
# far behind during the hold.
def held_start(start, timebases):
    """The cursor a held RUN loads after a hold over ``timebases``, the last being the load cycle's."""
    if any(2 <= cursor_age(now, start) < 1 << 15 for now in timebases):
        return (((timebases[-1] >> HIGH_LSB) - 2) & 0xFFFF) << HIGH_LSB | start & LOW_MASK
    return start


async def held_run(env, old_cursor, distance, label):
    """A RUN held behind an old boundary while the timebase moves to CURSOR_START + ``distance``.

    The running program, at ``old_cursor``, leaves a QSHOT waiting for record
    credits. The RUN comes, the new program's bundle of an X90 on qubit 0
    with no wait and its QSHOT wait behind it, and the timebase moves on.
    Then credits are freed. Returns the faults, the age of CURSOR_START when
    the old boundary left, and the cursor after the new QSHOT.
    """
    dut = env.dut
    since = len(env.timebase_log)
    env.credits = 0
    env.send([(KIND_SHOT, 0)])
    await env.cycles(20)
    assert int(dut.issue_at_shot.value), f"{label}: the old boundary was not held"

    env.cursor_start = None
    env._run_seen = False
    env.run()
    await env.cycles(2)
    start = (env.run_timebase + REBASE_SAMPLES) & TIME_MASK
    faults = []
    if env.cursor_start != start:
        faults.append(f"{label}: CURSOR_START {env.cursor_start:#x}, expected {start:#x}")
    new_entries = [(KIND_ADVANCE, 0), (KIND_OP, asm.operation(X90, mask=0x0001)), (KIND_SHOT, 0)]
    env.send(new_entries)
    held_writes = len(env.writes)
    await idle_to(env, start + distance)
    if len(env.writes) != held_writes:
        faults.append(f"{label}: the new program wrote a step while the RUN was held")
    if int(dut.rebase.value) != start:
        faults.append(f"{label}: REBASE {int(dut.rebase.value):#x} while the RUN was held, expected {start:#x}")

    # Cursor of every cycle, by timebase
    cursors = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cursors.append((env.timebase, int(dut.cursor_reg.value)))

    watcher = cocotb.start_soon(watch())
    await env.cycles(1)
    first_shot = len(env.rebase_times)
    env.credits = 4
    await env.drain()
    watcher.cancel()
    assert len(env.rebase_times) == first_shot + 2, f"{label}: {len(env.rebase_times) - first_shot} boundaries left"

    log = env.timebase_log
    leave, new_leave = env.rebase_times[first_shot:]
    leave_cycle = log.index(leave)
    assert len({now >> HIGH_LSB for now in log[leave_cycle:]}) == 1, \
        f"{label}: the timebase's bits 47:32 stepped after the old boundary left"

    # The old boundary moves the old cursor, pulled over the hold. The load
    # comes after it, within the same epoch, and the new QSHOT moves the
    # loaded cursor.
    old_moved = later_time(pulled(old_cursor, log[since:leave_cycle]), (leave + REBASE_SAMPLES) & TIME_MASK)
    loaded = held_start(start, log[log.index(env.run_timebase):leave_cycle + 1])
    new_moved = later_time(loaded, (new_leave + REBASE_SAMPLES) & TIME_MASK)
    dut._log.info(f"{label}: CURSOR_START {start:#x}, {cursor_age(leave, start)} epochs behind at the load, "
                  f"expected cursor {loaded:#x}")
    values = []
    for now, cursor in cursors[[now for now, _ in cursors].index(leave) + 1:]:
        if not values or cursor != values[-1]:
            values.append(cursor)
    if values != [old_moved, loaded, new_moved]:
        faults.append(f"{label}: cursor after the old boundary {[hex(value) for value in values]}, "
                      f"expected {[hex(old_moved), hex(loaded), hex(new_moved)]}")

    model = model_parts(env, loaded, [([], new_entries)], first_shot=first_shot + 1)
    faults += compare_steps(SimpleNamespace(writes=env.writes[held_writes:]), model, label)
    for cycle, step in env.writes[held_writes:]:
        for lane, value in sorted(step.items()):
            lag = (log[cycle] - QueueEvent.decode(lane, value).time) & TIME_MASK
            if not (1 << HIGH_LSB) < lag < (1 << (HIGH_LSB + 2)):
                faults.append(f"{label}: lane {lane} event {lag:#x} samples behind the timebase")
    if int(dut.cursor_start.value) != start:
        faults.append(f"{label}: CURSOR_START {int(dut.cursor_start.value):#x} after the load, expected {start:#x}")
    expected = [(0, start), (1, new_moved)]
    if rebase_tail(env, start) != expected:
        faults.append(f"{label}: REBASE (count, cursor) "
                      f"{[(count, hex(value)) for count, value in rebase_tail(env, start)]}, "
                      f"expected {[(count, hex(value)) for count, value in expected]}")
    return faults, cursor_age(leave, start), new_moved


async def held_runs(dut, distances, seed):
    """Held RUNs in turn, each with its CURSOR_START + distance; returns the faults and the ages at the loads."""
    env = IssueEnv(dut, make_table(), seed=seed, valid_prob=1.0, ready_prob=1.0, credits=4, reserve=4)
    await env.start()
    env.run()
    await env.cycles(2)
    cursor = env.cursor_start
    faults = []
    ages = []
    for distance in distances:
        found, age, cursor = await held_run(env, cursor, distance, f"hold of {distance:#x}")
        faults += found
        ages.append(age)
    return faults, ages


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def run_loaded_after_long_hold(dut):
    """A RUN held for 2^47 + 4,096 samples behind an old boundary loads CURSOR_START in its pulled form.

    At the load CURSOR_START is 2^15 epochs behind, which only the hold has
    seen left far behind. The X90 of the new program is late, and its QSHOT
    moves the cursor to the timebase + 192.
    """
    faults, ages = await held_runs(dut, [HALF_RANGE + 4096], seed=73)
    assert ages == [1 << 15], f"CURSOR_START {ages} epochs behind at the load, the case needs 2^15"
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def run_loaded_after_hold_of_epochs(dut):
    """Held RUNs that end with CURSOR_START 3 and 2^15 - 1 epochs behind load it in its pulled form."""
    faults, ages = await held_runs(dut, [(3 << HIGH_LSB) + 4096, (0x7FFF << HIGH_LSB) + 4096], seed=79)
    assert ages == [3, 0x7FFF], f"CURSOR_START {ages} epochs behind at the loads, the case needs [3, 0x7fff]"
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def run_loaded_after_short_hold(dut):
    """Held RUNs that end with CURSOR_START one and two epochs behind load it as it is."""
    faults, ages = await held_runs(dut, [(1 << HIGH_LSB) + 4096, (2 << HIGH_LSB) + 4096], seed=83)
    assert ages == [1, 2], f"CURSOR_START {ages} epochs behind at the loads, the case needs [1, 2]"
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def record_reserve_above_credits(dut):
    """A RECORD_CFG reserve of 33 or 63 acts as 32, so a boundary with every credit free is left at once."""
    op = asm.operation(X90, mask=0x0001)
    part = [(KIND_SHOT, 0), (KIND_ADVANCE, 100), (KIND_OP, op)]
    env = IssueEnv(dut, make_table(), seed=37, valid_prob=1.0, ready_prob=1.0, credits=32, reserve=33)
    await env.start()
    env.run()
    await env.cycles(2)
    env.send(part)
    await env.drain(2000)
    env.reserve = 63
    env.send(part)
    await env.drain(2000)
    faults, _ = check_run(env, part + part, "reserve")
    if len(env.rebase_times) != 2:
        faults.append(f"{len(env.rebase_times)} boundaries left, expected 2")
    assert not faults, "\n".join(faults)


# Honoured SYNCs
# A SYNC is honoured only while the block is drained and the core is not
# running, and it loads the timebase with any 48-bit value. The testbench
# stands for one with jump_timebase, which checks that issue is idle, every
# entry is taken, the queues are empty and no RUN took effect in the judging
# cycle or the one before. A RUN may take effect in the first cycle of the new
# timebase or later. One in the cycle before the jump is left out, because
# DRAINED is low from a RUN's cycle on, so the SYNC would be ignored.
class CursorLog:
    """Timebase, cursor and RUN pulse of every cycle, read just before the rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.entries = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.entries.append((int(dut.timebase.value), int(dut.cursor_reg.value), int(dut.run_pulse.value)))


class CursorFollow:
    """The cursor of every idle cycle against the pull of the specification.

    ``start`` takes the cursor that the model left after a program. ``check``
    then walks the cycles logged since, up to and including a RUN pulse,
    after which the cursor belongs to the next program.
    """

    def __init__(self, log):
        self.log = log
        self.cursor = None
        self.position = 0
        self.faults = []
        self.pulls = 0

    def start(self, cursor):
        self.cursor = cursor
        self.position = len(self.log.entries)

    def check(self, label):
        if self.cursor is None:
            return
        for now, seen, run_pulse in self.log.entries[self.position:]:
            self.position += 1
            if seen != self.cursor:
                self.faults.append(f"{label}: cursor {seen:#x} with the timebase at {now:#x}, "
                                   f"expected {self.cursor:#x}")
                self.cursor = seen
            if run_pulse:
                self.cursor = None
                return
            before = self.cursor
            self.cursor = pulled(self.cursor, [now])
            self.pulls += self.cursor != before


async def play(env, follow, entries, label):
    """A RUN, asked for already, and its program.

    Checks CURSOR_START and the queue writes against the model, and leaves
    ``follow`` at the model's cursor after the program. ``entries`` can be a
    function of CURSOR_START, for a case that needs the waits to land the
    cursor on a chosen time.
    """
    mark = len(env.writes)
    await env.cycles(2)
    follow.check(f"{label}, before the RUN")
    start = (env.run_timebase + REBASE_SAMPLES) & TIME_MASK
    if env.cursor_start != start:
        follow.faults.append(f"{label}: CURSOR_START {env.cursor_start}, expected {start:#x}")
    if callable(entries):
        entries = entries(start)
    env.send(entries)
    await env.drain()
    model = model_parts(env, start, [([], entries)])
    follow.faults += compare_steps(SimpleNamespace(writes=env.writes[mark:]), model, label)
    follow.start(model.cursor)
    return model.cursor


def short_program(rng, bundles=2):
    entries = []
    for _ in range(bundles):
        entries.append((KIND_ADVANCE, rng.randrange(100, 400)))
        entries.append((KIND_OP, asm.operation(rng.choice([X90, H, CZ, Z90]), mask=1 << rng.randrange(16))))
    return entries + [(KIND_HALT, 0)]


async def sync_to(env, follow, target, label, settle=3):
    """Jump the timebase to ``target`` once drained, sit ``settle`` cycles and check the cursor."""
    await env.wait_drained()
    env.jump_timebase(target)
    await env.cycles(settle)
    follow.check(label)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cursor_pulled_after_syncs_move_the_timebase_back(dut):
    """Two SYNCs move the timebase back, and issue pulls the cursor in the first cycle of the second.

    A program from EPOCH 0xD670_0000_0000 leaves the cursor at
    0xD670_0000_02BA. A SYNC to 0x9000_0000_0000 puts the timebase's bits
    47:32 0xB990 ahead of the cursor's, so nothing is pulled. A SYNC to
    0x1D70_0000_0000 puts them 0x4700 ahead, so the cursor becomes
    0x1D6E_0000_02BA. A RUN then plays its program as queued.
    """
    epoch = 0xD670_0000_0000
    left = epoch + 0x2BA
    first_wait = 300
    env = IssueEnv(dut, make_table(), seed=89, valid_prob=1.0, ready_prob=1.0, timebase=epoch)
    await env.start()
    log = CursorLog(dut)
    follow = CursorFollow(log)
    env.run()
    cursor = await play(env, follow, lambda start: [
        (KIND_ADVANCE, first_wait), (KIND_OP, asm.operation(X90, mask=0x0001)),
        (KIND_ADVANCE, left - start - first_wait), (KIND_OP, asm.operation(X90, mask=0x0010)),
        (KIND_HALT, 0)], "first program")
    assert cursor == left, f"the first program left the model's cursor at {cursor:#x}"

    mark = len(log.entries)
    await sync_to(env, follow, 0x9000_0000_0000, "SYNC to 0x9000_0000_0000")
    await sync_to(env, follow, 0x1D70_0000_0000, "SYNC to 0x1D70_0000_0000")
    seen = log.entries[mark:]
    first = [now for now, _, _ in seen].index(0x1D70_0000_0000)
    cursors = [cursor for _, cursor, _ in seen[first:first + 2]]
    if cursors != [left, 0x1D6E_0000_02BA]:
        follow.faults.append(f"cursor {[hex(value) for value in cursors]} in the first two cycles of the "
                             f"second SYNC, expected {[hex(left), '0x1d6e000002ba']}")

    env.run()
    await play(env, follow, short_program(random.Random(89)), "program after the SYNCs")
    await env.cycles(4)
    follow.check("after the last program")
    assert not follow.faults, "\n".join(follow.faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_syncs(dut):
    """SYNCs to random 48-bit times and to chosen distances from the cursor, with RUNs among them.

    After every jump the cursor of each cycle must follow the pull of the
    specification, and every program must play at its CURSOR_START.
    """
    rng = random.Random(97)
    env = IssueEnv(dut, make_table(), seed=97, ready_prob=0.9)
    await env.start()
    log = CursorLog(dut)
    follow = CursorFollow(log)
    env.run()
    await play(env, follow, short_program(rng), "first program")

    async def jump(target, label):
        await sync_to(env, follow, target & TIME_MASK, label, settle=rng.randrange(2, 7))

    # Random times, with a RUN after every eighth
    for index in range(40):
        await jump(rng.getrandbits(46) << 2, f"random SYNC {index}")
        if index % 8 == 7:
            env.run()
            await play(env, follow, short_program(rng), f"program after random SYNC {index}")

    def edge(ahead, low, want_pull, label):
        """A target whose bits 47:32 run ``ahead`` of the cursor's, with low 32 bits ``low``."""
        cursor = follow.cursor
        target = (((cursor >> HIGH_LSB) + ahead) & 0xFFFF) << HIGH_LSB | low
        assert (pulled(cursor, [target]) != cursor) == want_pull, f"{label}: the case needs another cursor"
        return target, (target - cursor) & TIME_MASK

    # Bits 47:32 run 2, 3, 2^15 - 1, 2^15 and 2^15 + 1 ahead
    for ahead in (2, 3, 0x7FFF, 0x8000, 0x8001):
        label = f"SYNC with bits 47:32 {ahead:#x} ahead"
        target, _ = edge(ahead, rng.getrandbits(30) << 2, 3 <= ahead < 0x8000, label)
        await jump(target, label)

    # Just under and just over 2^47 with bits 47:32 0x8000 ahead
    low = follow.cursor & LOW_MASK
    assert 8 <= low < (1 << HIGH_LSB) - 8, "the case needs the cursor's low bits away from the ends"
    target, distance = edge(0x8000, (low & ~3) - 4, False, "just under 2^47")
    assert HALF_RANGE - 8 <= distance < HALF_RANGE
    await jump(target, "SYNC just under 2^47 ahead")
    target, distance = edge(0x8000, (low | 3) + 1, False, "just over 2^47")
    assert HALF_RANGE < distance <= HALF_RANGE + 4
    await jump(target, "SYNC just over 2^47 ahead")

    # A RUN in the first cycle of a timebase with low bits zero leaves the
    # cursor's low bits small, so bits 2^15 - 1 ahead come just under 2^47
    await env.wait_drained()
    env.jump_timebase(rng.getrandbits(16) << HIGH_LSB)
    env.run()
    await play(env, follow, short_program(rng), "program with the RUN in the jump cycle")
    pulse = [index for index, (_, _, run_pulse) in enumerate(log.entries) if run_pulse][-1]
    assert log.entries[pulse][0] & LOW_MASK == 0, "the RUN did not land in the jump cycle"
    target, distance = edge(0x7FFF, LOW_MASK & ~3, True, "just under 2^47 with 2^15 - 1")
    assert HALF_RANGE - 4096 <= distance < HALF_RANGE
    await jump(target, "SYNC just under 2^47 ahead, bits 2^15 - 1 ahead")

    # A RUN in the cycle after a jump to just below an epoch leaves them
    # large, so bits 2^15 + 1 ahead come just over 2^47
    await env.wait_drained()
    env.jump_timebase(rng.getrandbits(16) << HIGH_LSB | 0xFFFF_E000)
    await env.cycles(1)
    env.run()
    await play(env, follow, short_program(rng), "program with the RUN after the jump cycle")
    pulse = [index for index, (_, _, run_pulse) in enumerate(log.entries) if run_pulse][-1]
    assert log.entries[pulse - 1][0] & LOW_MASK == 0xFFFF_E000, "the RUN did not land in the cycle after the jump"
    target, distance = edge(0x8001, 0, False, "just over 2^47 with 2^15 + 1")
    assert HALF_RANGE < distance <= HALF_RANGE + (1 << 13)
    await jump(target, "SYNC just over 2^47 ahead, bits 2^15 + 1 ahead")

    env.run()
    await play(env, follow, short_program(rng), "last program")
    await env.cycles(4)
    follow.check("after the last program")
    dut._log.info(f"{follow.pulls} pulls over {len(log.entries)} cycles")
    assert not follow.faults, "\n".join(follow.faults)
    assert follow.pulls >= 10, f"only {follow.pulls} pulls were due"
