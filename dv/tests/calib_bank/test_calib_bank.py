"""Calibration bank unit tests: shadow and active copies, commit, version and opcode reads."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from rqc_model.top import Calibration

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 1000

CAL_SHADOW = 0x01000
CAL_ACTIVE = 0x01800
OPTABLE = 0x02000
TONES, FLUX, QUBITS, ENTRIES = 32, 16, 16, 256
COPY_CYCLES = 257
MASK64 = (1 << 64) - 1
# Implemented bits of each calibration register (interface specification, Calibration registers)
FIELD_MASKS = {**{8 * j: (1 << 48) - 1 for j in range(TONES)},
               **{0x100 + 8 * c: (1 << 32) - 1 for c in range(FLUX)},
               **{0x180 + 8 * q: MASK64 for q in range(QUBITS)}}


def strobe_merge(old, data, strb, width_bytes=8):
    for lane in range(width_bytes):
        if strb >> lane & 1:
            old = old & ~(0xFF << 8 * lane) | (data >> 8 * lane & 0xFF) << 8 * lane
    return old


def random_calibration(rng):
    calibration = Calibration()
    calibration.tone_freq = [rng.getrandbits(32) for _ in range(TONES)]
    calibration.tone_amp = [rng.getrandbits(16) for _ in range(TONES)]
    calibration.flux_scale = [rng.getrandbits(16) for _ in range(FLUX)]
    calibration.flux_offset = [rng.getrandbits(16) for _ in range(FLUX)]
    calibration.disc_cos = [rng.getrandbits(16) for _ in range(QUBITS)]
    calibration.disc_sin = [rng.getrandbits(16) for _ in range(QUBITS)]
    calibration.disc_thr = [rng.getrandbits(32) for _ in range(QUBITS)]
    return calibration


class BankModel:
    """Shadow and active copies as the specification describes them."""

    def __init__(self):
        self.shadow = {offset: 0 for offset in FIELD_MASKS}
        self.active = dict(self.shadow)
        self.table_shadow = [None] * ENTRIES
        self.table_active = [None] * ENTRIES
        self.hold = 0
        self.version = 0

    def write(self, address, data, strb):
        if CAL_SHADOW <= address < CAL_SHADOW + 0x800:
            offset = address - CAL_SHADOW
            if offset in FIELD_MASKS:
                self.shadow[offset] = strobe_merge(self.shadow[offset], data, strb) & FIELD_MASKS[offset]
        elif OPTABLE <= address < OPTABLE + 0x2000:
            offset = address - OPTABLE
            entry, beat = offset >> 5, offset >> 3 & 3
            part = strobe_merge(self.hold >> 64 * beat & MASK64, data, strb)
            self.hold = self.hold & ~(MASK64 << 64 * beat) | part << 64 * beat
            if beat == 3:
                self.table_shadow[entry] = self.hold

    def read(self, address):
        if CAL_SHADOW <= address < CAL_SHADOW + 0x800:
            return self.shadow.get(address - CAL_SHADOW, 0)
        if CAL_ACTIVE <= address < CAL_ACTIVE + 0x800:
            return self.active.get(address - CAL_ACTIVE, 0)
        offset = address - OPTABLE
        entry = self.table_shadow[offset >> 5]
        return None if entry is None else entry >> 64 * (offset >> 3 & 3) & MASK64

    def commit(self):
        self.active = dict(self.shadow)
        self.table_active = list(self.table_shadow)
        self.version = (self.version + 1) & 0xFFFF

    def buses(self):
        """Expected flat active buses, built through the model's own register layout."""
        words = self.active
        fields = {
            "tone_freq": [(words[8 * j] & 0xFFFFFFFF, 32) for j in range(TONES)],
            "tone_amp": [(words[8 * j] >> 32 & 0xFFFF, 16) for j in range(TONES)],
            "flux_scale": [(words[0x100 + 8 * c] & 0xFFFF, 16) for c in range(FLUX)],
            "flux_offset": [(words[0x100 + 8 * c] >> 16 & 0xFFFF, 16) for c in range(FLUX)],
            "disc_cos": [(words[0x180 + 8 * q] & 0xFFFF, 16) for q in range(QUBITS)],
            "disc_sin": [(words[0x180 + 8 * q] >> 16 & 0xFFFF, 16) for q in range(QUBITS)],
            "disc_thr": [(words[0x180 + 8 * q] >> 32, 32) for q in range(QUBITS)],
        }
        buses = {}
        for name, items in fields.items():
            value = 0
            for index, (field, width) in enumerate(items):
                value |= field << width * index
            buses[name] = value
        return buses


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = BankModel()
        self.rng = random.Random(7)
        self.cycle = 0
        self.op_reads = 0
        self.copy_cycles = []
        dut.rst_n.value = 0
        dut.test_mode.value = 0
        dut.rb_cal_req.value = 0
        dut.rb_we.value = 0
        dut.rb_addr.value = 0
        dut.rb_wdata.value = 0
        dut.rb_wstrb.value = 0
        dut.commit_pending.value = 0
        dut.core_running.value = 0
        dut.issue_at_shot.value = 0
        dut.timeline_drained.value = 1
        dut.filter_settling.value = 0
        dut.op_rd_en.value = 0
        dut.op_rd_addr.value = 0
        self.clear_pending = False
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        cocotb.start_soon(self._count())

    async def _count(self):
        """Cycle count, copy cycles, and commit_pending cleared after commit_done_pulse as the host port does."""
        while True:
            await RisingEdge(self.dut.clk)
            if self.clear_pending:
                self.dut.commit_pending.value = 0
                self.clear_pending = False
            await ReadOnly()
            self.cycle += 1
            if int(self.dut.copy_busy.value):
                self.copy_cycles.append(self.cycle)
            if int(self.dut.commit_done_pulse.value):
                self.clear_pending = True

    def request_commit(self):
        self.dut.commit_pending.value = 1

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def access(self, address, data=None, strb=0xFF, limit=1000):
        """One register bus access; return (read data, cycles from request to acknowledge)."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rb_cal_req.value = 1
        dut.rb_we.value = int(data is not None)
        dut.rb_addr.value = address
        dut.rb_wdata.value = 0 if data is None else data
        dut.rb_wstrb.value = strb
        await RisingEdge(dut.clk)
        dut.rb_cal_req.value = 0
        for waited in range(1, limit):
            await ReadOnly()
            if int(dut.rb_cal_ack.value):
                value = int(dut.rb_cal_rdata.value)
                await RisingEdge(dut.clk)
                return value, waited
            await RisingEdge(dut.clk)
        raise AssertionError(f"no acknowledge for 0x{address:05x}")

    async def write(self, address, data, strb=0xFF):
        self.model.write(address, data, strb)
        return (await self.access(address, data, strb))[1]

    async def check_read(self, address):
        value, _ = await self.access(address)
        expected = self.model.read(address)
        if expected is not None:
            assert value == expected, f"read 0x{address:05x}: 0x{value:016x}, expected 0x{expected:016x}"

    async def commit(self, running=False, at_shot=False):
        """Request a commit the way the host port does and wait for commit_done_pulse."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.core_running.value = int(running)
        dut.issue_at_shot.value = int(at_shot)
        self.request_commit()
        for _ in range(2000):
            await ReadOnly()
            if int(dut.commit_done_pulse.value):
                break
            await RisingEdge(dut.clk)
        else:
            raise AssertionError("no commit_done_pulse")
        await RisingEdge(dut.clk)
        self.model.commit()

    async def check_active(self):
        dut = self.dut
        await ReadOnly()
        for name, value in self.model.buses().items():
            got = int(getattr(dut, name).value)
            assert got == value, f"{name}: 0x{got:x}, expected 0x{value:x}"
        assert int(dut.version.value) == self.model.version
        await RisingEdge(dut.clk)

    async def check_table(self, entries=range(ENTRIES)):
        """Read the active table through the issue port, one entry a cycle, back to back."""
        dut = self.dut
        entries = list(entries)
        previous = None
        for index in range(len(entries) + 1):
            await RisingEdge(dut.clk)
            if index < len(entries):
                dut.op_rd_en.value = 1
                dut.op_rd_addr.value = entries[index]
            else:
                dut.op_rd_en.value = 0
            await ReadOnly()
            if previous is not None:
                expected = self.model.table_active[previous]
                got = int(dut.op_rd_data.value)
                if expected is not None:
                    assert got == expected, f"opcode entry {previous}: 0x{got:064x}, expected 0x{expected:064x}"
                self.op_reads += 1
            previous = entries[index] if index < len(entries) else None
        await RisingEdge(dut.clk)

    async def load_table(self, entries):
        for entry in entries:
            value = self.rng.getrandbits(256)
            for beat in range(4):
                await self.write(OPTABLE + 32 * entry + 8 * beat, value >> 64 * beat & MASK64)

    async def load_registers(self, calibration):
        for offset, value in sorted(calibration.register_words().items()):
            await self.write(CAL_SHADOW + offset, value)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shadow_stays_out_of_active_until_commit(dut):
    """Random registers and table: nothing reaches the active copy before a commit, and the copy is exact."""
    bench = Bench(dut)
    await bench.reset()
    await bench.check_active()
    for round_index in range(3):
        await bench.load_registers(random_calibration(bench.rng))
        await bench.load_table(range(ENTRIES))
        # Partial strobes on a few registers and entries
        for _ in range(20):
            offset = bench.rng.choice(sorted(FIELD_MASKS))
            await bench.write(CAL_SHADOW + offset, bench.rng.getrandbits(64), bench.rng.getrandbits(8))
        # Nothing has moved
        await bench.check_active()
        if round_index:
            await bench.check_table()
        for offset in bench.rng.sample(sorted(FIELD_MASKS), 12):
            await bench.check_read(CAL_SHADOW + offset)
            await bench.check_read(CAL_ACTIVE + offset)
        for entry in bench.rng.sample(range(ENTRIES), 8):
            for beat in range(4):
                await bench.check_read(OPTABLE + 32 * entry + 8 * beat)
        await bench.commit()
        await bench.check_active()
        await bench.check_table()
        for offset in sorted(FIELD_MASKS):
            await bench.check_read(CAL_ACTIVE + offset)
    # Reserved offsets read zero and ignore writes
    await bench.write(CAL_SHADOW + 0x7F8, MASK64)
    assert (await bench.access(CAL_SHADOW + 0x7F8))[0] == 0
    await bench.write(CAL_ACTIVE + 0x8, MASK64)
    await bench.check_read(CAL_ACTIVE + 0x8)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commit_waits_for_a_safe_point(dut):
    """A commit needs a drained timeline and a stopped core or a shot boundary; the copy takes 257 cycles."""
    bench = Bench(dut)
    await bench.reset()
    await bench.load_registers(random_calibration(bench.rng))
    await bench.load_table(range(0, ENTRIES, 17))
    dut.commit_pending.value = 1
    for drained, running, at_shot in ((0, 0, 0), (0, 1, 1), (1, 1, 0)):
        dut.timeline_drained.value = drained
        dut.core_running.value = running
        dut.issue_at_shot.value = at_shot
        for _ in range(30):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.copy_busy.value), (drained, running, at_shot)
        assert int(dut.version.value) == 0
        await RisingEdge(dut.clk)
    dut.commit_pending.value = 0
    dut.timeline_drained.value = 1
    before = len(bench.copy_cycles)
    await bench.commit(running=True, at_shot=True)
    assert len(bench.copy_cycles) - before == COPY_CYCLES
    await bench.check_active()
    await bench.check_table()
    await bench.commit()
    await bench.check_active()
    assert int(dut.version.value) == 2


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def writes_during_a_copy_land_after_it(dut):
    """Shadow writes that arrive during the copy wait for it; one taken as the copy starts is in it."""
    bench = Bench(dut)
    await bench.reset()
    await bench.load_registers(random_calibration(bench.rng))
    await bench.load_table(range(ENTRIES))
    await bench.commit()

    # A write presented in the cycle the commit becomes possible is part of it
    await RisingEdge(dut.clk)
    dut.commit_pending.value = 1
    bench.model.write(CAL_SHADOW + 0x8, 0x0000AAAA12345678, 0xFF)
    dut.rb_cal_req.value = 1
    dut.rb_we.value = 1
    dut.rb_addr.value = CAL_SHADOW + 0x8
    dut.rb_wdata.value = 0x0000AAAA12345678
    dut.rb_wstrb.value = 0xFF
    await RisingEdge(dut.clk)
    dut.rb_cal_req.value = 0
    await ReadOnly()
    assert int(dut.copy_busy.value), "the copy did not start with the write"
    await RisingEdge(dut.clk)
    await bench.access(CAL_SHADOW + 0x8)
    bench.model.commit()

    # Writes and a table read issued during the copy wait until it ends
    late = [
        (CAL_SHADOW + 0x100, 0x7FFF1234, 0xFF),
        (OPTABLE + 32 * 5, 0x1111, 0xFF),
        (OPTABLE + 32 * 5 + 8, 0x2222, 0xFF),
        (OPTABLE + 32 * 5 + 16, 0x3333, 0xFF),
        (OPTABLE + 32 * 5 + 24, 0x4444, 0x0F),
    ]
    assert int(dut.copy_busy.value)
    first = True
    for address, data, strb in late:
        waited = await bench.write(address, data, strb)
        if first:
            assert waited >= COPY_CYCLES - 20, f"write during the copy acknowledged after {waited} cycles"
            first = False
    await bench.check_read(OPTABLE + 32 * 5 + 24)
    await bench.check_read(CAL_SHADOW + 0x100)
    await bench.check_active()
    await bench.check_table([5, 6])
    assert int(dut.tone_freq.value) >> 32 & 0xFFFFFFFF == 0x12345678

    # A table read during a copy waits and returns the shadow entry
    bench.request_commit()
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert int(dut.copy_busy.value)
    _, waited = await bench.access(OPTABLE + 32 * 5 + 8)
    assert waited > 100
    await bench.check_read(OPTABLE + 32 * 5 + 8)
    bench.model.commit()
    await bench.check_active()
    await bench.check_table([5])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def opcode_reads_every_cycle(dut):
    """Issue reads one entry a cycle with data the cycle after, between commits."""
    bench = Bench(dut)
    await bench.reset()
    await bench.load_table(range(ENTRIES))
    await bench.commit()
    order = list(range(ENTRIES))
    bench.rng.shuffle(order)
    await bench.check_table(order)
    await bench.load_table(bench.rng.sample(range(ENTRIES), 40))
    await bench.check_table(order)
    await bench.commit()
    await bench.check_table(order * 2)
    assert bench.op_reads >= 4 * ENTRIES


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_acknowledge_carries_no_data(dut):
    """A register-bus write is acknowledged with zero read data, on the shadow and table windows."""
    bench = Bench(dut)
    await bench.reset()
    await bench.load_registers(random_calibration(bench.rng))
    addresses = [CAL_SHADOW + 8 * index for index in range(0, 0x100, 7)]
    addresses += [OPTABLE + 8 * index for index in range(0, 64)]
    for address in addresses:
        value = bench.rng.getrandbits(64) | 1
        bench.model.write(address, value, 0xFF)
        data, _ = await bench.access(address, value)
        assert data == 0, f"write to 0x{address:05x} acknowledged with data 0x{data:016x}"
    for address in addresses[:8]:
        await bench.check_read(address)
