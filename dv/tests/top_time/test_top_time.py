"""Top-level tests of events, windows and shot boundaries across the 48-bit timebase wrap."""

import cocotb

import host as hostlib
from time_bench import FAR_DELAY, NEAR_DELAY, WRAP, TimeBlock, straddles, time_setup
from rqc_model.issue import TIME_MASK

# Each run drains well within this many cycles after RUN
DONE_CYCLES = 3000


def repeated(bundle, count):
    return "\n".join([bundle] * count + ["HALT"])


@cocotb.test()
async def pulses_across_the_wrap(dut):
    """Twelve XY pulses 100 samples apart on qubit 0, with SYNC to 2^48 - 672 and RUN right after it."""
    block = TimeBlock(dut)
    setup = time_setup(repeated("QBUNDLE 1, wait 100\n PULSE 0x0001", 12))
    cursor = await block.bring_up_at(setup, WRAP - 672)
    times = [(cursor + 100 * (n + 1)) & TIME_MASK for n in range(12)]
    if not straddles(times):
        block.faults.add(f"the pulses at {[hex(time) for time in times]} do not cross the wrap")

    _, status, last = await block.wait_done(DONE_CYCLES)
    expected = block.model(setup, cursor, last)
    await block.check_end(expected, status, last)
    block.faults.check("pulses played", [(pulse.lane, pulse.tone, hex(pulse.time)) for pulse in expected.pulses],
                       [(0, 0, hex(time)) for time in times])
    block.faults.check("late events in the model", sum(expected.late_count), 0)
    block.faults.finish()


@cocotb.test()
async def windows_across_the_wrap(dut):
    """Eight 201-sample windows 300 samples apart on readout tone 0, with SYNC to 2^48 - 1472."""
    block = TimeBlock(dut)
    setup = time_setup(repeated("QBUNDLE 1, wait 300\n WINDOW 0x0001", 8))
    cursor = await block.bring_up_at(setup, WRAP - 1472)
    times = [(cursor + 300 * (n + 1)) & TIME_MASK for n in range(8)]
    if not straddles(times):
        block.faults.add(f"the windows at {[hex(time) for time in times]} do not cross the wrap")

    _, status, last = await block.wait_done(DONE_CYCLES)
    expected = block.model(setup, cursor, last)
    records = await block.check_end(expected, status, last)
    block.faults.check("record times and flags", [(hex(record.time), record.late, record.gap) for record in records],
                       [(hex(time), 0, 0) for time in times])
    states = {record.bits for record in expected.records}
    if states != {0, 1}:
        block.faults.add(f"the model's windows all end in state {states}, so the states prove little")
    block.faults.finish()


@cocotb.test()
async def rebase_across_the_wrap(dut):
    """A shot boundary left after a result fetch, with the cursor before the wrap and TIMEBASE + 192 after it."""
    block = TimeBlock(dut)
    program = """
            QBUNDLE 1, wait 0
              MEAS  0x0001
            FMR     r1, q0
            QSHOT
            QBUNDLE 1, wait 40
              PULSE 0x0001
            HALT
    """
    setup = time_setup(program)
    cursor = await block.bring_up_at(setup, WRAP - 480)
    _, status, last = await block.wait_done(DONE_CYCLES)
    rebase = await block.host.csr(hostlib.REBASE)
    block.faults.check("REBASE count", rebase >> 48, 1)

    expected = block.model(setup, cursor, last, rebase={1: rebase & TIME_MASK})
    floor = expected.shots[0].floor if expected.shots else None
    if floor is None or not cursor >= WRAP // 2 > floor:
        block.faults.add(f"CURSOR_START 0x{cursor:x} and the boundary's floor {floor} do not lie on either side "
                         "of the wrap")
    await block.check_end(expected, status, last)
    block.faults.check("pulse after the boundary", [hex(pulse.time) for pulse in expected.pulses],
                       [hex((rebase + 40) & TIME_MASK)])
    block.faults.check("late events in the model", sum(expected.late_count), 0)
    block.faults.finish()


@cocotb.test()
async def gap_across_the_wrap(dut):
    """A window timed before the wrap, queued behind one past it: late, muted by the gap, and the next one free."""
    block = TimeBlock(dut)
    program = """
            QBUNDLE 1, wait 0
              FARWIN 0x0001
            QBUNDLE 1, wait 8
              MEAS   0x0001
            QBUNDLE 1, wait 2000
              MEAS   0x0001
            HALT
    """
    setup = time_setup(program)
    cursor = await block.bring_up_at(setup, WRAP - 1200)
    far, behind = (cursor + FAR_DELAY) & TIME_MASK, (cursor + 8) & TIME_MASK
    if not far < WRAP // 2 <= behind:
        block.faults.add(f"the windows at 0x{far:x} and 0x{behind:x} do not lie on either side of the wrap")

    _, status, last = await block.wait_done(DONE_CYCLES)
    expected = block.model(setup, cursor, last)
    records = await block.check_end(expected, status, last)
    block.faults.check("model's (time, late, gap) in window order",
                       [(hex(record.time), record.late, record.gap) for record in expected.records],
                       [(hex(far), 0, 0), (hex(behind), 1, 1), (hex((cursor + 2008) & TIME_MASK), 0, 0)])
    block.faults.check("records", len(records), 3)
    block.faults.finish()


@cocotb.test()
async def order_across_the_wrap(dut):
    """A window 16 samples before the one released ahead of it on its queue, the wrap between them, is late.

    The two windows are on different tones, so the gap rule plays no part,
    and the later one is released in time, so only the order rule makes it
    late. A first run of the closing HALT alone measures how far CURSOR_START
    lies from the epoch, and the second SYNC puts the wrap between the two.
    """
    block = TimeBlock(dut)
    program = """
            QBUNDLE 1, wait 0
              NEARWIN 0x0001
            QBUNDLE 1, wait 8
              MEAS    0x0002
            HALT
    """
    setup = time_setup(program)
    setup.start_pc = len(setup.program) - 1
    first_epoch = 0x0000_1234_5670
    cursor = await block.bring_up_at(setup, first_epoch)
    await block.wait_done(DONE_CYCLES)
    lead = cursor - first_epoch

    setup.start_pc = 0
    await block.host.set_csr(hostlib.START_PC, 0)
    block.lanes_before = await block.host.lane_counts()
    await block.bench.sync(WRAP - 16 - lead)
    cursor = await block.run()
    ahead, behind = (cursor + NEAR_DELAY) & TIME_MASK, (cursor + 8) & TIME_MASK
    if not ahead < WRAP // 2 <= behind:
        block.faults.add(f"the windows at 0x{ahead:x} and 0x{behind:x} do not lie on either side of the wrap")

    _, status, last = await block.wait_done(DONE_CYCLES)
    expected = block.model(setup, cursor, last)
    await block.check_end(expected, status, last)
    block.faults.check("model's (time, late, gap) by tone",
                       sorted((record.tones, hex(record.time), record.late, record.gap) for record in expected.records),
                       [(1, hex(ahead), 0, 0), (2, hex(behind), 1, 0)])
    block.faults.check("model's LATE_INFO", expected.late_info, (behind, 22))
    block.faults.finish()
