"""Top-level shot accumulation against the model: counts, histogram, IQ sums and snapshots."""

import os

import cocotb
from cocotb.triggers import ClockCycles

from stats_bench import StatsBlock, random_subset, shot_program, shot_seed, stats_setup

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
WATCHDOG_US = 400


async def run_shots(block, setup):
    """RUN, wait for the drained block and run the model."""
    cursor = await block.run()
    last = await block.finish()
    return block.model(setup, cursor, last)


async def load_program(block, setup):
    await block.host.load_program(setup.program)


async def start(dut, salt, shots, count, **program):
    """Bring up a block with a shot program and a random histogram subset of ``count`` qubits."""
    rng = shot_seed(SEED, salt)
    setup = stats_setup(shot_program(rng, shots, **program))
    block = StatsBlock(dut, SEED)
    await block.bring_up(setup)
    await block.configure(random_subset(rng, count))
    return setup, block


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def accumulation_over_runs(dut):
    """Three runs with a new histogram subset each, snapshots and a CLEAR while running."""
    rng = shot_seed(SEED, "runs")
    runs = [(40, 1), (40, 10), (40, rng.randint(2, 9))]
    setup = stats_setup(shot_program(rng, runs[0][0], gap=200))
    block = StatsBlock(dut, SEED)
    await block.bring_up(setup)

    total = 0
    for number, (shots, count) in enumerate(runs):
        if number:
            setup.program = stats_setup(shot_program(rng, shots, gap=200)).program
            await load_program(block, setup)
        select = random_subset(rng, count)
        await block.configure(select)
        dut._log.info(f"run {number}: {shots} shots, histogram over qubits {select}")
        cursor = await block.run()
        if number == 1:
            await ClockCycles(dut.clk, 600)
            await block.request(clear=True)
        await block.snapshots_while_running(rng, total + shots - 12, (150, 900))
        last = await block.finish()
        block.model(setup, cursor, last)
        await block.request()
        block.check_readings()
        total += shots

    block.faults.check("SHOT_COUNT", await block.shot_count(), block.stats.shot_count)
    block.faults.check("shots closed", block.stats.shot_count, total)
    ends = [reading.end for reading in block.readings]
    block.faults.check("last END", ends[-1], total)
    dut._log.info(f"{len(block.readings)} snapshots, ENDs {ends}")
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def window_in_marker_cycle(dut):
    """Markers right after the measurement pass in the cycle the last window reports.

    Those windows belong to the shot their marker closes, in the records'
    shot index, the shot bits and the IQ sums.
    """
    shots = 12
    setup, block = await start(dut, "marker-cycle", shots, 10, gap=0, marker_gap=False)

    expected = await run_shots(block, setup)
    await block.request()
    block.check_readings()
    block.check_records("records", await block.records(), expected.records)
    block.faults.check("SHOT_COUNT", await block.shot_count(), shots)
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def marker_gap_sweep(dut):
    """Markers from before the windows' end to after their reports, one sample step a shot.

    Some marker passes in the cycle its feedline's last window reports, and
    that window belongs to the shot the marker closes.
    """
    gaps = list(range(60, 180, 4)) + list(range(61, 181, 4))
    setup, block = await start(dut, "sweep", len(gaps), 10, gap=0, gaps=gaps)

    expected = await run_shots(block, setup)
    await block.request()
    block.check_readings()
    block.check_records("records", await block.records(), expected.records[:32])
    block.faults.check("SHOT_COUNT", await block.shot_count(), len(gaps))
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def snapshot_of_drained_block(dut):
    """TAKE on a halted, drained block with an open shot: the boundary is the shots closed."""
    shots = 6
    setup, block = await start(dut, "drained", shots, 4, gap=200, tail_measure=True)

    await run_shots(block, setup)
    reading = await block.request()
    if reading is not None:
        block.check_readings()
        block.faults.check("END", reading.end, shots)
    block.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def snapshot_waits_until_drained(dut):
    """A boundary chosen beyond the program's last marker becomes the shots closed once the block drains."""
    shots = 4
    setup, block = await start(dut, "waiting", shots, 3, gap=2400, tail_measure=True)

    cursor = await block.run()
    while await block.shot_count() < shots - 1:
        await ClockCycles(dut.clk, 8)
    reading = await block.request()
    last = await block.finish()
    block.model(setup, cursor, last)
    if reading is not None:
        block.check_readings()
        block.faults.check("END", reading.end, shots)
    block.faults.finish()
