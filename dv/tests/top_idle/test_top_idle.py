"""Top-level tests of programs after the block, or a program that polls, has idled for more than 2^47 samples,
and of programs after SYNCs that move the timebase far either way."""

import random

import cocotb
from cocotb.triggers import ClockCycles

import host as hostlib
from idle_bench import (DONE_CYCLES, HALF, JUMP_CYCLES, MEASURED_QUBIT, THIRTY_HOURS, IdleBlock, idle_setup,
                        record_fields)
from test_top_review import EPOCH, TAIL_CYCLES
from rqc_model.issue import TIME_MASK, earlier, high_ahead, left_far_behind, unwrap

WATCHDOG_US = 200
WRAP = 1 << 48

TWO_WINDOWS = """
        QBUNDLE 1, wait 100
          MEAS  0x0008
        QBUNDLE 1, wait 300
          MEAS  0x0008
        HALT
"""
FOUR_WINDOWS = "\n".join(["QBUNDLE 1, wait 300\n  MEAS 0x0008"] * 4 + ["HALT"])
TWO_PULSES = """
        QBUNDLE 1, wait 100
          PULSE 0x0001
        QBUNDLE 1, wait 4000
          PULSE 0x0001
        HALT
"""
ONE_PULSE = """
        QBUNDLE 1, wait 100
          PULSE 0x0001
        HALT
"""
SHOT_AFTER_POLL = """
        QSHOT
poll:   LW      r1, 0(r0)
        BEQ     r1, r0, poll
        QSHOT
        QBUNDLE 1, wait 40
          PULSE 0x0001
        HALT
"""
# Program address of the QSHOT after the loop
RESUME_PC = 3
MEASURE_AFTER_POLL = """
        QSHOT
poll:   LW      r1, 0(r0)
        BEQ     r1, r0, poll
        QSHOT
        QBUNDLE 1, wait 40
          MEAS  0x0008
        FMR     r2, q3
        SW      r2, 4(r0)
        HALT
"""
PULSES_AND_WINDOWS = """
        QBUNDLE 2, wait 100
          PULSE 0x0001
          MEAS  0x0008
        QBUNDLE 2, wait 300
          PULSE 0x0001
          MEAS  0x0008
        HALT
"""


async def two_runs(block, first_program, later_program, epoch, target):
    """Run one program, idle to ``target`` with no reset or SYNC, and run the other.

    Returns the model's expectations of both runs, the records of each and
    the STATUS and bench cycle that end the second run.
    """
    first_setup = idle_setup(first_program)
    cursor = await block.bring_up_idle(first_setup, epoch)
    await block.wait_done(DONE_CYCLES)
    first_records = await block.records()

    await block.idle(target(block, cursor))
    later_setup = idle_setup(later_program)
    await block.host.load_program(later_setup.program)
    later_cursor = await block.run()
    _, status, last = await block.wait_done(DONE_CYCLES)
    later_records = await block.records()

    model = block.model_with_moves(first_setup)
    first = model.run(cursor)
    block.catch_up(model)
    model.load(later_setup)
    later = model.run(later_cursor, end_cycle=block.bench.timebase_cycle(last))
    for expected in (first, later):
        block.check_model(expected)
    block.check_records("first run", first_records, first.records)
    await block.check_block(later, later_records, later.records, status, last)
    return first, later


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def windows_after_thirty_hours(dut):
    """Qubit 3 is measured, the block stays halted for 30 hours, and qubit 3 is measured four times again.

    The window limit of readout tone 3 and the last time of its acquisition
    queue are 30 hours old, which modulo 2^48 reads as ahead of every new
    window. Each later window must run, with no gap flag, no late flag and
    its state from the ADC samples.
    """
    block = IdleBlock(dut)
    first, later = await two_runs(block, TWO_WINDOWS, FOUR_WINDOWS, EPOCH,
                                  lambda block, cursor: block.now() + THIRTY_HOURS)

    limit = first.records[-1].time + 100 + 16
    if not all(earlier(record.time, limit) for record in later.records):
        block.faults.add("the later windows do not read as earlier than the old limit modulo 2^48")
    block.faults.check("model: later windows (time, tones, late, gap)", record_fields(later.records),
                       [(hex(record.time), 1 << MEASURED_QUBIT, 0, 0) for record in later.records])
    block.faults.check("model: later windows", len(later.records), 4)
    block.faults.check("model: ERR", sorted(later.errors), ["HALT"])
    states = {record.bits for record in first.records + later.records}
    if states != {0, 1 << MEASURED_QUBIT}:
        block.faults.add(f"the model's windows all end in state {states}, so the states prove little")
    block.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pulse_after_half_the_range(dut):
    """Two pulses on XY qubit 0, then one about 2^47 + 8,192 samples after the second, on the same queue.

    The queue's last released time is then ahead of the new pulse modulo
    2^48. The new pulse must play at its sample, not late, with no ERR.LATE.
    """
    block = IdleBlock(dut)

    def target(block, cursor):
        # The later pulse comes 292 samples after RUN, which follows the move by about 50 cycles
        return cursor + 4100 + HALF + 8192 - 292 - 200

    first, later = await two_runs(block, TWO_PULSES, ONE_PULSE, EPOCH, target)
    previous = first.pulses[-1].time
    pulses = [(pulse.lane, pulse.tone, pulse.time) for pulse in later.pulses]
    block.faults.check("model: later pulses", [item[:2] for item in pulses], [(0, 0)])
    if pulses:
        apart = pulses[0][2] - previous & TIME_MASK
        block.log.info(f"the later pulse is 2^47 + {apart - HALF} samples after the one before")
        if not HALF < apart < HALF + 16384:
            block.faults.add(f"the later pulse is 0x{apart:x} samples after the one before, not about 2^47 + 8,192")
    block.faults.check("model: late events", sum(first.late_count) + sum(later.late_count), 0)
    block.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shot_boundary_after_a_long_poll(dut):
    """A QSHOT, a classical loop that polls the scratchpad for 2^47 + 4,096 samples, then a QSHOT and a pulse.

    Left alone, the cursor that the first boundary set would then read as
    ahead of the timebase modulo 2^48. The second boundary must move it to
    the timebase + 192 of its cycle, so REBASE shows the new cursor with
    count 2, the pulse 40 samples later plays and the shot closes.
    """
    block = IdleBlock(dut)
    setup = idle_setup(SHOT_AFTER_POLL)
    cursor, stale, write_cycle = await block.poll_then_shot(setup)
    rebase = await block.wait_rebase(2)
    moved = unwrap(rebase & TIME_MASK, block.now())
    if not 4 * block.bench.timebase_cycle(write_cycle) < moved - 192 <= block.now():
        block.faults.add(f"REBASE 0x{rebase & TIME_MASK:x} is not the timebase + 192 of a cycle between the "
                         "scratchpad write and its read")
    if not HALF < (moved - stale & TIME_MASK) < HALF + 65536:
        block.faults.add(f"the new cursor 0x{moved & TIME_MASK:x} is not about 2^47 past the old 0x{stale:x}")
    pulse_cycle = block.bench.bench_cycle((moved + 40) >> 2)
    deadline = block.bench.cycle + DONE_CYCLES
    if pulse_cycle > deadline:
        block.faults.add(f"the pulse after the boundary is due {pulse_cycle - block.bench.cycle} cycles from now")
    while block.bench.cycle < min(pulse_cycle, deadline) + 12 + TAIL_CYCLES:
        await ClockCycles(dut.clk, 16)
    last = block.bench.cycle
    status = await block.host.csr(hostlib.STATUS)
    block.log.info(f"STATUS 0x{status:x} after the pulse, cursor 0x{stale:x} then REBASE 0x{rebase:x}")

    setup.scratchpad = {0: 1}
    model = block.model_with_moves(setup, rebase={1: stale, 2: rebase & TIME_MASK})
    expected = model.run(cursor, end_cycle=block.bench.timebase_cycle(last),
                         resume=(RESUME_PC, block.bench.timebase_cycle(write_cycle)))
    block.check_model(expected)
    await block.check_block(expected, await block.records(), expected.records, status, last)
    block.faults.check("model: pulses", [(pulse.lane, pulse.time) for pulse in expected.pulses],
                       [(0, moved + 40 & TIME_MASK)])
    block.faults.check("model: late events", sum(expected.late_count), 0)
    block.faults.check("model: cursors after the boundaries", [shot.after for shot in expected.shots],
                       [stale, moved & TIME_MASK])
    block.faults.check("DRAINED", status >> 2 & 1, 1)
    block.faults.check("SHOT_COUNT", await block.shot_count(), expected.shot_count)
    block.faults.check("model: shots", expected.shot_count, 2)
    block.finish()


async def measure_after_poll(dut, distance):
    """Poll until the timebase is ``distance`` samples past the cursor, then take a boundary and measure.

    The second boundary writes its shot markers at the cursor, which issue
    has pulled up to 2^32 to 2^34 samples behind the timebase, so they pass
    at once and the shot closes. The window runs 40 samples after the new
    cursor, the program fetches and stores its result and halts, and the
    block drains. DAC words, REBASE, results, records, the stored result,
    SHOT_COUNT and ERR are compared with the model.
    """
    block = IdleBlock(dut)
    setup = idle_setup(MEASURE_AFTER_POLL)
    cursor, stale, write_cycle = await block.poll_then_shot(setup, distance)
    rebase = await block.wait_rebase(2) & TIME_MASK
    _, status, last = await block.wait_done(DONE_CYCLES)

    setup.scratchpad = {0: 1}
    model = block.model_with_moves(setup, rebase={1: stale, 2: rebase})
    expected = model.run(cursor, end_cycle=block.bench.timebase_cycle(last),
                         resume=(RESUME_PC, block.bench.timebase_cycle(write_cycle)))
    block.check_model(expected)
    await block.check_block(expected, await block.records(), expected.records, status, last)
    block.faults.check("DRAINED", status >> 2 & 1, 1)
    block.faults.check("SHOT_COUNT", await block.shot_count(), expected.shot_count)
    stored = int.from_bytes(await block.host.read(hostlib.SCRATCHPAD + 4, 4), "little")
    block.faults.check("result stored by the program", stored, expected.scratchpad[1])
    block.faults.check("model: shots", expected.shot_count, 2)
    block.faults.check("model: records (time, tones, late, gap)", record_fields(expected.records),
                       [(hex(rebase + 40), 1 << MEASURED_QUBIT, 0, 0)])
    block.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def measurement_after_a_poll_of_a_quarter_range(dut):
    """A QSHOT, a poll of 2^46 + 4,096 samples, a QSHOT and a window on qubit 3 whose result the program fetches."""
    await measure_after_poll(dut, (HALF >> 1) + 4096)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def measurement_after_a_long_poll(dut):
    """The same with a poll of 2^47 + 4,096 samples, after which the old cursor reads as ahead of the timebase."""
    await measure_after_poll(dut, HALF + 4096)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_across_the_wrap(dut):
    """Pulses and windows near 0xA000_0000_0000, then again near 0x4000_0000_0000 past the wrap.

    The idle between them is longer than 2^47 samples and spans the wrap.
    Every later pulse and window must play as queued.
    """
    block = IdleBlock(dut)
    first, later = await two_runs(block, PULSES_AND_WINDOWS, PULSES_AND_WINDOWS, 0xA000_0000_0000,
                                  lambda block, cursor: WRAP + 0x4000_0000_0000)
    before = [pulse.time for pulse in first.pulses] + [record.time for record in first.records]
    after = [pulse.time for pulse in later.pulses] + [record.time for record in later.records]
    if not (min(before) > HALF and max(after) < HALF and min(after) - max(before) & TIME_MASK > HALF):
        block.faults.add(f"the runs at {[hex(time) for time in before]} and {[hex(time) for time in after]} "
                         "do not lie on either side of the wrap more than 2^47 apart")
    block.faults.check("model: later pulses", len(later.pulses), 2)
    block.faults.check("model: later windows (time, tones, late, gap)", record_fields(later.records),
                       [(hex(record.time), 1 << MEASURED_QUBIT, 0, 0) for record in later.records])
    block.faults.check("model: late events", sum(later.late_count), 0)
    block.faults.check("model: ERR", sorted(later.errors), ["HALT"])
    block.finish()


CURSOR_PULSES = """
        QBUNDLE 1, wait 300
          PULSE 0x0001
        QBUNDLE 1, wait 300
          PULSE 0x0001
        HALT
"""
SYNC_SEED = 4706
SYNC_WATCHDOG_US = 400
# Epochs keep their low 32 bits this far from a step of bits 47:32
LOW_MARGIN = 1 << 24
NEAR_HALF = 1 << 20


def high(time):
    return (time & TIME_MASK) >> 32


def expect_timeline(block, label, expected, cursor, pulses, windows):
    """The model's pulses on XY tone 0 and windows on qubit 3, at their offsets from ``cursor``, none late."""
    block.faults.check(f"model: {label} pulses (lane, tone, time)",
                       [(pulse.lane, pulse.tone, hex(pulse.time)) for pulse in expected.pulses],
                       [(0, 0, hex(cursor + offset & TIME_MASK)) for offset in pulses])
    block.faults.check(f"model: {label} windows (time, tones, late, gap)", record_fields(expected.records),
                       [(hex(cursor + offset & TIME_MASK), 1 << MEASURED_QUBIT, 0, 0) for offset in windows])
    block.faults.check(f"model: {label} late events", sum(expected.late_count), 0)
    block.faults.check(f"model: {label} ERR", sorted(expected.errors), ["HALT"])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def program_after_two_syncs_back(dut):
    """Pulses from 0xD670_0000_0000, SYNCs to 0x9000_0000_0000 and 0x1D70_0000_0000, then pulses and windows.

    After the first SYNC back the timebase's bits 47:32 run 0xB990 ahead of
    the halted cursor's, so the cursor stays. After the second they run
    0x4700 ahead, so issue pulls the cursor to 0x1D6E in its upper bits.
    The later program must play from its CURSOR_START as queued.
    """
    block = IdleBlock(dut)
    first_setup = idle_setup(CURSOR_PULSES)
    cursor = await block.bring_up_idle(first_setup, 0xD670_0000_0000)
    first_model, first = await block.check_run(first_setup, cursor)
    expect_timeline(block, "first", first, cursor, [300, 600], [])

    halted = first_model.issue.cursor
    block.log.info(f"halted cursor 0x{halted:x}")
    for epoch, ahead in ((0x9000_0000_0000, 0xB990), (0x1D70_0000_0000, 0x4700)):
        block.faults.check(f"timebase bits 47:32 ahead of the cursor after the SYNC to 0x{epoch:x}",
                           hex(high_ahead(epoch, halted)), hex(ahead))
        await block.resync(epoch)
    await ClockCycles(dut.clk, JUMP_CYCLES)

    later_setup = idle_setup(PULSES_AND_WINDOWS)
    cursor = await block.run_program(later_setup)
    _, later = await block.check_run(later_setup, cursor, first_model)
    expect_timeline(block, "later", later, cursor, [100, 400], [100, 400])
    block.finish()


def random_program(rng):
    """Two or three bundles of a pulse on qubit 0, a window on qubit 3 or both.

    Returns the program and the offsets from CURSOR_START of its pulses and
    of its windows.
    """
    lines, pulses, windows = [], [], []
    offset = 0
    for _ in range(rng.randint(2, 3)):
        wait = rng.randrange(120, 401)
        offset += wait
        pulse, window = rng.choice(((True, False), (False, True), (True, True)))
        lines.append(f"QBUNDLE {pulse + window}, wait {wait}")
        if pulse:
            lines.append("  PULSE 0x0001")
            pulses.append(offset)
        if window:
            lines.append("  MEAS 0x0008")
            windows.append(offset)
    return "\n".join(lines + ["HALT"]), pulses, windows


def sync_epoch(rng, name, value, cursor):
    """An epoch for a SYNC of the kind named, placed against the halted cursor.

    ``ahead`` puts the timebase's bits 47:32 the given count ahead of the
    cursor's, ``back`` and ``hop`` step them back by less than 2^15, and
    ``over`` steps them back from ``hop``'s by less than 2^15 again, so that
    together they run 3 to 2^15 - 1 ahead. ``half`` puts the timebase less
    than 2^20 samples short of or past 2^47 ahead of the cursor, with the
    low 32 bits such that bits 47:32 run exactly 2^15 ahead either way.
    """
    low = rng.randrange(LOW_MARGIN, (1 << 32) - LOW_MARGIN)
    if name == "random":
        top = rng.randrange(1 << 16)
    elif name == "ahead":
        top = high(cursor) + value
    elif name == "back":
        top = high(cursor) - rng.randrange(1, 1 << 15)
    elif name == "hop":
        top = high(cursor) - value
    elif name == "over":
        top = high(cursor) - rng.randrange(max(0x8003, value + 1), min(0xFFFE, value + 0x7FFF))
    elif name == "half":
        return cursor + HALF + value * rng.randrange(4096, NEAR_HALF) & TIME_MASK & ~3
    else:
        raise ValueError(f"no SYNC of kind {name}")
    return (top & 0xFFFF) << 32 | low & ~3


@cocotb.test(timeout_time=SYNC_WATCHDOG_US, timeout_unit="us")
async def programs_after_random_syncs(dut):
    """Nine honoured SYNCs to seeded epochs, each but one followed by a short random program.

    The epochs move the timebase back, put the halted cursor just under and
    just over 2^47 behind it, and put the timebase's bits 47:32 exactly
    0x8000, 0x7FFF, 3 and 2 ahead of the cursor's. A SYNC back with no run
    after it is followed by a second SYNC back, after which issue pulls the
    cursor. Every run is compared with the model from its own SYNC.
    """
    block = IdleBlock(dut)
    rng = random.Random(SYNC_SEED)
    hop = rng.randrange(0x2000, 0x7000)
    behind = range(0x8001, 0x10000)
    # Each SYNC with the range in which it must put the timebase's bits 47:32 ahead of the cursor's
    plan = [
        [("random", None, range(0x10000))],
        [("ahead", 3, range(3, 4))],
        [("back", None, behind)],
        [("half", -1, range(0x8000, 0x8001))],
        [("hop", hop, behind), ("over", hop, range(3, 0x8000))],
        [("half", 1, range(0x8000, 0x8001))],
        [("ahead", 0x7FFF, range(0x7FFF, 0x8000))],
        [("ahead", 2, range(2, 3))],
    ]

    model = None
    for step, syncs in enumerate(plan):
        halted = 0 if model is None else model.issue.cursor
        epochs = [sync_epoch(rng, name, value, halted) for name, value, _ in syncs]
        for (name, _, allowed), epoch in zip(syncs, epochs):
            ahead = high_ahead(epoch, halted)
            block.log.info(f"step {step}: SYNC ({name}) to 0x{epoch:x}, bits 47:32 0x{ahead:x} ahead of the "
                           f"cursor 0x{halted:x}, pulled {left_far_behind(epoch, halted, least=3)}")
            if ahead not in allowed:
                block.faults.add(f"step {step}: the {name} SYNC to 0x{epoch:x} puts bits 47:32 0x{ahead:x} "
                                 f"ahead of the cursor 0x{halted:x}")
        text, pulses, windows = random_program(rng)
        setup = idle_setup(text)
        if model is None:
            cursor = await block.bring_up_idle(setup, epochs[0])
        else:
            for epoch in epochs:
                await block.resync(epoch)
            await ClockCycles(dut.clk, JUMP_CYCLES)
            cursor = await block.run_program(setup)
        model, expected = await block.check_run(setup, cursor, model)
        expect_timeline(block, f"step {step}", expected, cursor, pulses, windows)
    block.finish()
