"""Calibration bank tests of the three-state registers: DISC_MODE and DISC2 in both copies and on the active buses."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from test_calib_bank import CAL_ACTIVE, CAL_SHADOW, COPY_CYCLES, MASK64, strobe_merge
from test_calib_filter import FILTER_DIRTY, FilterBench, now

WATCHDOG_US = 1000
QUBITS = 16
DISC_MODE = 0x610
DISC2 = 0x680
DISC_MASKS = {DISC_MODE: 0xFFFF, **{DISC2 + 8 * q: MASK64 for q in range(QUBITS)}}
BUS_NAMES = ("disc_mode", "disc2_cos", "disc2_sin", "disc2_thr")


class DiscModel:
    """DISC_MODE and DISC2 of the shadow and active copies."""

    def __init__(self):
        self.shadow = {offset: 0 for offset in DISC_MASKS}
        self.active = dict(self.shadow)

    def write(self, offset, data, strb):
        if offset in DISC_MASKS:
            self.shadow[offset] = strobe_merge(self.shadow[offset], data, strb) & DISC_MASKS[offset]

    def read(self, address):
        if CAL_SHADOW <= address < CAL_SHADOW + 0x800:
            return self.shadow[address - CAL_SHADOW]
        return self.active[address - CAL_ACTIVE]

    def commit(self):
        self.active = dict(self.shadow)

    def reset(self):
        self.__init__()

    def buses(self, copy=None):
        words = self.active if copy is None else copy
        cos = sin = thr = 0
        for q in range(QUBITS):
            word = words[DISC2 + 8 * q]
            cos |= (word & 0xFFFF) << 16 * q
            sin |= (word >> 16 & 0xFFFF) << 16 * q
            thr |= (word >> 32) << 32 * q
        return (words[DISC_MODE] & 0xFFFF, cos, sin, thr)


class DiscBench(FilterBench):
    """Bank bench with the three-state registers and a cycle log of their active buses."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.disc = DiscModel()
        self.disc_log = {}
        cocotb.start_soon(self._watch_disc())

    async def _watch_disc(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.disc_log[now()] = tuple(int(getattr(dut, name).value) for name in BUS_NAMES)

    async def disc_write(self, offset, data, strb=0xFF):
        self.disc.write(offset, data, strb)
        self.model.write(CAL_SHADOW + offset, data, strb)
        _, request, ack = await self.timed_access(CAL_SHADOW + offset, data, strb)
        await RisingEdge(self.dut.clk)
        return request, ack

    async def expect_disc_read(self, address, expected=None):
        value, request, ack = await self.timed_access(address)
        await RisingEdge(self.dut.clk)
        if expected is None:
            expected = self.disc.read(address)
        assert value == expected, f"read 0x{address:05x}: 0x{value:016x}, expected 0x{expected:016x}"
        return ack - request

    async def check_disc_registers(self, windows=(CAL_SHADOW, CAL_ACTIVE)):
        for base in windows:
            for offset in sorted(DISC_MASKS):
                await self.expect_disc_read(base + offset)

    async def check_disc_buses(self):
        await ReadOnly()
        seen = tuple(int(getattr(self.dut, name).value) for name in BUS_NAMES)
        want = self.disc.buses()
        for name, got, value in zip(BUS_NAMES, seen, want):
            assert got == value, f"{name}: 0x{got:x}, expected 0x{value:x}"
        await RisingEdge(self.dut.clk)

    async def random_disc(self, strobes=0):
        await self.disc_write(DISC_MODE, self.rng.getrandbits(64))
        for q in range(QUBITS):
            await self.disc_write(DISC2 + 8 * q, self.rng.getrandbits(64))
        for _ in range(strobes):
            offset = self.rng.choice(sorted(DISC_MASKS))
            await self.disc_write(offset, self.rng.getrandbits(64), self.rng.getrandbits(8))

    async def disc_commit(self, running=False, at_shot=False):
        """Commit, then check that the active buses change from S + 2 and not before; return S."""
        before = self.disc.buses()
        start = now()
        await self.commit(running=running, at_shot=at_shot)
        self.disc.commit()
        self.filters.commit()
        s = self.copy_start(start)
        assert s is not None, "no copy seen"
        after = self.disc.buses()
        assert self.disc_log[s + 1] == before, f"the active DISC_MODE or DISC2 changed before S + 2 (S = {s})"
        assert self.disc_log[s + 2] == after, f"the active DISC_MODE or DISC2 is not the new copy in S + 2 (S = {s})"
        changes = sorted(c for c in self.disc_log if start <= c and self.disc_log[c] != self.disc_log.get(c - 1))
        assert changes in ([], [s + 2]), f"active buses changed in cycles {changes}, S = {s}"
        await self.check_disc_buses()
        return s


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def disc_registers_read_back(dut):
    """Reset values, field masks and strobes of DISC_MODE and DISC2, shadow then active after each commit."""
    bench = DiscBench(dut, 71)
    await bench.reset()
    await bench.check_disc_registers()
    await bench.check_disc_buses()
    for round_index in range(3):
        await bench.random_disc(strobes=40)
        # Writes to the active window are ignored
        for offset in bench.rng.sample(sorted(DISC_MASKS), 5):
            await bench.timed_access(CAL_ACTIVE + offset, bench.rng.getrandbits(64))
            await RisingEdge(dut.clk)
        await bench.check_disc_registers()
        await bench.check_disc_buses()
        await bench.disc_commit(running=round_index == 1, at_shot=round_index == 1)
        await bench.check_disc_registers()
    # DISC_MODE keeps its upper bits clear whatever is written
    await bench.disc_write(DISC_MODE, MASK64)
    await bench.expect_disc_read(CAL_SHADOW + DISC_MODE, 0xFFFF)
    # The reserved words around them read zero, and no write here marks a filter dirty
    for offset in (0x618, 0x640, 0x678, 0x700):
        await bench.timed_access(CAL_SHADOW + offset, bench.rng.getrandbits(64))
        await RisingEdge(dut.clk)
        for base in (CAL_SHADOW, CAL_ACTIVE):
            await bench.expect_disc_read(base + offset, 0)
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def disc_commit_timing(dut):
    """A write in the copy's start cycle is in it, writes during the copy wait, active reads are served at once."""
    bench = DiscBench(dut, 72)
    await bench.reset()
    await bench.random_disc()
    await bench.disc_commit()

    # A DISC_MODE write presented in the cycle the commit becomes possible is part of it
    value = bench.rng.getrandbits(16) | 1
    await RisingEdge(dut.clk)
    start = now()
    dut.commit_pending.value = 1
    bench.disc.write(DISC_MODE, value, 0xFF)
    dut.rb_cal_req.value = 1
    dut.rb_we.value = 1
    dut.rb_addr.value = CAL_SHADOW + DISC_MODE
    dut.rb_wdata.value = value
    dut.rb_wstrb.value = 0xFF
    await RisingEdge(dut.clk)
    dut.rb_cal_req.value = 0
    await ReadOnly()
    assert int(dut.copy_busy.value), "the copy did not start with the write"
    await RisingEdge(dut.clk)
    s = bench.copy_start(start - 1)
    assert s is not None
    # Active reads during the copy are served at once and give the new copy
    bench.disc.commit()
    for q in bench.rng.sample(range(QUBITS), 4):
        waited = await bench.expect_disc_read(CAL_ACTIVE + DISC2 + 8 * q)
        assert waited < 20, f"active DISC2 read took {waited} cycles during the copy"
    await bench.expect_disc_read(CAL_ACTIVE + DISC_MODE)
    assert bench.disc_log[s + 2][0] == value, "DISC_MODE written in S not active in S + 2"
    assert int(dut.copy_busy.value)

    # Writes during the copy wait for it and stay out of the active copy
    late = bench.rng.getrandbits(64)
    request, ack = await bench.disc_write(DISC2 + 8 * 5, late)
    assert ack - request >= COPY_CYCLES - 40, f"write during the copy acknowledged after {ack - request} cycles"
    await ReadOnly()
    assert not int(dut.copy_busy.value), "a write held by the copy was acknowledged before the copy ended"
    await RisingEdge(dut.clk)
    bench.model.commit()
    await bench.disc_write(DISC_MODE, 0)
    await bench.check_disc_registers()
    await bench.check_disc_buses()
    # The next commit takes them, at a shot boundary of a running core
    await bench.disc_commit(running=True, at_shot=True)
    await bench.check_disc_registers()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def disc_reset_clears(dut):
    """rst_n clears both copies and the buses, also in the middle of a copy, and an access right after it is served.

    The bank has no core reset input, so keeping the registers through a
    core reset is not shown here.
    """
    bench = DiscBench(dut, 73)
    await bench.reset()
    await bench.random_disc()
    await bench.disc_commit()
    await bench.random_disc()
    # rst_n in the middle of a copy
    bench.request_commit()
    for _ in range(40):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.copy_busy.value), "no copy running when rst_n is applied"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.commit_pending.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    bench.disc.reset()
    bench.model.__init__()
    bench.filters.__init__()
    # A DISC2 write in the first cycle after the reset ends
    value = bench.rng.getrandbits(64)
    bench.disc.write(DISC2 + 8 * 9, value, 0xFF)
    dut.rst_n.value = 1
    dut.rb_cal_req.value = 1
    dut.rb_we.value = 1
    dut.rb_addr.value = CAL_SHADOW + DISC2 + 8 * 9
    dut.rb_wdata.value = value
    dut.rb_wstrb.value = 0xFF
    await RisingEdge(dut.clk)
    dut.rb_cal_req.value = 0
    for _ in range(100):
        await ReadOnly()
        if int(dut.rb_cal_ack.value):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("the write in the first cycle after rst_n was not acknowledged")
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.copy_busy.value) and int(dut.version.value) == 0
    await RisingEdge(dut.clk)
    await bench.check_disc_registers()
    await bench.check_disc_buses()
    await bench.disc_commit()
    await bench.check_disc_registers()
