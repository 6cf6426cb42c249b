"""Results unit test of three-state results: RESULT and result_reg holding the state, records with leaked bits."""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from rqc_model.top import Record
from test_results import QUBITS, TONES, WATCHDOG_US, Bench, Expected, result_addr

LEAKED_BIT = 3


class StateExpected(Expected):
    """The release 1.1 expectation with the state: bit 0 is state 1, bit 3 and the record's leaked bit state 2."""

    def report(self, reports):
        for q, r in sorted(reports.items()):
            assert not (r["bit"] and r["leaked"]), f"qubit {q} reports states 1 and 2 at once"
            seq = ((self.results[q] >> 8) + 1) & 0xFF
            self.results[q] = r["bit"] | r["late"] << 1 | r["gap"] << 2 | r["leaked"] << LEAKED_BIT | seq << 8
        for q, r in sorted(reports.items()):
            if r["record"] and not r["credit"]:
                self.drops += 1
            if not (r["record"] and r["credit"]):
                continue
            line = q // TONES
            bits = leaked = 0
            if not (r["late"] or r["gap"]):
                for t in range(TONES):
                    other = reports.get(TONES * line + t)
                    if r["mask"] >> t & 1 and other is not None and other["mask"] == r["mask"]:
                        bits |= other["bit"] << t
                        leaked |= other["leaked"] << t
            self.staged.append(Record(r["time"], self.version, r["mask"], bits, r["late"], r["record_gap"], line,
                                      self.line_shots[line] + r.get("ahead", 0), leaked))
            self.in_flight -= 1


class StateBench(Bench):
    def __init__(self, dut):
        super().__init__(dut)
        self.model = StateExpected()

    def idle_inputs(self):
        super().idle_inputs()
        self.dut.res_leaked.value = 0

    def drive_reports(self, reports, markers=(), takes=0):
        super().drive_reports(reports, markers, takes)
        self.dut.res_leaked.value = sum(r["leaked"] << q for q, r in reports.items())


def window(record=1, mask=1, credit=1, state=0, late=0, gap=0, time=0, ahead=0, record_gap=None):
    """One tone's report in state 0, 1 or 2."""
    return dict(record=record, mask=mask, credit=credit, bit=int(state == 1), leaked=int(state == 2), late=late,
                gap=gap, time=time, ahead=ahead, record_gap=gap if record_gap is None else record_gap)


async def started(dut):
    bench = StateBench(dut)
    await bench.start()
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def leaked_result_register(dut):
    """A state-2 report sets bit 3 alone, seen from the cycle after the report, in RESULT and result_reg."""
    bench = await started(dut)
    dut.res_valid.value = 1 << 6
    dut.res_leaked.value = 1 << 6
    await RisingEdge(dut.clk)
    assert (int(dut.result_reg.value) >> 96) & 0xFFFF == 0
    await FallingEdge(dut.clk)
    assert (int(dut.result_reg.value) >> 96) & 0xFFFF == 0x0108
    bench.idle_inputs()
    bench.model.report({6: window(record=0, credit=0, state=2)})
    await bench.check_results()

    # every state on every qubit, with the flags, and a later state that replaces the leaked bit
    rng = random.Random(31)
    for n in range(3 * QUBITS * 4):
        q = n % QUBITS
        state = (n // QUBITS) % 3
        await bench.step({q: window(record=0, credit=0, state=state, late=rng.randint(0, 1))})
        if n % 17 == 0:
            await bench.check_results()
    reports = {q: window(record=0, credit=0, state=rng.randrange(3)) for q in range(QUBITS)}
    await bench.step(reports)
    await bench.check_results()
    assert any(value >> LEAKED_BIT & 1 for value in bench.model.results)
    await bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def records_carry_leaked_bits(dut):
    """Records hold state 1 in the result bits and state 2 in the leaked bits of every tone of the window."""
    bench = await started(dut)
    rng = random.Random(32)
    bench.model.version = 0x0BAD
    dut.version.value = 0x0BAD
    # 28 windows and the two below stay within the 32 credits
    for n in range(28):
        line = rng.randint(0, 1)
        tones = rng.sample(range(TONES), rng.randint(1, TONES))
        mask = sum(1 << t for t in tones)
        time = rng.getrandbits(48)
        await bench.step(takes=1 << line)
        reports = {TONES * line + t: window(record=int(t == min(tones)), mask=mask, state=rng.randrange(3), time=time)
                   for t in tones}
        await bench.step(reports)
    # every tone leaked, in one cycle on both feedlines
    await bench.step(takes=0b11)
    await bench.step({q: window(record=int(q % TONES == 0), mask=0xFF, state=2, time=q // TONES) for q in range(QUBITS)})
    await bench.drain()
    await bench.check_counts()
    records = []
    while bench.model.fifo:
        records.append(Record.decode(await bench.read_record()))
    assert records[-2].leaked == 0xFF and records[-1].leaked == 0xFF
    assert all(record.bits & record.leaked == 0 for record in records)
    assert any(record.bits and record.leaked for record in records)
    await bench.check_counts()
    await bench.check_results()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def muted_tones_have_no_leaked_bit(dut):
    """A tone muted in the window has both bits clear, also when its earlier window reports leaked with it."""
    bench = await started(dut)
    for _ in range(4):
        await bench.step(takes=0b11)
    # tone 1 reports its earlier leaked window in the cycle tone 0 builds the record of the two-tone window
    await bench.step({0: window(mask=0b11, state=2, time=400, record_gap=1),
                      1: window(mask=0b10, state=2, time=100)})
    await bench.step({1: window(record=0, mask=0b11, gap=1, time=400)})
    # a late window on three tones of feedline 1 reports muted on all, another runs on tones 3 to 5
    await bench.step({8: window(mask=0b111, late=1, time=50), 9: window(record=0, mask=0b111, late=1, time=50),
                      10: window(record=0, mask=0b111, late=1, time=50)})
    await bench.step({11: window(mask=0b111000, state=2, time=900, record_gap=1),
                      13: window(record=0, mask=0b111000, state=1, time=900, record_gap=1)})
    await bench.step({12: window(record=0, mask=0b111000, gap=1, time=900)})
    await bench.drain()
    records = []
    while bench.model.fifo:
        records.append(Record.decode(await bench.read_record()))
    assert [(r.tones, r.bits, r.leaked, r.late, r.gap) for r in records] == [
        (0b11, 0, 0b01, 0, 1), (0b10, 0, 0b10, 0, 0), (0b111, 0, 0, 1, 0), (0b111000, 0b100000, 0b001000, 0, 1)
    ], records
    await bench.check_counts()
    await bench.check_results()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def resets_clear_the_state(dut):
    """A core reset and rst_n clear bit 3 with the rest of the result registers, and records in the FIFO keep theirs."""
    bench = await started(dut)
    for q in range(QUBITS):
        await bench.step(takes=1 << (q // TONES))
        await bench.step({q: window(mask=1 << (q % TONES), state=2 - q % 3, time=q)})
    await bench.drain()
    await bench.check_results()
    dut.core_rst_n.value = 0
    bench.model.core_reset()
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.core_rst_n.value = 1
    await bench.check_results()
    assert int(dut.result_reg.value) == 0
    for _ in range(QUBITS):
        await bench.read_record()
    await bench.step({4: window(record=0, credit=0, state=2)})
    dut.rst_n.value = 0
    dut.core_rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.core_rst_n.value = 1
    bench.model.rst()
    await bench.check_results()
    await bench.check_counts()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_state_traffic(dut):
    """Random reports in all three states, markers, takes and host reads against the expectation."""
    bench = await started(dut)
    rng = random.Random(2025)
    owed = [0, 0]
    for n in range(1500):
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
                    reports[TONES * line + t] = window(record=int(t == record), mask=mask, credit=int(credited),
                                                       state=0 if muted else rng.randrange(3), late=late,
                                                       gap=gaps[t], time=time, ahead=ahead,
                                                       record_gap=int(any(gaps.values())))
        markers = tuple(l for l in range(2) if rng.random() < 0.02)
        await bench.step(reports, markers, takes)
        for line in range(2):
            owed[line] += takes >> line & 1
        if rng.random() < 0.05:
            await bench.drain(cycles=34)
            for _ in range(rng.randint(0, 6)):
                await bench.read_record()
            await bench.check_counts()
            await bench.check_results()
    await bench.drain()
    while bench.model.fifo:
        await bench.read_record()
    await bench.check_counts()
    await bench.check_results()
