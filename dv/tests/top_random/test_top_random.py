"""Constrained-random programs at the top level, checked word for word against the model."""

import cocotb

# random_bench puts the top-level bench on the path, so it comes first
from random_bench import FIRST_SEED, PROGRAMS, WATCHDOG_US_PER_PROGRAM, RandomBlock, program_seeds
from bench import FLUX_CHANNELS, RO_LINES, XY_LINES
from test_top import Faults

FULL_WIDTH_BLOCKS = (("layer", 10), ("bundle", 1), ("mask", 1), ("shot", 1))


@cocotb.test(timeout_time=WATCHDOG_US_PER_PROGRAM * (PROGRAMS + 1), timeout_unit="us")
async def random_programs(dut):
    """Random programs with ALU work, loops, scratchpad, bundles, feedback and shots."""
    faults = Faults(dut._log)
    block = RandomBlock(dut, FIRST_SEED, faults)
    for seed in program_seeds(PROGRAMS, FIRST_SEED):
        await block.program(block.case(seed, follow=block.follow_mode(seed)))
    faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US_PER_PROGRAM * 3, timeout_unit="us")
async def full_width_layers(dut):
    """Random single-qubit layers over all 16 qubits: every XY, readout-drive and flux tone."""
    faults = Faults(dut._log)
    block = RandomBlock(dut, 701, faults)
    played = set()
    for seed in program_seeds(2, 701):
        case = block.case(seed, blocks=24, weights=FULL_WIDTH_BLOCKS)
        expected = await block.program(case)
        played |= {(pulse.lane, pulse.tone) for pulse in expected.pulses}
    lanes = [(line, tone) for line in range(XY_LINES) for tone in range(4)]
    lanes += [(4 + line, tone) for line in range(RO_LINES) for tone in range(8)]
    lanes += [(6 + channel, 0) for channel in range(FLUX_CHANNELS)]
    missing = [lane for lane in lanes if lane not in played]
    if missing:
        faults.add(f"the layers never played these (lane, tone) pairs: {missing}")
    faults.finish()
