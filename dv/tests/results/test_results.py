"""Results unit test: result registers, record FIFO, credits and shots."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from rqc_model.top import Record

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 500

QUBITS = 16
TONES = 8
DEPTH = 32
BASE = 0x04000
RECORD_LO = BASE + 0x100
RECORD_HI = BASE + 0x108
RECORD_COUNT = BASE + 0x110
SHOT_COUNT = BASE + 0x118
RECORD_DROPS = BASE + 0x138
HISTOGRAM = 0x06000
CORE_RUNNING = 1


def result_addr(q):
    return BASE + 8 * q


class Expected:
    """Results behaviour as the specification gives it."""

    def __init__(self):
        self.rst()

    def rst(self):
        self.results = [0] * QUBITS
        self.fifo = []
        self.staged = []
        self.in_flight = 0
        self.line_shots = [0, 0]
        self.parity_base = [0, 0]
        self.shot_count = 0
        self.version = 0
        self.drops = 0

    def core_reset(self):
        self.results = [0] * QUBITS
        self.staged = []
        self.in_flight = 0
        closed = min(self.line_shots)
        self.line_shots = [closed, closed]
        self.parity_base = [closed, closed]

    def parity(self, line, ahead=0):
        """Shot parity of a window in the open shot of its feedline, or the next one."""
        return (self.line_shots[line] - self.parity_base[line] + ahead) & 1

    @property
    def free(self):
        return DEPTH - len(self.fifo) - len(self.staged) - self.in_flight

    def report(self, reports):
        """reports: {qubit: dict(bit, late, gap, time, record, record_gap, mask, credit)} of one cycle.

        The record tone's report builds the record. When the record tone ran,
        the bits are those of the reports in the cycle on its mask's tones with
        the same mask, which are the window's running tones. Otherwise the
        window ran on no tone and has no bits. Late is the record tone's and
        gap the window's, from record_gap.
        """
        for q, r in sorted(reports.items()):
            seq = ((self.results[q] >> 8) + 1) & 0xFF
            self.results[q] = r["bit"] | r["late"] << 1 | r["gap"] << 2 | seq << 8
        for q, r in sorted(reports.items()):
            if r["record"] and not r["credit"]:
                self.drops += 1
            if not (r["record"] and r["credit"]):
                continue
            line = q // TONES
            bits = 0
            if not (r["late"] or r["gap"]):
                for t in range(TONES):
                    other = reports.get(TONES * line + t)
                    if r["mask"] >> t & 1 and other is not None and other["mask"] == r["mask"]:
                        bits |= other["bit"] << t
            self.staged.append(Record(r["time"], self.version, r["mask"], bits, r["late"], r["record_gap"], line,
                                      self.line_shots[line] + r.get("ahead", 0)))
            self.in_flight -= 1

    def markers(self, lines):
        for line in lines:
            self.line_shots[line] += 1
        self.shot_count = min(self.line_shots)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = Expected()
        self.cycle_reports = {}
        self.cycle_markers = []
        self.cycle_takes = 0
        self.cycle_pop = False
        # a step's inputs are on the ports and wait for the clock
        self.open = False
        self.steps = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        self.idle_inputs()
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        self.model.rst()

    def idle_inputs(self):
        dut = self.dut
        for name in ("res_valid", "res_bit", "res_late", "res_gap", "res_time", "res_record_next",
                     "res_record_gap_next", "res_mask", "res_credit", "res_shot", "res_marker", "res_marker_shot",
                     "credit_take",
                     "rb_res_req", "rb_we", "rb_addr", "test_mode", "res_i", "res_q", "res_leaked"):
            getattr(dut, name).value = 0
        # the core runs, so no snapshot boundary is moved by a drained block
        dut.core_state.value = CORE_RUNNING
        dut.drained.value = 0
        dut.version.value = self.model.version if hasattr(self, "model") else 0

    def drive_reports(self, reports, markers=(), takes=0):
        """Present one cycle of readout reports, markers and credit takes, all but the record flags."""
        dut = self.dut
        valid = bit = late = gap = credit = shot = 0
        time = mask = 0
        for q, r in reports.items():
            shot |= self.model.parity(q // TONES, r.get("ahead", 0)) << q
            valid |= 1 << q
            bit |= r["bit"] << q
            late |= r["late"] << q
            gap |= r["gap"] << q
            credit |= r["credit"] << q
            time |= (r["time"] & ((1 << 48) - 1)) << (48 * q)
            mask |= r["mask"] << (8 * q)
        dut.res_valid.value = valid
        dut.res_bit.value = bit
        dut.res_late.value = late
        dut.res_gap.value = gap
        dut.res_credit.value = credit
        dut.res_time.value = time
        dut.res_mask.value = mask
        dut.res_shot.value = shot
        dut.res_marker.value = sum(1 << l for l in markers)
        dut.res_marker_shot.value = sum(self.model.parity(l) << l for l in markers)
        dut.credit_take.value = takes

    def drive_record_flags(self, reports):
        """Present the record flags of the reports of the next cycle, as readout sends them."""
        record = record_gap = 0
        for q, r in reports.items():
            record |= r["record"] << q
            record_gap |= r["record_gap"] << q
        self.dut.res_record_next.value = record
        self.dut.res_record_gap_next.value = record_gap

    async def step(self, reports=None, markers=(), takes=0):
        """One clock cycle with the given inputs; the model takes them at once.

        Readout sends the record flags a cycle ahead of their reports, so a
        step leaves its inputs on the ports, and the next step adds the flags
        of its own reports to them before the clock edge that takes them.
        Every other bench call first clocks the open step with no flags, and
        the ports go idle after the edge that takes a step unless another
        step follows it. A step whose reports carry flags while no step is
        open first clocks an idle cycle with the flags alone.
        """
        reports = reports or {}
        self.drive_record_flags(reports)
        if self.open or any(r["record"] or r["record_gap"] for r in reports.values()):
            await FallingEdge(self.dut.clk)
        self.drive_record_flags({})
        self.drive_reports(reports, markers, takes)
        self.open = True
        self.steps += 1
        cocotb.start_soon(self.idle_after(self.steps))
        self.model.in_flight += bin(takes).count("1")
        if reports:
            self.model.report(reports)
        if markers:
            self.model.markers(markers)

    async def idle_after(self, step):
        await FallingEdge(self.dut.clk)
        if self.open and self.steps == step:
            self.drive_reports({}, (), 0)
            self.open = False

    async def close(self):
        """Clock the open step, if any, and idle the readout ports."""
        if self.open:
            await FallingEdge(self.dut.clk)
            self.drive_reports({}, (), 0)
            self.open = False

    async def drain(self, cycles=40):
        await self.close()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        # staged records have reached the FIFO
        self.model.fifo.extend(self.model.staged)
        self.model.staged = []

    async def access(self, addr, write=False):
        await self.close()
        dut = self.dut
        dut.rb_res_req.value = 1
        dut.rb_we.value = int(write)
        dut.rb_addr.value = addr
        await FallingEdge(dut.clk)
        dut.rb_res_req.value = 0
        for wait in range(4):
            if int(dut.rb_res_ack.value):
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError(f"no acknowledge for {addr:#x}")
        value = int(dut.rb_res_rdata.value)
        await FallingEdge(dut.clk)
        return value

    async def read_record(self):
        low = await self.access(RECORD_LO)
        high = await self.access(RECORD_HI)
        value = high << 64 | low
        if self.model.fifo:
            expected = self.model.fifo.pop(0)
            assert value >> 127 == 1, f"valid bit clear in {value:#x}"
            assert Record.decode(value) == expected, f"{Record.decode(value)} != {expected}"
        else:
            assert value == 0, f"empty FIFO read {value:#x}"
        return value

    async def check_counts(self):
        count = await self.access(RECORD_COUNT)
        held = count & 0x3F
        free = (count >> 8) & 0x3F
        assert held == len(self.model.fifo), f"held {held}, expected {len(self.model.fifo)}"
        assert free == self.model.free, f"free {free}, expected {self.model.free}"
        assert int(self.dut.credits_free.value) == self.model.free
        shots = await self.access(SHOT_COUNT)
        assert shots == self.model.shot_count, f"shots {shots}, expected {self.model.shot_count}"
        drops = await self.access(RECORD_DROPS)
        assert drops == self.model.drops, f"record drops {drops}, expected {self.model.drops}"

    async def check_results(self):
        for q in range(QUBITS):
            value = await self.access(result_addr(q))
            assert value == self.model.results[q], f"RESULT[{q}] {value:#x}, expected {self.model.results[q]:#x}"
            port = (int(self.dut.result_reg.value) >> (16 * q)) & 0xFFFF
            assert port == self.model.results[q]


def window(record=1, mask=1, credit=1, bit=0, late=0, gap=0, time=0, ahead=0, record_gap=None):
    """One tone's report. ahead=1 puts the window in the shot after its feedline's open one.

    record_gap, the window's gap flag, defaults to the tone's own.
    """
    return dict(record=record, mask=mask, credit=credit, bit=bit, late=late, gap=gap, time=time, ahead=ahead,
                record_gap=gap if record_gap is None else record_gap)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def result_register_timing(dut):
    """A report writes its register at the end of the report cycle, seen from the next."""
    bench = Bench(dut)
    await bench.start()
    assert int(dut.result_reg.value) == 0
    dut.res_valid.value = 1 << 5
    dut.res_bit.value = 1 << 5
    dut.res_gap.value = 1 << 5
    # not yet visible in the report cycle itself
    await RisingEdge(dut.clk)
    assert (int(dut.result_reg.value) >> 80) & 0xFFFF == 0
    await FallingEdge(dut.clk)
    assert (int(dut.result_reg.value) >> 80) & 0xFFFF == 0x0105
    bench.idle_inputs()
    bench.model.report({5: window(record=0, credit=0, bit=1, gap=1)})
    for seq in range(2, 300):
        q = seq % QUBITS
        await bench.step({q: window(record=0, credit=0, bit=seq & 1, late=(seq >> 1) & 1)})
    await bench.check_results()
    await bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def record_order(dut):
    """Records carry the window fields and leave in report order."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    bench.model.version = 0x1234
    dut.version.value = 0x1234
    for n in range(20):
        line = rng.randint(0, 1)
        tones = rng.sample(range(TONES), rng.randint(1, 4))
        mask = sum(1 << t for t in tones)
        time = rng.getrandbits(48)
        await bench.step(takes=1 << line)
        reports = {TONES * line + t: window(record=int(t == min(tones)), mask=mask,
                                            bit=rng.randint(0, 1), time=time) for t in tones}
        await bench.step(reports)
        await bench.step()
    await bench.drain()
    await bench.check_counts()
    while bench.model.fifo:
        await bench.read_record()
    await bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def many_records_one_cycle(dut):
    """Sixteen records in one cycle and sixteen in the next all arrive in tone order."""
    bench = Bench(dut)
    await bench.start()
    for _ in range(DEPTH // 2):
        await bench.step(takes=0b11)
    for burst in range(2):
        reports = {q: window(mask=1 << (q % TONES), bit=(q + burst) & 1, time=1000 * burst + q)
                   for q in range(QUBITS)}
        await bench.step(reports)
    assert int(dut.credits_free.value) == 0
    await bench.drain()
    await bench.check_counts()
    for _ in range(DEPTH):
        await bench.read_record()
    await bench.check_counts()
    await bench.check_results()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def split_window_records(dut):
    """Windows whose muted tone reports after the others: each record holds every tone of its window.

    On feedline 0 a two-tone window runs on tone 0 and waits gap-muted on
    tone 1, whose earlier window reports with it. On feedline 1 a three-tone
    late window waits on its middle tone while its other tones report, and a
    three-tone window waits gap-muted on its lowest tone, so its record tone
    is the next one.
    """
    bench = Bench(dut)
    await bench.start()
    for _ in range(3):
        await bench.step(takes=0b11)
    await bench.step(takes=0b01)
    await bench.step({0: window(mask=0b11, bit=1, time=400, record_gap=1),
                      1: window(mask=0b10, bit=1, time=100)})
    await bench.step({1: window(record=0, mask=0b11, gap=1, time=400)})
    await bench.step({8: window(mask=0b111, late=1, time=50, record_gap=1),
                      10: window(record=0, mask=0b111, late=1, time=50, record_gap=1)})
    await bench.step()
    await bench.step({12: window(mask=0b111000, bit=1, time=900, record_gap=1),
                      13: window(record=0, mask=0b111000, bit=1, time=900, record_gap=1)})
    await bench.step({8: window(mask=0b1, bit=1, time=300),
                      9: window(record=0, mask=0b111, late=1, gap=1, time=50)})
    await bench.step({11: window(record=0, mask=0b111000, gap=1, time=900)})
    await bench.drain()
    await bench.check_counts()
    records = []
    while bench.model.fifo:
        records.append(Record.decode(await bench.read_record()))
    assert [(r.tones, r.bits, r.late, r.gap) for r in records] == [
        (0b11, 0b01, 0, 1), (0b10, 0b10, 0, 0), (0b111, 0, 1, 1), (0b111000, 0b110000, 0, 1), (0b1, 0b1, 0, 0)
    ], records
    await bench.check_counts()
    await bench.check_results()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def empty_read(dut):
    """An empty FIFO reads zero, pops nothing, and the next record is intact."""
    bench = Bench(dut)
    await bench.start()
    assert await bench.read_record() == 0
    assert await bench.access(RECORD_HI) == 0
    await bench.check_counts()
    await bench.step(takes=1)
    await bench.step({3: window(mask=0b1000, bit=1, time=77)})
    await bench.drain()
    await bench.read_record()
    assert await bench.read_record() == 0
    await bench.check_counts()
    # unlisted offsets, the histogram window and writes read zero
    assert await bench.access(BASE + 0x128) == 0
    assert await bench.access(HISTOGRAM + 0x10) == 0
    assert await bench.access(RECORD_HI, write=True) == 0
    await bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def credits(dut):
    """Credits leave with issue and come back when the host pops."""
    bench = Bench(dut)
    await bench.start()
    await bench.check_counts()
    for _ in range(5):
        await bench.step(takes=0b01)
    await bench.step(takes=0b11)
    await bench.check_counts()
    assert int(dut.credits_free.value) == DEPTH - 7
    # a window issued without a credit reports but writes no record
    await bench.step({9: window(mask=0b10, credit=0, bit=1, time=5)})
    for q in range(7):
        line = 0 if q < 6 else 1
        await bench.step({TONES * line + q % TONES: window(mask=1 << (q % TONES), bit=q & 1, time=q)})
    await bench.drain()
    await bench.check_counts()
    for _ in range(3):
        await bench.read_record()
    await bench.check_counts()
    assert int(dut.credits_free.value) == DEPTH - 4


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset(dut):
    """A core reset keeps the records, drops windows in flight and recomputes credits."""
    bench = Bench(dut)
    await bench.start()
    for n in range(6):
        await bench.step(takes=0b01)
        await bench.step({n: window(mask=1 << n, bit=1, time=100 + n)})
    await bench.step(markers=(0, 1))
    await bench.step(markers=(0,))
    await bench.drain()
    # four more windows in flight, and one reported but still staged
    for _ in range(4):
        await bench.step(takes=0b10)
    await bench.step(takes=0b01)
    bench.drive_reports({2: window(mask=0b100, bit=1, time=999)})
    await FallingEdge(dut.clk)
    bench.drive_reports({})
    dut.core_rst_n.value = 0
    bench.model.core_reset()
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.core_rst_n.value = 1
    # the first cycle after the reset answers
    await bench.check_counts()
    assert int(dut.credits_free.value) == DEPTH - 6
    await bench.check_results()
    for _ in range(6):
        await bench.read_record()
    await bench.check_counts()
    # records after the reset start from the closed shot count
    await bench.step(takes=0b01)
    await bench.step({1: window(mask=0b10, time=7)})
    await bench.drain()
    await bench.read_record()
    await bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def shots(dut):
    """A shot closes when both feedlines have passed its marker."""
    bench = Bench(dut)
    await bench.start()
    await bench.step(markers=(0,))
    await bench.step(markers=(0,))
    await bench.check_counts()
    assert bench.model.shot_count == 0
    await bench.step(markers=(1,))
    await bench.check_counts()
    await bench.step(markers=(0, 1))
    await bench.step(markers=(1,))
    await bench.check_counts()
    assert bench.model.shot_count == 3
    await bench.step(takes=0b11)
    await bench.step({0: window(mask=1, time=1), 8: window(mask=1, time=2)})
    await bench.drain()
    await bench.read_record()
    await bench.read_record()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_in_traffic(dut):
    """rst_n in mid-traffic clears everything and the port answers in the first cycle after."""
    bench = Bench(dut)
    await bench.start()
    for n in range(4):
        await bench.step(takes=0b11)
        await bench.step({n: window(mask=1 << n, time=n), 8 + n: window(mask=1 << n, time=n)})
    dut.rst_n.value = 0
    dut.core_rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.core_rst_n.value = 1
    bench.model.rst()
    await bench.check_counts()
    await bench.check_results()
    assert await bench.read_record() == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_traffic(dut):
    """Random reports, markers, takes and host reads against the expected behaviour."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(2024)
    owed = [0, 0]
    for n in range(1500):
        action = rng.random()
        takes = 0
        for line in range(2):
            if rng.random() < 0.2 and bench.model.free - bin(takes).count("1") > 0:
                takes |= 1 << line
        reports = {}
        for line in range(2):
            if rng.random() < 0.3:
                tones = [t for t in range(TONES) if rng.random() < 0.3] or [rng.randrange(TONES)]
                mask = sum(1 << t for t in tones)
                credited = owed[line] > 0 and rng.random() < 0.9
                if credited:
                    owed[line] -= 1
                time = rng.getrandbits(48)
                ahead = int(rng.random() < 0.3)
                late = int(rng.random() < 0.05)
                gaps = {t: int(rng.random() < 0.05) for t in tones}
                running = [t for t in tones if not (late or gaps[t])]
                record = min(running) if running else min(tones)
                for t in tones:
                    muted = late or gaps[t]
                    reports[TONES * line + t] = window(record=int(t == record), mask=mask,
                                                       credit=int(credited), bit=0 if muted else rng.randint(0, 1),
                                                       late=late, gap=gaps[t], time=time, ahead=ahead,
                                                       record_gap=int(any(gaps.values())))
        markers = tuple(l for l in range(2) if rng.random() < 0.02)
        await bench.step(reports, markers, takes)
        for line in range(2):
            owed[line] += takes >> line & 1
        if action < 0.05:
            await bench.drain(cycles=34)
            for _ in range(rng.randint(0, 6)):
                await bench.read_record()
            await bench.check_counts()
    await bench.drain()
    while bench.model.fifo:
        await bench.read_record()
    await bench.check_counts()
    await bench.check_results()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def record_shot_ahead(dut):
    """A window of the next shot that reports before or with the closing marker carries the next shot index."""
    bench = Bench(dut)
    await bench.start()
    await bench.step(takes=0b11)
    await bench.step(takes=0b11)
    await bench.step(takes=0b01)
    await bench.step({1: window(mask=0b10, time=10, ahead=1)})
    await bench.step({0: window(mask=0b1, time=5)}, markers=(1,))
    await bench.step({2: window(mask=0b100, time=20, ahead=1), 9: window(mask=0b10, time=11, ahead=1)},
                     markers=(0,))
    await bench.step({8: window(mask=0b1, time=12, ahead=1)}, markers=(1,))
    await bench.drain()
    shots = [Record.decode(await bench.read_record()).shot for _ in range(5)]
    assert shots == [1, 0, 1, 2, 2], shots
    await bench.check_counts()
