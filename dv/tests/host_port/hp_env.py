"""Host port testbench: clock, reset, AXI master, register bus and lane memory targets."""

import random
import zlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSource, AxiAWSource, AxiBSink, AxiRSink, AxiWSource

from hp_model import device_word

CLOCK_NS = 10
TONE_LINES = 6

STATUS_INPUTS = {
    "prog_rd_en": 0,
    "prog_rd_addr": 0,
    "spad_req": 0,
    "spad_we": 0,
    "spad_addr": 0,
    "spad_wdata": 0,
    "core_state": 0,
    "halt_pc": 0,
    "halt_cause": 0,
    "issue_idle": 1,
    "timeline_empty": 1,
    "lane_busy": 0,
    "results_busy": 0,
    "copy_busy": 0,
    "commit_done_pulse": 0,
    "sync_done_pulse": 0,
    "timebase": 0,
    "cursor_start": 0,
    "rebase": 0,
    "version": 0,
    "late_info": 0,
    "err_set_classical": 0,
    "err_set_issue": 0,
    "err_set_timeline": 0,
    "cut_set": 0,
    "err_info_pulse": 0,
    "err_info": 0,
    "sat_set": 0,
    "lmem_rdata_tone": 0,
    "lmem_rdata_flux": 0,
    "lmem_rdata_readout": 0,
}

AXI_MASTER_INPUTS = [
    "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos", "awvalid",
    "wdata", "wstrb", "wlast", "wvalid", "bready",
    "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos", "arvalid",
    "rready",
]

RB_TARGETS = ("cal", "res", "tl", "pwr")


def pause_source(rng, busy):
    while True:
        yield rng.random() < busy


class RegBusTarget:
    """A register bus target holding 64-bit words, with a random acknowledge delay."""

    def __init__(self, env, name, max_delay=4):
        self.env = env
        self.name = name
        self.memory = {}
        self.max_delay = max_delay
        self.rng = random.Random(zlib.crc32(name.encode()))
        self.accesses = []
        self.hold = None

    def word(self, address):
        if address not in self.memory:
            self.memory[address] = device_word(("rb", self.name, address), 8)
        return self.memory[address]

    async def run(self):
        dut = self.env.dut
        req = getattr(dut, f"rb_{self.name}_req")
        ack = getattr(dut, f"rb_{self.name}_ack")
        rdata = getattr(dut, f"rb_{self.name}_rdata")
        await RisingEdge(dut.clk)
        while True:
            await ReadOnly()
            if int(dut.rst_n.value) and int(req.value):
                we = int(dut.rb_we.value)
                address = int(dut.rb_addr.value)
                wdata = int(dut.rb_wdata.value)
                wstrb = int(dut.rb_wstrb.value)
                delay = self.hold if self.hold is not None else self.rng.randint(1, self.max_delay)
                for _ in range(delay):
                    await RisingEdge(dut.clk)
                if we:
                    value = self.word(address)
                    for lane in range(8):
                        if wstrb >> lane & 1:
                            value = value & ~(0xFF << 8 * lane) | (wdata >> 8 * lane & 0xFF) << 8 * lane
                    self.memory[address] = value
                    self.accesses.append(("w", address, wdata, wstrb))
                else:
                    rdata.value = self.word(address)
                    self.accesses.append(("r", address))
                ack.value = 1
                await RisingEdge(dut.clk)
                ack.value = 0
                rdata.value = 0
                continue
            await RisingEdge(dut.clk)


def lmem_unit(sel):
    """(signal name, slice index) of the lane unit that owns a lane memory select."""
    if sel < 64:
        tone = sel >> 1
        line = tone // 4 if tone < 16 else 4 + (tone - 16) // 8
        return "lmem_rdata_tone", line
    if sel < 80:
        return "lmem_rdata_flux", 0
    return "lmem_rdata_readout", 0


class LaneMemoryTarget:
    """Envelope and weight RAMs: read data exactly two cycles after a request, zero otherwise."""

    def __init__(self, env):
        self.env = env
        self.memory = {}
        self.writes = []
        self.requests = 0

    def word(self, sel, address):
        key = (sel, address)
        if key not in self.memory:
            self.memory[key] = device_word(("lmem", sel, address), 16)
        return self.memory[key]

    async def run(self):
        dut = self.env.dut
        due = deque()
        driven = set()
        cycle = 0
        await RisingEdge(dut.clk)
        while True:
            cycle += 1
            outputs = {}
            while due and due[0][0] <= cycle:
                at, name, index, value = due.popleft()
                assert at == cycle
                outputs[name] = outputs.get(name, 0) | value << (128 * index)
            for name in driven - set(outputs):
                getattr(dut, name).value = 0
            for name, value in outputs.items():
                getattr(dut, name).value = value
            driven = set(outputs)
            await ReadOnly()
            if int(dut.rst_n.value) and int(dut.lmem_req.value):
                self.requests += 1
                sel = int(dut.lmem_sel.value)
                address = int(dut.lmem_addr.value)
                if int(dut.lmem_we.value):
                    self.memory[(sel, address)] = int(dut.lmem_wdata.value)
                    self.writes.append((sel, address))
                else:
                    name, index = lmem_unit(sel)
                    due.append((cycle + 2, name, index, self.word(sel, address)))
            await RisingEdge(dut.clk)


class AxiDriver:
    """AXI master built on cocotbext-axi's channel drivers, with exact burst control."""

    def __init__(self, dut, clock, reset):
        bus = AxiBus.from_prefix(dut, "s_axi")
        self.aw = AxiAWSource(bus.write.aw, clock, reset, reset_active_level=False)
        self.w = AxiWSource(bus.write.w, clock, reset, reset_active_level=False)
        self.b = AxiBSink(bus.write.b, clock, reset, reset_active_level=False)
        self.ar = AxiARSource(bus.read.ar, clock, reset, reset_active_level=False)
        self.r = AxiRSink(bus.read.r, clock, reset, reset_active_level=False)
        self.pending_b = deque()
        self.pending_r = deque()
        cocotb.start_soon(self._b_loop())
        cocotb.start_soon(self._r_loop())

    def backpressure(self, seed, busy=0.3):
        rng = random.Random(seed)
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.set_pause_generator(pause_source(random.Random(rng.getrandbits(32)), busy))

    def no_backpressure(self):
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.clear_pause_generator()
            channel.pause = False

    async def write(self, address, beats, size=3, burst=1, awid=0):
        """Send one burst of (data, strb) beats; return (bresp, bid)."""
        aw = self.aw._transaction_obj()
        aw.awid = awid
        aw.awaddr = address
        aw.awlen = len(beats) - 1
        aw.awsize = size
        aw.awburst = int(burst)
        aw.awlock = 0
        aw.awcache = 0
        aw.awprot = 0
        aw.awqos = 0
        done = Event()
        holder = {}
        self.pending_b.append((done, holder))
        self.aw.send_nowait(aw)
        for index, (data, strb) in enumerate(beats):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strb
            w.wlast = int(index == len(beats) - 1)
            self.w.send_nowait(w)
        await done.wait()
        return holder["resp"], holder["id"]

    async def read(self, address, beats, size=3, burst=1, arid=0):
        """Send one read burst; return a list of (data, resp, last, id)."""
        ar = self.ar._transaction_obj()
        ar.arid = arid
        ar.araddr = address
        ar.arlen = beats - 1
        ar.arsize = size
        ar.arburst = int(burst)
        ar.arlock = 0
        ar.arcache = 0
        ar.arprot = 0
        ar.arqos = 0
        done = Event()
        holder = {"beats": []}
        self.pending_r.append((done, holder, beats))
        self.ar.send_nowait(ar)
        await done.wait()
        return holder["beats"]

    async def _b_loop(self):
        while True:
            b = await self.b.recv()
            done, holder = self.pending_b.popleft()
            holder["resp"] = int(b.bresp)
            holder["id"] = int(b.bid)
            done.set()

    async def _r_loop(self):
        while True:
            r = await self.r.recv()
            done, holder, beats = self.pending_r[0]
            holder["beats"].append((int(r.rdata), int(r.rresp), int(r.rlast), int(r.rid)))
            if len(holder["beats"]) == beats:
                self.pending_r.popleft()
                done.set()


class HostPortEnv:
    def __init__(self, dut, axi=True, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        for name, value in STATUS_INPUTS.items():
            getattr(dut, name).value = value
        for target in RB_TARGETS:
            getattr(dut, f"rb_{target}_ack").value = 0
            getattr(dut, f"rb_{target}_rdata").value = 0
        for name in AXI_MASTER_INPUTS:
            getattr(dut, f"s_axi_{name}").value = 0
        dut.rst_n.value = 0
        dut.test_mode.value = 0
        # Starting low lets the clock gates take the reset enables before the
        # first edge
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.targets = {name: RegBusTarget(self, name) for name in RB_TARGETS}
        for target in self.targets.values():
            cocotb.start_soon(target.run())
        self.lmem = LaneMemoryTarget(self)
        cocotb.start_soon(self.lmem.run())
        self.axi = AxiDriver(dut, dut.clk, dut.rst_n) if axi else None
        self.cycle = 0
        cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    def set_drained(self, drained):
        """Drive the status inputs so that the host port's DRAINED is as asked."""
        self.dut.lane_busy.value = 0 if drained else 1 << 7

    def set_running(self, running):
        self.dut.core_state.value = 1 if running else 0
