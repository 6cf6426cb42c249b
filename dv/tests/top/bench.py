"""Top-level bench: clock, reset, SYNC, converter capture and the device loop."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from host import Host
from signals import known_int

CLOCK_PS = 2780
XY_LINES = 4
RO_LINES = 2
FLUX_CHANNELS = 16


def split(value, count, width):
    mask = (1 << width) - 1
    return [(value >> (width * index)) & mask for index in range(count)]


class TopBench:
    """Drives rqc_top's pins and keeps a cycle count.

    Cycle 0 is the first cycle whose closing edge samples ``rst_n`` high, so
    the timebase reads ``4 c`` in cycle ``c`` until a SYNC. Inputs change on
    the falling edge, so a value driven in cycle ``c`` is the one the block
    samples at the end of cycle ``c``. Outputs are read in the read-only phase
    after the rising edge that opens their cycle.
    """

    def __init__(self, dut):
        self.dut = dut
        self.host = Host(dut, dut.clk, dut.rst_n)
        self.cycle = None
        self.sync_cycle = None
        self.epoch = 0
        self.capture = {}
        self.adc_words = {}
        self.bridge = None
        self.faults = []
        self._sync_request = False
        self._adc_next = [0, 0]

    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        dut.sync_in.value = 0
        dut.test_mode.value = 0
        dut.adc_data.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(self._cycles())
        await ClockCycles(dut.clk, reset_cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        while self.cycle is None:
            await RisingEdge(dut.clk)
            await ReadOnly()

    def timebase_cycle(self, cycle):
        """Timebase cycle (timebase >> 2) of a bench cycle."""
        if self.sync_cycle is not None and cycle >= self.sync_cycle:
            return (self.epoch >> 2) + cycle - self.sync_cycle
        return cycle

    def bench_cycle(self, timebase_cycle):
        if self.sync_cycle is None:
            return timebase_cycle
        return self.sync_cycle + timebase_cycle - (self.epoch >> 2)

    async def _cycles(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.cycle = None
            else:
                self.cycle = 1 if self.cycle is None else self.cycle + 1
                self._sample(self.cycle)

            await FallingEdge(dut.clk)
            if self._sync_request:
                self._sync_request = False
                dut.sync_in.value = 1
                self.sync_cycle = self.cycle + 2
            else:
                dut.sync_in.value = 0
            word = self._adc_next[0] | self._adc_next[1] << 96
            dut.adc_data.value = word
            if self.cycle is not None:
                self.adc_words[self.cycle] = self._adc_next

    def _sample(self, cycle):
        values = []
        for name in ("dac_xy_data", "dac_ro_data", "dac_flux_data"):
            value = getattr(self.dut, name).value
            known = known_int(value)
            if known is None:
                self.faults.append(f"cycle {cycle}: {name} is not resolvable ({value})")
                values.append(0)
            else:
                values.append(known)
        self.capture[cycle] = tuple(values)
        if self.bridge is not None and self.sync_cycle is not None and cycle >= self.sync_cycle:
            time = 4 * self.timebase_cycle(cycle)
            xy = split(values[0], XY_LINES, 128)
            ro = split(values[1], RO_LINES, 128)
            self._adc_next = self.bridge.step(time, xy, ro)
        else:
            self._adc_next = [0, 0]

    async def sync(self, epoch):
        """Arm SYNC with ``epoch`` and pulse sync_in; return the cycle whose timebase is the epoch."""
        await self.host.arm_sync(epoch)
        self.epoch = epoch & ~3
        self._sync_request = True
        while self.sync_cycle is None:
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 4)
        return self.sync_cycle

    async def read_timebase(self):
        """TIMEBASE with the bench cycles that bracket the read."""
        before = self.cycle
        value = await self.host.csr(0x040)
        return before, value, self.cycle

    def xy_word(self, cycle, line):
        return split(self.capture[cycle][0], XY_LINES, 128)[line]

    def ro_word(self, cycle, line):
        return split(self.capture[cycle][1], RO_LINES, 128)[line]

    def flux_word(self, cycle, channel):
        return split(self.capture[cycle][2], FLUX_CHANNELS, 64)[channel]
