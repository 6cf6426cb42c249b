"""Top-level test of a core reset one cycle long."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_reset"))

import cocotb  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from cocotbext.axi import AxiBurstType, AxiResp  # noqa: E402

import host as hostlib  # noqa: E402
from reset_bench import Top, setup_for  # noqa: E402
from test_top_edges import TRAFFIC, WATCHDOG_US, play_short  # noqa: E402


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_one_edge_mid_traffic(dut):
    """CORE_RESET set for one cycle by a FIXED burst to CTRL while a program runs."""
    top = Top(dut)
    setup = setup_for(TRAFFIC, weight_qubits=(8,))
    await top.bring_up(setup)
    host = top.host
    active = await host.read(hostlib.CAL_ACTIVE, 0x200)
    cursor = await top.run()
    await top.wait_timebase((cursor >> 2) + 100)

    # The burst's two beats set and clear CORE_RESET in consecutive write cycles
    low_edges = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.core_rst_n.value) and int(dut.rst_n.value):
                low_edges.append(top.bench.cycle)

    watcher = cocotb.start_soon(watch())
    data = hostlib.CTRL_CORE_RESET.to_bytes(8, "little") + bytes(8)
    response = await host.axi.write(hostlib.CSR + hostlib.CTRL, data, burst=AxiBurstType.FIXED)
    top.faults.check("response to the CORE_RESET burst", response.resp, AxiResp.OKAY)
    status = await host.csr(hostlib.STATUS)
    watcher.cancel()
    top.faults.check("edges that sampled core_rst_n low", len(low_edges), 1)
    top.faults.check("STATUS core state and CORE_RESET after the core reset", status & 0x43, hostlib.STOPPED)

    # Calibration and VERSION are kept, and the run ends
    top.faults.check("VERSION after the core reset", await host.csr(hostlib.VERSION), 1)
    top.faults.check("active calibration after the core reset", await host.read(hostlib.CAL_ACTIVE, 0x200), active)
    await host.wait_drained()
    await play_short(top, setup)
    top.faults.finish()
