"""Top-level tests of a record reserve above the 32 credits of the record FIFO."""

import cocotb

import host as hostlib
from time_bench import TimeBlock, time_setup
from rqc_model.issue import TIME_MASK

EPOCH = 0x0000_1234_5670
# The boundary is left at once, so the pulse 100 samples on plays within a few hundred cycles
DONE_CYCLES = 2000
PROGRAM = """
        QSHOT
        QBUNDLE 1, wait 100
          PULSE 0x0001
        HALT
"""


async def reserve_above_depth(dut, reserve):
    """RECORD_CFG above 32 with every credit free: the boundary is left at once and the pulse plays."""
    block = TimeBlock(dut)
    setup = time_setup(PROGRAM)
    setup.record_reserve = reserve
    cursor = await block.bring_up_at(setup, EPOCH)
    block.faults.check("RECORD_CFG", await block.host.csr(hostlib.RECORD_CFG), reserve)
    done, status, last = await block.wait_done(DONE_CYCLES)
    rebase = await block.host.csr(hostlib.REBASE)
    block.faults.check("REBASE count", rebase >> 48, 1)
    if not done or rebase >> 48 != 1:
        block.faults.finish()

    expected = block.model(setup, cursor, last, rebase={1: rebase & TIME_MASK})
    await block.check_end(expected, status, last)
    block.faults.check("pulse after the boundary", [hex(pulse.time) for pulse in expected.pulses],
                       [hex((rebase + 100) & TIME_MASK)])
    block.faults.finish()


@cocotb.test()
async def record_reserve_33(dut):
    await reserve_above_depth(dut, 33)


@cocotb.test()
async def record_reserve_63(dut):
    await reserve_above_depth(dut, 63)
