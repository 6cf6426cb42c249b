"""Pin monitor of rqc_top: AXI handshakes, irq and converter buses at every clock edge."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from signals import known_int

CHANNELS = {
    "aw": ("s_axi_awvalid", "s_axi_awready"),
    "w": ("s_axi_wvalid", "s_axi_wready"),
    "b": ("s_axi_bvalid", "s_axi_bready"),
    "ar": ("s_axi_arvalid", "s_axi_arready"),
    "r": ("s_axi_rvalid", "s_axi_rready"),
}
SLAVE_OUTPUTS = ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid", "s_axi_rvalid")
DAC_BUSES = ("dac_xy_data", "dac_ro_data", "dac_flux_data")


def _bit(handle):
    return known_int(handle.value)


@dataclass
class EdgeSample:
    """Pin values just before one rising edge.

    ``cycle`` is the bench cycle that the edge closes (None in reset),
    ``reset`` is True when the edge samples ``rst_n`` low, ``valid`` and
    ``ready`` are per channel, and a channel whose valid and ready are both
    high transfers at this edge.
    """

    index: int
    cycle: object
    reset: bool
    valid: dict
    ready: dict
    outputs: dict
    irq: object
    dac: tuple

    def transfer(self, channel):
        return bool(self.valid[channel]) and bool(self.ready[channel])


class PortMonitor:
    """Samples the pins after the falling edge, when every input for the next rising edge is settled.

    The bench and the AXI master change inputs only at edges, and outputs
    change only at rising edges, so these values are the ones that the next
    rising edge samples.
    """

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.samples = []

    def start(self):
        cocotb.start_soon(self._run())
        return self

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            valid = {name: _bit(getattr(dut, pins[0])) for name, pins in CHANNELS.items()}
            ready = {name: _bit(getattr(dut, pins[1])) for name, pins in CHANNELS.items()}
            outputs = {name: _bit(getattr(dut, name)) for name in SLAVE_OUTPUTS}
            dac = []
            for name in DAC_BUSES:
                dac.append(known_int(getattr(dut, name).value))
            self.samples.append(
                EdgeSample(
                    index=len(self.samples),
                    cycle=self.bench.cycle,
                    reset=_bit(dut.rst_n) == 0,
                    valid=valid,
                    ready=ready,
                    outputs=outputs,
                    irq=_bit(dut.irq),
                    dac=tuple(dac),
                )
            )

    def mark(self):
        """Index of the next sample, to look at what happens from now on."""
        return len(self.samples)

    def since(self, mark):
        return self.samples[mark:]

    def transfers(self, channel, mark=0):
        return [sample for sample in self.samples[mark:] if sample.transfer(channel)]

    def first_valid(self, channel, mark=0):
        for sample in self.samples[mark:]:
            if sample.valid[channel]:
                return sample
        return None
