"""Calibration bank tests of the flux filter registers, derivation, dirty bits and commit wait."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from test_calib_bank import CAL_ACTIVE, CAL_SHADOW, MASK64, OPTABLE, Bench, strobe_merge

WATCHDOG_US = 1000
PERIOD_NS = 10

CHANNELS = 16
SECTIONS = 4
TAPS = 8
FILTER_BASE = 0x200
CHANNEL_STRIDE = 0x40
TAPS_LO = 0x08
TAPS_HI = 0x10
SECTION_BASE = 0x18
RESERVED = 0x38
FILTER_DIRTY = 0x600
FILTER_SETTLING = 0x608
ALL_CHANNELS = (1 << CHANNELS) - 1

PMAX = (1 << 24) - (1 << 9)
SECTION_MASK = 0x0000_FFFF_00FF_FFFF
DERIVE_CYCLES = 11


def filter_offset(channel, register):
    return FILTER_BASE + CHANNEL_STRIDE * channel + register


def section_offset(channel, section):
    return filter_offset(channel, SECTION_BASE + 8 * section)


def filter_masks():
    masks = {}
    for channel in range(CHANNELS):
        masks[filter_offset(channel, 0)] = 1
        masks[filter_offset(channel, TAPS_LO)] = MASK64
        masks[filter_offset(channel, TAPS_HI)] = MASK64
        for section in range(SECTIONS):
            masks[section_offset(channel, section)] = SECTION_MASK
    return masks


FILTER_MASKS = filter_masks()


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def derive(pole, gain):
    """Block coefficients A_1..A_8 and B_1..B_4 as the bank rounds them."""
    pole = min(pole, PMAX)
    a = [pole << 8]
    for _ in range(2, 9):
        a.append((a[-1] * pole + (1 << 23)) >> 24)
    gain = signed(gain, 16)
    b = [(gain * a[m] + (1 << 22)) >> 23 for m in range(4)]
    return a, b


def random_pole(rng):
    return rng.choice([
        rng.getrandbits(24),
        rng.randint(PMAX - 4096, PMAX),
        rng.randint(PMAX, (1 << 24) - 1),
        rng.choice([0, 1, PMAX - 1, PMAX, PMAX + 1, (1 << 24) - 1, 0xF7ADFF]),
        (1 << 24) - rng.randint(1 << 9, 1 << 20),
    ])


def random_gain(rng):
    return rng.choice([rng.getrandbits(16), rng.getrandbits(16), rng.choice([0, 1, 0x7FFF, 0x8000, 0xFFFF])])


def channel_of(offset):
    if FILTER_BASE <= offset < FILTER_BASE + CHANNELS * CHANNEL_STRIDE and offset in FILTER_MASKS:
        return (offset - FILTER_BASE) // CHANNEL_STRIDE
    return None


class FilterModel:
    """Filter registers of the shadow and active copies, and FILTER_DIRTY."""

    def __init__(self):
        self.shadow = {offset: 0 for offset in FILTER_MASKS}
        self.active = dict(self.shadow)
        self.dirty = 0

    def write(self, offset, data, strb):
        if offset in FILTER_MASKS:
            self.shadow[offset] = strobe_merge(self.shadow[offset], data, strb) & FILTER_MASKS[offset]
            self.dirty |= 1 << channel_of(offset)

    def read(self, address):
        if CAL_SHADOW <= address < CAL_SHADOW + 0x800:
            offset = address - CAL_SHADOW
            if offset == FILTER_DIRTY:
                return self.dirty
            return self.shadow.get(offset)
        return self.active.get(address - CAL_ACTIVE)

    def commit(self):
        """Take the shadow copy; return the channels to load in S + 2."""
        # The port marks every dirty channel and the flux unit ignores a mark on a disabled filter.
        load = self.dirty
        self.active = dict(self.shadow)
        self.dirty = 0
        return load

    def buses(self):
        enable = taps = on = coef_a = coef_b = 0
        for channel in range(CHANNELS):
            enable |= (self.active[filter_offset(channel, 0)] & 1) << channel
            words = self.active[filter_offset(channel, TAPS_LO)] | self.active[filter_offset(channel, TAPS_HI)] << 64
            taps |= words << (channel * TAPS * 16)
            for section in range(SECTIONS):
                word = self.active[section_offset(channel, section)]
                pole, gain = word & 0xFFFFFF, word >> 32 & 0xFFFF
                index = channel * SECTIONS + section
                on |= int(gain != 0) << index
                a, b = derive(pole, gain)
                for m in range(8):
                    coef_a |= a[m] << ((index * 8 + m) * 32)
                for m in range(4):
                    coef_b |= (b[m] & ((1 << 25) - 1)) << ((index * 4 + m) * 25)
        return {"filter_enable": enable, "filter_taps": taps, "filter_on": on,
                "filter_coef_a": coef_a, "filter_coef_b": coef_b}


def now():
    return int(get_sim_time("ns")) // PERIOD_NS


class FilterBench(Bench):
    """Bank bench with the filter registers, a cycle log of the commit ports, and timed accesses."""

    def __init__(self, dut, seed):
        super().__init__(dut)
        self.rng = random.Random(seed)
        self.filters = FilterModel()
        self.log = {}
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.log[now()] = (int(dut.copy_busy.value), int(dut.filter_load.value),
                               int(dut.commit_done_pulse.value), int(dut.filter_enable.value))

    async def timed_access(self, address, data=None, strb=0xFF, limit=2000):
        """One access; return (read data, request cycle, acknowledge cycle)."""
        dut = self.dut
        await RisingEdge(dut.clk)
        request = now()
        dut.rb_cal_req.value = 1
        dut.rb_we.value = int(data is not None)
        dut.rb_addr.value = address
        dut.rb_wdata.value = 0 if data is None else data
        dut.rb_wstrb.value = strb
        await RisingEdge(dut.clk)
        dut.rb_cal_req.value = 0
        for _ in range(limit):
            await ReadOnly()
            if int(dut.rb_cal_ack.value):
                return int(dut.rb_cal_rdata.value), request, now()
            await RisingEdge(dut.clk)
        raise AssertionError(f"no acknowledge for 0x{address:05x}")

    async def filter_write(self, offset, data, strb=0xFF):
        self.filters.write(offset, data, strb)
        self.model.write(CAL_SHADOW + offset, data, strb)
        _, request, ack = await self.timed_access(CAL_SHADOW + offset, data, strb)
        await RisingEdge(self.dut.clk)
        return request, ack

    async def expect_read(self, address, expected=None):
        value, _, _ = await self.timed_access(address)
        await RisingEdge(self.dut.clk)
        if expected is None:
            expected = self.filters.read(address)
            if expected is None:
                expected = 0
        assert value == expected, f"read 0x{address:05x}: 0x{value:016x}, expected 0x{expected:016x}"

    async def check_filter_registers(self, windows=(CAL_SHADOW, CAL_ACTIVE)):
        for base in windows:
            for offset in sorted(FILTER_MASKS):
                await self.expect_read(base + offset)

    async def check_buses(self):
        await ReadOnly()
        for name, value in self.filters.buses().items():
            got = int(getattr(self.dut, name).value)
            if got != value:
                differ = got ^ value
                low = (differ & -differ).bit_length() - 1
                raise AssertionError(f"{name}: first wrong bit {low}, got 0x{got:x}, expected 0x{value:x}")
        await RisingEdge(self.dut.clk)

    async def commit_done(self, limit=3000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.commit_done_pulse.value):
                await RisingEdge(self.dut.clk)
                return
        raise AssertionError("no commit_done_pulse")

    def copy_start(self, after):
        """S of the first copy whose COPY_BUSY rises after cycle `after`."""
        for cycle in sorted(self.log):
            if cycle > after and self.log[cycle][0] and not self.log.get(cycle - 1, (0,))[0]:
                return cycle - 1
        return None

    def loads_between(self, first, last):
        return {cycle: entry[1] for cycle, entry in self.log.items() if first <= cycle <= last and entry[1]}

    async def commit_and_check(self, running=False, at_shot=False):
        """Commit, then check the load pulses, the active registers from S + 2 and the buses."""
        start = now()
        await self.commit(running=running, at_shot=at_shot)
        load = self.filters.commit()
        done = now()
        s = self.copy_start(start)
        assert s is not None, "no copy seen"
        loads = self.loads_between(start, done)
        expected = {s + 2: load} if load else {}
        assert loads == expected, f"filter_load {loads}, expected {expected} (S = {s})"
        enable_new = self.filters.buses()["filter_enable"]
        assert self.log[s + 2][3] == enable_new, "filter_enable not active in S + 2"
        assert self.log[s + 1][3] == self.log[s][3], "filter_enable changed before S + 2"
        await self.check_buses()
        return s

    async def random_filters(self, channels=range(CHANNELS)):
        for channel in channels:
            await self.filter_write(filter_offset(channel, 0), self.rng.getrandbits(64))
            await self.filter_write(filter_offset(channel, TAPS_LO), self.rng.getrandbits(64))
            await self.filter_write(filter_offset(channel, TAPS_HI), self.rng.getrandbits(64))
            for section in range(SECTIONS):
                word = random_pole(self.rng) | random_gain(self.rng) << 32 | self.rng.getrandbits(8) << 24 \
                    | self.rng.getrandbits(16) << 48
                await self.filter_write(section_offset(channel, section), word)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def filter_registers_read_back(dut):
    """Reset values, field masks and strobes of every filter register, shadow then active after a commit."""
    bench = FilterBench(dut, 11)
    await bench.reset()
    await bench.check_filter_registers()
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)
    await bench.expect_read(CAL_SHADOW + FILTER_SETTLING, 0)
    await bench.check_buses()

    # Full writes, then partial strobes
    await bench.random_filters()
    for _ in range(60):
        offset = bench.rng.choice(sorted(FILTER_MASKS))
        await bench.filter_write(offset, bench.rng.getrandbits(64), bench.rng.getrandbits(8))
    await bench.check_filter_registers(windows=(CAL_SHADOW,))
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, ALL_CHANNELS)

    # Nothing active yet
    for offset in sorted(FILTER_MASKS):
        await bench.expect_read(CAL_ACTIVE + offset, 0)
    assert not int(dut.filter_enable.value) and not int(dut.filter_coef_a.value)

    # Reserved word, read-only words and the active window
    for channel in (0, 7, 15):
        await bench.filter_write(filter_offset(channel, RESERVED), MASK64)
        await bench.expect_read(CAL_SHADOW + filter_offset(channel, RESERVED), 0)
    await bench.filter_write(FILTER_DIRTY, 0)
    await bench.filter_write(FILTER_SETTLING, MASK64)
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, ALL_CHANNELS)

    await bench.commit_and_check()
    await bench.check_filter_registers()
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)
    await bench.expect_read(CAL_ACTIVE + FILTER_DIRTY, 0)
    await bench.expect_read(CAL_ACTIVE + FILTER_SETTLING, 0)
    await bench.expect_read(CAL_ACTIVE + filter_offset(3, RESERVED), 0)

    # Writes to the active window are ignored
    await bench.timed_access(CAL_ACTIVE + filter_offset(5, TAPS_LO), MASK64)
    await bench.expect_read(CAL_ACTIVE + filter_offset(5, TAPS_LO))
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)

    # rst_n clears the filter registers, the buses and FILTER_DIRTY
    await bench.filter_write(filter_offset(9, 0), 1)
    await bench.reset()
    bench.filters = FilterModel()
    await bench.check_filter_registers()
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)
    await bench.check_buses()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def derived_coefficients_match(dut):
    """Random poles (above the pole limit too) and gains: A, B and filter_on bit-exact after each commit."""
    bench = FilterBench(dut, 12)
    await bench.reset()
    for _ in range(4):
        await bench.random_filters()
        await bench.commit_and_check()
    # Pole limit and gain extremes on one channel
    corners = [(PMAX, 0x7FFF), (PMAX + 1, 0x8000), ((1 << 24) - 1, 0xFFFF), (0, 0x8000)]
    for section, (pole, gain) in enumerate(corners):
        await bench.filter_write(section_offset(6, section), pole | gain << 32)
    await bench.commit_and_check()
    # Gains back to zero turn sections off with the poles kept
    for section in range(SECTIONS):
        await bench.filter_write(section_offset(6, section), 0, 0x30)
    await bench.commit_and_check()
    assert int(dut.filter_on.value) >> 24 & 0xF == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def dirty_bits_follow_writes_and_commits(dut):
    """Each filter register kind sets its channel's dirty bit, the copy clears it, a held write sets it again."""
    bench = FilterBench(dut, 13)
    await bench.reset()
    registers = [0, TAPS_LO, TAPS_HI] + [SECTION_BASE + 8 * k for k in range(SECTIONS)]
    for register in registers:
        channel = bench.rng.randrange(CHANNELS)
        # Unchanged data still counts as a write
        await bench.filter_write(filter_offset(channel, register), bench.filters.shadow[filter_offset(channel, register)])
        await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 1 << channel)
        await bench.commit_and_check()
        await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)

    # Zero strobes still count
    channel = bench.rng.randrange(CHANNELS)
    await bench.filter_write(section_offset(channel, 3), MASK64, 0)
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 1 << channel)
    await bench.commit_and_check()

    # Other calibration writes leave the bits alone
    for address in (CAL_SHADOW + 0x0, CAL_SHADOW + 0x100 + 8 * 4, CAL_SHADOW + 0x180, OPTABLE + 0x18):
        await bench.timed_access(address, bench.rng.getrandbits(64))
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)

    # Several channels, and a write held by the copy lands after it
    first, second = bench.rng.sample(range(CHANNELS), 2)
    await bench.filter_write(filter_offset(first, 0), 1)
    await bench.filter_write(filter_offset(second, TAPS_HI), bench.rng.getrandbits(64))
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 1 << first | 1 << second)
    start = now()
    bench.request_commit()
    while bench.copy_start(start) is None:
        await RisingEdge(dut.clk)
    # Cleared in S, read during the copy
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)
    load = bench.filters.commit()
    bench.model.commit()
    late = filter_offset(first, SECTION_BASE + 8)
    word = 0xF7ADFF | 0xF9B3 << 32
    request, ack = await bench.filter_write(late, word)
    s = bench.copy_start(start)
    assert ack > s + 200, f"write during the copy acknowledged in {ack}, copy from {s}"
    assert bench.loads_between(start, now()) == ({s + 2: load} if load else {})
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 1 << first)
    await bench.expect_read(CAL_ACTIVE + late)
    await bench.commit_and_check()
    await bench.expect_read(CAL_ACTIVE + late, word)
    await bench.expect_read(CAL_SHADOW + FILTER_DIRTY, 0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def settling_holds_only_dirty_commits(dut):
    """FILTER_SETTLING reads the input; a dirty settling channel holds the copy, others never do."""
    bench = FilterBench(dut, 14)
    await bench.reset()
    for _ in range(6):
        value = bench.rng.getrandbits(CHANNELS)
        dut.filter_settling.value = value
        await bench.expect_read(CAL_SHADOW + FILTER_SETTLING, value)
    dut.filter_settling.value = 0

    # Reference: the start cycle of a commit on a clean bank
    await RisingEdge(dut.clk)
    dut.commit_pending.value = 1
    raised = now()
    await RisingEdge(dut.clk)
    while bench.copy_start(raised - 1) is None:
        await RisingEdge(dut.clk)
    delay_clean = bench.copy_start(raised - 1) - raised
    await bench.commit_done()
    bench.filters.commit()
    bench.model.commit()
    for _ in range(4):
        await RisingEdge(dut.clk)

    # Settling channels that are not dirty: same start cycle
    dirty = bench.rng.randrange(CHANNELS)
    await bench.filter_write(filter_offset(dirty, 0), 1)
    dut.filter_settling.value = ALL_CHANNELS & ~(1 << dirty)
    await RisingEdge(dut.clk)
    dut.commit_pending.value = 1
    raised = now()
    s = None
    while s is None:
        await RisingEdge(dut.clk)
        s = bench.copy_start(raised - 1)
    assert s - raised == delay_clean, f"commit with clean settling channels started {s - raised} after the request"
    await bench.commit_done()
    load = bench.filters.commit()
    bench.model.commit()
    assert bench.loads_between(raised, now()) == {s + 2: load}

    # A dirty channel that settles late holds the copy until it falls
    for channel in bench.rng.sample(range(CHANNELS), 3):
        await bench.filter_write(filter_offset(channel, TAPS_LO), bench.rng.getrandbits(64))
        dut.filter_settling.value = ALL_CHANNELS
        await RisingEdge(dut.clk)
        dut.commit_pending.value = 1
        raised = now()
        hold = bench.rng.randint(20, 200)
        for _ in range(hold):
            await RisingEdge(dut.clk)
        assert bench.copy_start(raised - 1) is None, "copy started while a dirty channel settles"
        dut.filter_settling.value = ALL_CHANNELS & ~(1 << channel)
        fall = now()
        while bench.copy_start(raised - 1) is None:
            await RisingEdge(dut.clk)
        s = bench.copy_start(raised - 1)
        assert s - fall == delay_clean, f"copy started {s - fall} cycles after the dirty channel settled"
        await bench.commit_done()
        load = bench.filters.commit()
        bench.model.commit()
        assert bench.loads_between(raised, now()) == ({s + 2: load} if load else {})
        await bench.check_buses()

    # A filter write performed in the start cycle is dirty for that start
    channel = bench.rng.randrange(CHANNELS)
    offset = filter_offset(channel, TAPS_HI)
    data = bench.rng.getrandbits(64)
    bench.filters.write(offset, data, 0xFF)
    bench.model.write(CAL_SHADOW + offset, data, 0xFF)
    dut.filter_settling.value = 1 << channel
    await RisingEdge(dut.clk)
    dut.commit_pending.value = 1
    dut.rb_cal_req.value = 1
    dut.rb_we.value = 1
    dut.rb_addr.value = CAL_SHADOW + offset
    dut.rb_wdata.value = data
    dut.rb_wstrb.value = 0xFF
    raised = now()
    await RisingEdge(dut.clk)
    dut.rb_cal_req.value = 0
    for _ in range(40):
        await RisingEdge(dut.clk)
    assert bench.copy_start(raised - 1) is None, "copy started with a settling channel written in its start cycle"
    dut.filter_settling.value = 0
    fall = now()
    while bench.copy_start(raised - 1) is None:
        await RisingEdge(dut.clk)
    s = bench.copy_start(raised - 1)
    assert s - fall == delay_clean, f"copy started {s - fall} cycles after the written channel settled"
    await bench.commit_done()
    load = bench.filters.commit()
    bench.model.commit()
    assert bench.loads_between(raised, now()) == {s + 2: load}
    await bench.check_buses()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def load_pulses_in_s_plus_2(dut):
    """filter_load marks exactly the dirty channels, in S + 2 of each commit, also at a shot boundary."""
    bench = FilterBench(dut, 15)
    await bench.reset()
    for round_index in range(6):
        for channel in bench.rng.sample(range(CHANNELS), bench.rng.randint(1, 8)):
            register = bench.rng.choice([0, 0, TAPS_LO, TAPS_HI, SECTION_BASE])
            data = bench.rng.getrandbits(64)
            if register == SECTION_BASE:
                data = random_pole(bench.rng) | random_gain(bench.rng) << 32
            await bench.filter_write(filter_offset(channel, register), data)
        running = bool(round_index & 1)
        await bench.commit_and_check(running=running, at_shot=running)
    # A commit with nothing dirty loads nothing
    await bench.commit_and_check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def derivation_holds_writes_and_commits(dut):
    """Writes and a commit behind a SECTION write wait for its derivation; reads are served."""
    bench = FilterBench(dut, 16)
    await bench.reset()
    section = section_offset(2, 1)

    # Reference acknowledge latency of a write on an idle bank
    request, ack = await bench.filter_write(filter_offset(2, TAPS_LO), 0x4000)
    plain = ack - request

    behind = [
        ("second SECTION", CAL_SHADOW + section_offset(2, 2), 0xFFFE00 | 0x0123 << 32),
        ("TONE", CAL_SHADOW + 0x8 * 5, 0x0000_1234_5678_9ABC),
        ("opcode table", OPTABLE + 32 * 9, 0x5555),
    ]
    for name, address, data in behind:
        _, ack = await bench.filter_write(section, random_pole(bench.rng) | random_gain(bench.rng) << 32)
        written = ack - plain
        bench.model.write(address, data, 0xFF)
        bench.filters.write(address - CAL_SHADOW, data, 0xFF)
        _, request, ack = await bench.timed_access(address, data)
        await RisingEdge(dut.clk)
        performed = ack - plain
        assert performed == written + DERIVE_CYCLES + 1, \
            f"{name} write behind a SECTION write of cycle {written} performed in {performed}"

    # A read during the derivation is served at once
    request, _ = await bench.filter_write(section, 0x800000 | 0x4000 << 32)
    value, read_request, read_ack = await bench.timed_access(CAL_SHADOW + section)
    await RisingEdge(dut.clk)
    assert value == 0x800000 | 0x4000 << 32
    assert read_ack - read_request == plain, "read held by the derivation"

    # A commit requested right behind a SECTION write waits for the derivation
    _, ack = await bench.filter_write(section, 0xFFFFFF | 0x8001 << 32)
    written = ack - plain
    dut.commit_pending.value = 1
    while bench.copy_start(written) is None:
        await RisingEdge(dut.clk)
    s = bench.copy_start(written)
    assert s == written + DERIVE_CYCLES + 1, f"copy behind a SECTION write of cycle {written} started in {s}"
    await bench.commit_done()
    load = bench.filters.commit()
    bench.model.commit()
    assert bench.loads_between(written, now()) == ({s + 2: load} if load else {})
    await bench.check_buses()
    await bench.check_filter_registers(windows=(CAL_ACTIVE,))
