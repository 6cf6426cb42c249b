"""Reset check of rqc_top started from unknown values, for the RTL and the synthesized netlist."""

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from bench import TopBench  # noqa: E402
from host import CSR  # noqa: E402

RESET_CYCLES = 8
WATCH_CYCLES = 200

# Known in every cycle after reset: the handshakes, the interrupt and the DAC
# buses. The AXI payloads are only looked at while their valid is high,
# because the FIFOs that hold them are data and have no reset.
CONTROL_OUTPUTS = (
    "s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
    "irq", "dac_xy_data", "dac_ro_data", "dac_flux_data",
)
PAYLOADS = {
    "s_axi_bvalid": ("s_axi_bid", "s_axi_bresp"),
    "s_axi_rvalid": ("s_axi_rid", "s_axi_rdata", "s_axi_rresp", "s_axi_rlast"),
}

# Low in every reset cycle once the first edge has passed
HANDSHAKES_IN_RESET = ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid", "s_axi_rvalid")

CSR_ID = 0x000
CSR_START_PC = 0x010
ID_VALUE = 0x52514350


@cocotb.test(timeout_time=100, timeout_unit="us")
async def outputs_known_after_reset(dut):
    """From unknown values, the handshakes are low in reset, and every output is known after it."""
    names = CONTROL_OUTPUTS + tuple(name for group in PAYLOADS.values() for name in group)
    missing = [name for name in names if not hasattr(dut, name)]
    assert not missing, f"outputs not found on the top: {missing}"

    faults = []
    counts = {"reset": 0, "after": 0, "payloads": 0}

    def known(name, label):
        value = getattr(dut, name).value
        if not value.is_resolvable:
            faults.append(f"{label}: {name} is not known ({value})")
            return False
        return True

    async def watch():
        first = True
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value.is_resolvable or not int(dut.rst_n.value):
                if first:
                    first = False
                    continue
                counts["reset"] += 1
                for name in HANDSHAKES_IN_RESET:
                    if known(name, f"reset cycle {counts['reset']}") and int(getattr(dut, name).value):
                        faults.append(f"reset cycle {counts['reset']}: {name} is high")
                continue
            counts["after"] += 1
            label = f"cycle {counts['after']} after reset"
            for name in CONTROL_OUTPUTS:
                known(name, label)
            for valid, payload in PAYLOADS.items():
                value = getattr(dut, valid).value
                if value.is_resolvable and int(value):
                    counts["payloads"] += 1
                    for name in payload:
                        known(name, label)

    cocotb.start_soon(watch())
    bench = TopBench(dut)
    await bench.start(reset_cycles=RESET_CYCLES)
    await ClockCycles(dut.clk, WATCH_CYCLES // 2)

    # One write and two reads, so the payloads are seen with their valids
    await bench.host.write64(CSR + CSR_START_PC, 0x0123)
    start_pc = await bench.host.read64(CSR + CSR_START_PC)
    block_id = await bench.host.read64(CSR + CSR_ID)
    while counts["after"] < WATCH_CYCLES:
        await RisingEdge(dut.clk)
    faults += bench.faults

    if start_pc != 0x0123 or block_id != ID_VALUE:
        faults.append(f"START_PC read 0x{start_pc:x} and ID 0x{block_id:x}, expected 0x123 and 0x{ID_VALUE:x}")
    assert counts["reset"] >= RESET_CYCLES - 2, f"only {counts['reset']} reset cycles were watched"
    assert counts["payloads"] >= 3, f"only {counts['payloads']} cycles with a B or R beat were watched"
    assert not faults, "\n".join(faults[:40])
