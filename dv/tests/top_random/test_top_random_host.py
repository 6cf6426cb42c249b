"""Random programs under host backpressure and traffic, and exact rebases from REBASE."""

import cocotb

# random_bench puts the top-level bench on the path, so it comes first
from random_bench import HOLD_CYCLES, WATCHDOG_US_PER_PROGRAM, RandomBlock, host_traffic, program_seeds
from test_top import Faults

REBASE_BLOCKS = (("feedback", 4), ("bundle", 2), ("alu", 1))


@cocotb.test(timeout_time=WATCHDOG_US_PER_PROGRAM * 4, timeout_unit="us")
async def backpressure_programs(dut):
    """Random programs with random stalls on all five AXI channels and host traffic during the run."""
    faults = Faults(dut._log)
    block = RandomBlock(dut, 501, faults)
    for seed in program_seeds(3, 501):
        case = block.case(seed, hold=HOLD_CYCLES)
        if not block.started:
            # The lane memories load once without stalls, to keep the run short
            await block.restart()
            block.host.backpressure(seed)
        expected = await block.program(case, traffic=host_traffic)
        for qubit, value in block.result_reads:
            if value not in expected.register_history[qubit]:
                faults.add(f"seed {seed}: RESULT[{qubit}] read 0x{value:x} during the run, never held by the model")
    faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US_PER_PROGRAM * 3, timeout_unit="us")
async def random_rebase(dut):
    """Shot boundaries right after result fetches, placed exactly from the REBASE register."""
    faults = Faults(dut._log)
    block = RandomBlock(dut, 801, faults)
    for seed in program_seeds(2, 801):
        case = block.case(seed, blocks=8, weights=REBASE_BLOCKS, rebase=True)
        expected = await block.program(case, rebase=True)
        moved = [shot for shot in expected.shots if shot.after != shot.time]
        if not moved:
            faults.add(f"seed {seed}: no shot boundary moved the cursor, so the test checks no rebase")
    faults.finish()
