"""Testbench environment of the classical pipeline.

The testbench plays the program RAM, the scratchpad, the issue FIFO (with
random backpressure) and a small stand-in for quantum issue and results that
counts measurements and completes them after random delays. Inputs change on
the falling edge and outputs are read just before the rising edge, so every
input looks registered to the pipeline.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from rqc_model import isa

CLOCK_PS = 2780
MEAS_OPCODE = 0x10
SPAD_WORDS = 1024
NUM_QUBITS = 16


def result_value(qubit, count):
    """Result register of a qubit after ``count`` completed measurements."""
    if count == 0:
        return 0
    flags = (qubit * 5 + count * 3 + (count >> 2)) & 7
    return ((count & 0xFF) << 8) | flags


def measured_qubits(entries):
    """Measurement count per qubit made by a list of FIFO entries."""
    masks = [0] * 8
    counts = [0] * NUM_QUBITS
    for kind, data in entries:
        if kind == isa.KIND_MASK:
            masks[(data >> 16) & 7] = data & 0xFFFF
        elif kind == isa.KIND_OP and (data >> 24) == MEAS_OPCODE:
            mask = (data >> 7) & 0xFFFF if data >> 23 & 1 else masks[(data >> 7) & 7]
            for qubit in range(NUM_QUBITS):
                counts[qubit] += mask >> qubit & 1
    return counts


def model_fmr_provider(core_ref):
    """FMR values as the environment will produce them, for the ISA model."""

    def provide(qubit, position):
        entries = [(entry.kind, entry.data) for entry in core_ref[0].fifo[:position]]
        return result_value(qubit, measured_qubits(entries)[qubit])

    return provide


class ClassicalEnv:
    def __init__(self, dut, seed=1, ready_prob=0.7, expand_prob=0.5, complete_prob=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_prob = ready_prob
        self.expand_prob = expand_prob
        self.complete_prob = complete_prob
        self.program = {}
        self.spad = [0] * SPAD_WORDS
        self.cycle = 0
        self.entries = []
        self.entry_cycles = []
        self.pending = []
        self.expanded = []
        self.issued = [0] * NUM_QUBITS
        self.completed = [0] * NUM_QUBITS
        self.masks = [0] * 8
        self.halts = []
        self.errors = []
        self.run_cycles = []
        self.spad_writes = 0
        self.spad_reads = 0
        self.stall_cycles = 0
        self._run = 0
        self._stop = 0
        self._core_reset = 0
        self._full_reset = 0
        self._prog_data = 0
        self._spad_data = 0
        self._ready = 1

    # ------------------------------------------------------------ set-up

    def load(self, program, base=0):
        for offset, word in enumerate(program):
            self.program[(base + offset) & 0x3FFF] = word & 0xFFFFFFFF

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        dut.test_mode.value = 0
        self._drive_idle()
        # Starting low lets the clock gates take the reset enables before the
        # first edge of each test's clock
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        cocotb.start_soon(self._cycle_loop())
        await FallingEdge(dut.clk)

    def _drive_idle(self):
        dut = self.dut
        dut.run_pulse.value = 0
        dut.stop_pulse.value = 0
        dut.start_pc.value = 0
        dut.prog_rd_data.value = 0
        dut.spad_rdata.value = 0
        dut.m_qi_ready.value = 1
        dut.issue_idle.value = 1
        dut.issued_count.value = 0
        dut.result_reg.value = 0

    # ------------------------------------------------------------ per cycle

    async def _cycle_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.prog_rd_data.value = self._prog_data
            dut.spad_rdata.value = self._spad_data
            dut.run_pulse.value = self._run
            dut.stop_pulse.value = self._stop
            dut.core_rst_n.value = 0 if self._core_reset else 1
            dut.rst_n.value = 0 if self._full_reset else 1
            if self._core_reset:
                self._core_reset -= 1
            if self._full_reset:
                self._full_reset -= 1
            self._run = 0
            self._stop = 0
            ready = 1 if self.rng.random() < self.ready_prob else 0
            dut.m_qi_ready.value = ready
            dut.issue_idle.value = 0 if self.pending else 1
            dut.issued_count.value = sum((count & 0xFF) << (8 * qubit) for qubit, count in enumerate(self.issued))
            dut.result_reg.value = sum(
                result_value(qubit, count) << (16 * qubit) for qubit, count in enumerate(self.completed)
            )

            await ReadOnly()
            self._sample(ready)

    def _sample(self, ready):
        dut = self.dut
        if int(dut.prog_rd_en.value):
            self._prog_data = self.program.get(int(dut.prog_rd_addr.value), 0)
        if int(dut.spad_req.value):
            address = int(dut.spad_addr.value)
            if int(dut.spad_we.value):
                self.spad[address] = int(dut.spad_wdata.value)
                self.spad_writes += 1
            else:
                self._spad_data = self.spad[address]
                self.spad_reads += 1
        if int(dut.halt_pulse.value):
            self.halts.append((self.cycle, int(dut.halt_pc.value), int(dut.halt_cause.value)))

        # Stand-in for quantum issue and results
        if self.pending and self.rng.random() < self.expand_prob:
            kind, data = self.pending.pop(0)
            self.expanded.append((kind, data))
            if kind == isa.KIND_MASK:
                self.masks[(data >> 16) & 7] = data & 0xFFFF
            elif kind == isa.KIND_OP and (data >> 24) == MEAS_OPCODE:
                mask = (data >> 7) & 0xFFFF if data >> 23 & 1 else self.masks[(data >> 7) & 7]
                for qubit in range(NUM_QUBITS):
                    self.issued[qubit] += mask >> qubit & 1
        for qubit in range(NUM_QUBITS):
            if self.completed[qubit] < self.issued[qubit] and self.rng.random() < self.complete_prob:
                self.completed[qubit] += 1

        if int(dut.m_qi_valid.value) and ready:
            entry = (int(dut.m_qi_kind.value), int(dut.m_qi_data.value))
            self.entries.append(entry)
            self.entry_cycles.append(self.cycle)
            self.pending.append(entry)

    # ------------------------------------------------------------ control

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def run(self, start_pc=0, max_cycles=20000):
        """RUN at ``start_pc`` and wait for the halt; return the cycles taken."""
        self.dut.start_pc.value = start_pc
        self._run = 1
        await FallingEdge(self.dut.clk)
        first = self.cycle
        halts = len(self.halts)
        for _ in range(max_cycles):
            await FallingEdge(self.dut.clk)
            if len(self.halts) > halts:
                break
        else:
            raise AssertionError(f"no halt within {max_cycles} cycles")
        await self.settle()
        taken = self.halts[-1][0] - first
        self.run_cycles.append(taken)
        return taken

    async def settle(self, limit=2000):
        """Wait until the FIFO output, the stand-in issue and the pipeline are empty."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not int(self.dut.m_qi_valid.value) and not self.pending:
                break
        await self.cycles(4)

    def stop(self):
        self._stop = 1

    def core_reset(self, cycles=2, signal="core_rst_n"):
        if signal == "rst_n":
            # rst_n low also holds core_rst_n low, as the host port drives it
            self._full_reset = cycles
        self._core_reset = cycles

    # ------------------------------------------------------------ state

    def registers(self):
        regs = [0]
        for index in range(1, 32):
            regs.append(int(self.dut.u_regfile.regs_reg[index].value))
        return regs

    def loop_counters(self):
        return [int(self.dut.u_loop_counters.count_reg[index].value) for index in range(4)]

    def core_state(self):
        return int(self.dut.core_state.value)


def run_model(program, start_pc=0, spad=None, core=None):
    """Run the ISA model with the environment's FMR values."""
    ref = [None]
    if core is None:
        core = isa.Core(program, spad, model_fmr_provider(ref))
    ref[0] = core
    result = core.run(start_pc)
    return core, result


def compare(env, core, result, label=""):
    """Architectural state of the pipeline against the model; a list of faults."""
    faults = []
    regs = env.registers()
    for index in range(32):
        if regs[index] != core.read(index):
            faults.append(f"{label} r{index}: got {regs[index]:#x}, expected {core.read(index):#x}")
    loops = env.loop_counters()
    if loops != [value & 0xFFFFFFFF for value in core.loops]:
        faults.append(f"{label} loop counters: got {loops}, expected {core.loops}")
    for address in range(SPAD_WORDS):
        if env.spad[address] != core.spad[address]:
            faults.append(
                f"{label} scratchpad[{address}]: got {env.spad[address]:#x}, expected {core.spad[address]:#x}"
            )
    expected = [(entry.kind, entry.data) for entry in core.fifo]
    if env.entries != expected:
        for index, (got, want) in enumerate(zip(env.entries, expected)):
            if got != want:
                faults.append(f"{label} FIFO entry {index}: got {got}, expected {want}")
                break
        if len(env.entries) != len(expected):
            faults.append(f"{label} FIFO entries: got {len(env.entries)}, expected {len(expected)}")
    halt_pc, halt_cause = env.halts[-1][1:] if env.halts else (None, None)
    if (halt_pc, halt_cause) != (result.halt_pc, result.halt_cause):
        faults.append(f"{label} halt: got pc {halt_pc} cause {halt_cause}, "
                      f"expected pc {result.halt_pc} cause {result.halt_cause}")
    if env.core_state() != isa.HALTED:
        faults.append(f"{label} core state {env.core_state()} after the halt")
    return faults
