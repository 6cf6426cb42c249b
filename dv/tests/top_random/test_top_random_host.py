"""Random programs under host backpressure and traffic, and exact rebases from REBASE."""

import cocotb

# random_bench puts the top-level bench on the path, so it comes first
from random_bench import HOLD_CYCLES, WATCHDOG_US_PER_PROGRAM, RandomBlock, host_traffic, program_seeds
from test_top import Faults
from rqc_model import asm
from rqc_model.asm import OpEntry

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


@cocotb.test(timeout_time=WATCHDOG_US_PER_PROGRAM, timeout_unit="us")
async def late_window_record(dut):
    """A window queued behind a later window on its feedline is late, and its record keeps its own time."""
    faults = Faults(dut._log)
    block = RandomBlock(dut, 901, faults)
    case = block.case(901, blocks=1, weights=(("alu", 1),))
    table = case.setup.opcode_table
    table[0x40] = OpEntry(acq_en=1, acq_len=31, acq_delay=64)
    table[0x41] = OpEntry(acq_en=1, acq_len=47, acq_delay=0)
    case.source = """
        QBUNDLE 2, wait 400
          0x40 0x0001
          0x41 0x0002
        QBUNDLE 1, wait 400
          0x41 0x0004
        HALT
    """
    case.setup.program = asm.assemble(case.source)
    expected = await block.program(case)
    faults.check("late flags of the records", [record.late for record in expected.records], [1, 0, 0])
    faults.finish()
