"""Top-level tests of programs after the block, or a program that polls, has idled for more than 2^47 samples."""

import cocotb
from cocotb.triggers import ClockCycles

import host as hostlib
from idle_bench import DONE_CYCLES, HALF, MEASURED_QUBIT, THIRTY_HOURS, IdleBlock, idle_setup, record_fields
from test_top_review import EPOCH, TAIL_CYCLES
from rqc_model.issue import TIME_MASK, earlier, unwrap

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
