"""Idle activity at the top with every readout tone in three-state mode."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_stats"))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles  # noqa: E402

from flux_filters import FILTER_SETTLING  # noqa: E402
from power_bench import POWER_OPCODES, PowerBlock, power_setup, read_flop_table  # noqa: E402
from test_top_power import IDLE_SHARE_LIMIT, RELEASE_SHARE, SETTLE_CYCLES, WARM_UP, WATCHDOG_US, idle_stretch  # noqa: E402
from three_state_top import (  # noqa: E402
    load_three_state,
    read_three_state,
    samples_driven,
    set_device_lines,
    three_state_words,
    window_scale,
)

WEIGHT = 8000


class StatesPowerBlock(PowerBlock):
    """The power tests' block with DISC_MODE and DISC2 loaded before its commits."""

    async def load(self, setup, weights=64):
        await super().load(setup, weights)
        await load_three_state(self.host, setup.calibration)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_activity_three_state(dut):
    """Share of datapath flops clocked per cycle over 20 us with empty queues, after windows on sixteen three-state tones."""
    table = read_flop_table()
    block = StatesPowerBlock(dut)
    setup = power_setup(WARM_UP)
    scale = window_scale(WEIGHT, samples_driven(setup.opcode_table[POWER_OPCODES["MEASRO"]]))
    set_device_lines(setup.calibration, range(16), scale)
    await block.bring_up(setup)
    block.faults.check("active DISC_MODE and DISC2", await read_three_state(block.host, active=True),
                       three_state_words(setup.calibration))
    await block.run()
    await block.finish()
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    block.faults.check("FILTER_SETTLING with every filter disabled", await block.host.read64(FILTER_SETTLING), 0)

    stretch = await idle_stretch(block, table)
    datapath = stretch.share["datapath"]
    dut._log.info(f"three-state tones: idle datapath activity {100 * datapath:.3f}%, all flops "
                  f"{100 * stretch.share['all']:.3f}%")
    if datapath > IDLE_SHARE_LIMIT:
        block.faults.add(f"idle datapath activity {100 * datapath:.2f}% is above the 3% target")
    if datapath >= RELEASE_SHARE:
        block.faults.add(f"idle datapath activity {100 * datapath:.3f}% is worse than the 0.61% of release 1.0")
    block.faults.finish()
