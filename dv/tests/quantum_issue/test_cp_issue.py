"""The classical pipeline and quantum issue together, from fetch to queue write."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from rqc_model import asm, isa
from rqc_model.issue import Issue, QueueEvent
from test_quantum_issue import MEAS, X90, Z90, Z180, Z270, make_table, partition
from issue_env import REBASE_SAMPLES

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 100

CLOCK_PS = 2780


class Bench:
    """Program RAM, opcode table, always-ready queues and results that follow issue."""

    def __init__(self, dut, program, table, complete_delay=0):
        self.dut = dut
        self.program = {address: word for address, word in enumerate(program)}
        self.table = [entry.encode() for entry in table]
        self.complete_delay = complete_delay
        self.cycle = 0
        self.timebase = 0x2000
        self.writes = []
        self.fetches = []
        self.halt_cycle = None
        self.run_cycle = None
        self.run_timebase = None
        self._prog = 0
        self._op = 0
        self._run = 0
        self.completed = [0] * 16
        self.pending = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        for name in ("run_pulse", "stop_pulse", "start_pc", "prog_rd_data", "spad_rdata", "op_rd_data",
                     "result_reg"):
            getattr(dut, name).value = 0
        dut.m_q_ready.value = (1 << 24) - 1
        dut.m_q_spare.value = (1 << 24) - 1
        dut.m_q_release.value = 0
        dut.timebase.value = self.timebase
        # Low first, so that the gate latches see the reset enable before the
        # first rising edge of a test that follows another
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        cocotb.start_soon(self._loop())

    async def _loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.timebase += 4
            dut.timebase.value = self.timebase
            dut.prog_rd_data.value = self._prog
            dut.op_rd_data.value = self._op
            dut.run_pulse.value = self._run
            if self._run:
                self.run_cycle = self.cycle
                self.run_timebase = self.timebase
            self._run = 0
            dut.result_reg.value = sum(
                ((count & 0xFF) << 8 | (count & 1)) << (16 * qubit) for qubit, count in enumerate(self.completed))
            await ReadOnly()
            if int(dut.prog_rd_en.value):
                self.fetches.append(self.cycle)
                self._prog = self.program.get(int(dut.prog_rd_addr.value), 0)
            if int(dut.op_rd_en.value):
                self._op = self.table[int(dut.op_rd_addr.value)]
            valid = int(dut.m_q_valid.value)
            if valid:
                entries = int(dut.m_q_entry.value)
                self.writes.append((self.cycle, {lane: (entries >> (128 * lane)) & ((1 << 128) - 1)
                                                 for lane in range(24) if valid >> lane & 1}))
            if int(dut.halt_pulse.value):
                self.halt_cycle = self.cycle
            # Results catch up with the issued counts after a delay
            issued = int(dut.issued_count.value)
            for qubit in range(16):
                target = (issued >> (8 * qubit)) & 0xFF
                if target != self.completed[qubit] & 0xFF:
                    self.pending.append((self.cycle + self.complete_delay, qubit))
            for item in list(self.pending):
                if item[0] <= self.cycle:
                    self.pending.remove(item)
                    qubit = item[1]
                    if self.completed[qubit] & 0xFF != (issued >> (8 * qubit)) & 0xFF:
                        self.completed[qubit] += 1

    async def run_to_halt(self, limit=50000):
        self._run = 1
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.halt_cycle is not None and int(self.dut.issue_idle.value):
                return
        raise AssertionError("program did not halt with issue idle")


def expected_steps(program, table, cursor, results=None):
    _, result = isa.run_program(program, fmr=results or isa.fixed_results({}))
    model = Issue(table, cursor=cursor)
    model.expand(result.fifo)
    return [step for step in model.steps if step.events], result


def compare(bench, steps):
    faults = []
    for index, (step, (cycle, written)) in enumerate(zip(steps, bench.writes)):
        if sorted(written) != sorted(event.lane for event in step.events):
            faults.append(f"step {index}: lanes {sorted(written)}")
            break
        for event in step.events:
            if not event.matches(written[event.lane]):
                faults.append(f"step {index} lane {event.lane}: got "
                              f"{QueueEvent.decode(event.lane, written[event.lane])}, expected {event}")
    if len(steps) != len(bench.writes):
        faults.append(f"{len(bench.writes)} steps written, expected {len(steps)}")
    return faults


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def layer_rate_from_fetch(dut):
    """Straight-line layers of one mask write and a four-operation bundle, six words each."""
    rng = random.Random(23)
    layers = 150
    lines = []
    for _ in range(layers):
        masks = partition(rng, 4)
        codes = [Z90, Z180, Z270]
        rng.shuffle(codes)
        register = rng.randrange(8)
        lines += [f"QMASK m{register}, {masks[0]:#x}", "QBUNDLE 4, 26", f"{codes[0]:#x} m{register}",
                  f"{codes[1]:#x} {masks[1]:#x}", f"{codes[2]:#x} {masks[2]:#x}", f"{X90:#x} {masks[3]:#x}"]
    lines.append("HALT")
    program = asm.assemble("\n".join(lines))
    table = make_table()
    bench = Bench(dut, program, table)
    await bench.start()
    await bench.run_to_halt()
    steps, _ = expected_steps(program, table, bench.run_timebase + REBASE_SAMPLES)
    faults = compare(bench, steps)
    assert not faults, "\n".join(faults[:10])
    starts = [cycle for index, (cycle, _) in enumerate(bench.writes) if index % 4 == 0]
    per_layer = (starts[-10] - starts[10]) / (len(starts) - 20)
    latency = bench.writes[0][0] - bench.fetches[0]
    dut._log.info("from fetch: %.2f cycles per layer, first queue write %d cycles after the first fetch",
                  per_layer, latency)
    assert per_layer <= 6.0, f"{per_layer:.2f} cycles per layer from fetch, target 6"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def measure_and_fetch(dut):
    """FMR waits for issue to expand the measurement and for its result, then branches on it."""
    text = """
        QBUNDLE 2, 40
        0x10 0x0003
        0x01 0x0100
        FMR r1, q0
        FMR r2, q1
        ANDI r3, r1, 1
        BEQ r3, r0, 2
        QBUNDLE 1, 8
        0x01 0x0001
        LSET lc0, 3
        L: QBUNDLE 1, 4
        0x10 0x0002
        FMR r4, q1
        ADD r5, r5, r4
        LOOP lc0, L
        SW r5, 0(r0)
        HALT
    """
    program = asm.assemble(text)
    table = make_table()
    bench = Bench(dut, program, table, complete_delay=30)
    await bench.start()
    await bench.run_to_halt()

    core_ref = []

    def results(qubit, position):
        # Completed counts follow issued counts; the bit is the count's low bit
        model = Issue(table, cursor=0)
        model.expand(core_ref[-1].fifo[:position])
        count = model.issued[qubit]
        return (count & 0xFF) << 8 | (count & 1)

    def run_model():
        core = isa.Core(program, None, results)
        core_ref.append(core)
        return core, core.run()

    core, result = run_model()
    model = Issue(table, cursor=bench.run_timebase + REBASE_SAMPLES)
    model.expand(result.fifo)
    faults = compare(bench, [step for step in model.steps if step.events])
    regs = [int(dut.u_classical.u_regfile.regs_reg[index].value) for index in range(1, 6)]
    expected = [core.read(index) for index in range(1, 6)]
    if regs != expected:
        faults.append(f"registers r1-r5 {regs}, expected {expected}")
    assert not faults, "\n".join(faults[:10])
