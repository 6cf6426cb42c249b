"""test_mode held high through a program at the top level."""

import sys

import cocotb

from power_bench import LANES, TESTS, PowerBlock, activity, power_setup

sys.path.insert(0, str(TESTS / "top_reset"))

import host as hostlib  # noqa: E402
from ports import PortMonitor  # noqa: E402

WATCHDOG_US = 600

# Pulses on every XY and flux lane, a phase update, a flat-top pulse and a
# measurement of every qubit on both feedlines
PROGRAM = """
        QBUNDLE 1, wait 32
          H     0x000f
        QBUNDLE 1, wait 2000
          Z90   0x0005
        QBUNDLE 1, wait 3001
          X90F  0xffff
        QBUNDLE 1, wait 400
          FLUX  0xffff
        QBUNDLE 1, wait 400
          MEASRO 0xffff
        QBUNDLE 1, wait 3002
          Y90   0xffff
        HALT
"""


async def timed_activity(block, monitor, lane):
    """ACTIVITY[lane] by a single-beat read, with the bench cycle whose closing edge accepts its AR beat."""
    mark = monitor.mark()
    word = await block.host.read64(hostlib.CSR + hostlib.ACTIVITY + 8 * lane)
    accepted = monitor.transfers("ar", mark)
    if len(accepted) != 1:
        raise AssertionError(f"ACTIVITY[{lane}] read took {len(accepted)} AR beats")
    return word & 0xFFFFFFFF, accepted[0].cycle


async def enabled_cycles(block, monitor):
    """Per lane, (cycles its clock was enabled, cycles elapsed) over the run, from reads around it."""
    return [await timed_activity(block, monitor, lane) for lane in range(LANES)]


async def run_program(block, monitor, setup, label):
    """One run from RUN to the drained block, checked against the model.

    Returns the DAC words by cycle after SYNC, the results, the records, the
    start counts and the enabled and elapsed cycles of every lane.
    """
    host = block.host
    before = await enabled_cycles(block, monitor)
    starts_before = (await activity(host))[1]
    cursor = await block.run()
    last = await block.finish()
    after = await enabled_cycles(block, monitor)
    starts_after = (await activity(host))[1]

    expected = block.expect(setup, cursor, last)
    first = block.bench.sync_cycle
    block.compare_dac(expected, first, last)
    block.faults.check(f"{label}: ERR", sorted(await block.errors()), sorted(expected.errors))
    await block.check_results(f"{label}: results", expected)
    records = await block.records()
    block.check_records(f"{label}: records", records, expected.records)
    starts = [new - old for old, new in zip(starts_before, starts_after)]
    block.faults.check(f"{label}: ACTIVITY starts", starts, list(expected.pulse_starts))

    enabled = [(count_after - count_before, cycle_after - cycle_before)
               for (count_before, cycle_before), (count_after, cycle_after) in zip(before, after)]
    capture = {cycle - first: block.bench.capture[cycle] for cycle in range(first, last + 1)}
    results = await host.results()
    return cursor - (block.bench.epoch & ~3), capture, results, records, starts, enabled


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_mode_program(dut):
    """A program gated and with test_mode high: every lane clock on, the same outputs and counts."""
    setup = power_setup(PROGRAM)
    block = PowerBlock(dut)
    monitor = PortMonitor(block.bench)

    await block.bring_up(setup)
    monitor.start()
    gated = await run_program(block, monitor, setup, "gated")

    # test_mode is registered and reset by rst_n, so we raise it before the reset ends
    dut.test_mode.value = 1
    await block.bring_up(setup, restart=True)
    forced = await run_program(block, monitor, setup, "test_mode")

    # Every lane clock runs in every cycle, and a gated lane does not
    for lane, (count, elapsed) in enumerate(forced[5]):
        block.faults.check(f"test_mode: ACTIVITY[{lane}] enabled cycles over {elapsed} cycles", count, elapsed)
    gated_short = [lane for lane, (count, elapsed) in enumerate(gated[5]) if count < elapsed]
    block.faults.check("gated: lanes whose clock stopped during the run", gated_short, list(range(LANES)))

    # Same program, same pins
    block.faults.check("cursor after SYNC, test_mode against gated", forced[0], gated[0])
    differing = [cycle for cycle in gated[1] if forced[1].get(cycle) != gated[1][cycle]]
    if differing:
        block.faults.add(f"{len(differing)} cycles of DAC words differ between the gated and the test_mode run, "
                         f"first {differing[0]} cycles after SYNC")
    block.faults.check("results, test_mode against gated", forced[2], gated[2])
    block.faults.check("records, test_mode against gated", forced[3], gated[3])
    block.faults.check("ACTIVITY starts, test_mode against gated", forced[4], gated[4])
    dut._log.info(f"{len(gated[1])} cycles of DAC words compared between the runs, {len(differing)} differ")
    dut.test_mode.value = 0
    block.faults.finish()
