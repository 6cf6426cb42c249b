"""Instruction-set simulator of the classical pipeline."""

from dataclasses import dataclass, field

PROGRAM_WORDS = 16384
SPAD_WORDS = 1024
NUM_REGISTERS = 32
NUM_LOOP_COUNTERS = 4
MASK32 = 0xFFFFFFFF
PC_MASK = PROGRAM_WORDS - 1

# Issue FIFO kinds
KIND_ADVANCE = 0
KIND_OP = 1
KIND_MASK = 2
KIND_SHOT = 3
KIND_HALT = 4
KIND_NAMES = {
    KIND_ADVANCE: "ADVANCE",
    KIND_OP: "OP",
    KIND_MASK: "MASK",
    KIND_SHOT: "SHOT",
    KIND_HALT: "HALT",
}

# Halt causes
HALT_INSN = 1
HALT_ILLEGAL = 2
HALT_SPAD = 3

# Core states
STOPPED = 0
RUNNING = 1
HALTED = 2


@dataclass
class FifoEntry:
    """One issue-FIFO entry in program order.

    ``slot`` counts the instruction words fetched in this run before the
    entry's own word, so the entry cannot reach issue before cycle
    ``RUN + slot``.
    """

    kind: int
    data: int
    pc: int
    slot: int

    def __repr__(self):
        return f"FifoEntry({KIND_NAMES[self.kind]}, 0x{self.data:x}, pc=0x{self.pc:x})"


@dataclass
class FmrRecord:
    pc: int
    slot: int
    qubit: int
    fifo_position: int
    value: int


@dataclass
class RunResult:
    fifo: list = field(default_factory=list)
    halt_cause: int = 0
    halt_pc: int = 0
    instructions: int = 0
    fmr: list = field(default_factory=list)


def sext16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x80000000 else value


class IsaError(RuntimeError):
    pass


class Core:
    """Architectural state of the classical pipeline and a program runner.

    ``fmr(qubit, fifo_position)`` supplies FMR values. It is called when FMR
    executes, after ``fifo_position`` entries have been handed to issue in
    this core's lifetime (``self.fifo`` holds them), and returns the 16-bit
    result register that the fetch must see once every operation before it
    has been expanded and the qubit's completed count equals its issued
    count. Registers, loop counters and the scratchpad are kept between
    runs, as they are across STOP, HALT and RUN.
    """

    def __init__(self, program=(), scratchpad=None, fmr=None):
        self.program = [0] * PROGRAM_WORDS
        for address, word in enumerate(program):
            self.program[address] = word & MASK32
        self.spad = [0] * SPAD_WORDS
        if scratchpad is not None:
            for address, word in enumerate(scratchpad):
                self.spad[address] = word & MASK32
        self.fmr = fmr
        self.fifo = []
        self.fmr_log = []
        self.reset()

    def reset(self):
        """Either reset: clears registers and loop counters."""
        self.regs = [0] * NUM_REGISTERS
        self.loops = [0] * NUM_LOOP_COUNTERS
        self.state = STOPPED
        self.pc = 0
        self.halt_cause = 0
        self.halt_pc = 0

    def read(self, register):
        return 0 if register == 0 else self.regs[register]

    def write(self, register, value):
        if register:
            self.regs[register] = value & MASK32

    def _push(self, kind, data, pc, slot=None):
        self.fifo.append(FifoEntry(kind, data & MASK32, pc, self._slots if slot is None else slot))

    def _halt(self, cause, pc):
        self.state = HALTED
        self.halt_cause = cause
        self.halt_pc = pc

    def run(self, start_pc=0, max_instructions=1_000_000):
        """Run from ``start_pc`` until the core halts; return the run's record."""
        first_entry = len(self.fifo)
        first_fmr = len(self.fmr_log)
        self.pc = start_pc & PC_MASK
        self.state = RUNNING
        self._count = 0
        self._slots = 0
        while self.state == RUNNING:
            if self._count >= max_instructions:
                raise IsaError(f"no halt after {max_instructions} instructions")
            self.step()
        return RunResult(
            fifo=self.fifo[first_entry:],
            halt_cause=self.halt_cause,
            halt_pc=self.halt_pc,
            instructions=self._count,
            fmr=self.fmr_log[first_fmr:],
        )

    def step(self):
        self._execute()
        self._count += 1
        self._slots += 1

    def _execute(self):
        pc = self.pc
        word = self.program[pc]
        major = word >> 26
        rd = (word >> 21) & 31
        rs1 = (word >> 16) & 31
        rs2 = (word >> 11) & 31
        imm = word & 0xFFFF
        simm = sext16(imm)
        next_pc = (pc + 1) & PC_MASK
        a = self.read(rs1)

        if major == 0x00:
            funct = word & 0xF
            if (word >> 4) & 0x7F or funct > 9:
                return self._illegal(pc)
            self.write(rd, alu_op(funct, a, self.read(rs2)))
        elif 0x01 <= major <= 0x06:
            if major == 0x01:
                value = a + simm
            elif major == 0x02:
                value = a & imm
            elif major == 0x03:
                value = a | imm
            elif major == 0x04:
                value = a ^ imm
            elif major == 0x05:
                value = int(signed32(a) < simm)
            else:
                value = int(a < (simm & MASK32))
            self.write(rd, value)
        elif 0x07 <= major <= 0x09:
            if imm >> 5:
                return self._illegal(pc)
            self.write(rd, alu_op({0x07: 7, 0x08: 8, 0x09: 9}[major], a, imm & 31))
        elif major == 0x0A:
            if rs1:
                return self._illegal(pc)
            self.write(rd, imm << 16)
        elif major in (0x10, 0x11):
            address = (a + simm) & MASK32
            if address > 4 * (SPAD_WORDS - 1) or address & 3:
                return self._halt(HALT_SPAD, pc)
            if major == 0x10:
                self.write(rd, self.spad[address >> 2])
            else:
                self.spad[address >> 2] = self.read(rd)
        elif 0x18 <= major <= 0x1D:
            x, y = self.read(rd), self.read(rs1)
            taken = {
                0x18: x == y,
                0x19: x != y,
                0x1A: signed32(x) < signed32(y),
                0x1B: signed32(x) >= signed32(y),
                0x1C: x < y,
                0x1D: x >= y,
            }[major]
            if taken:
                next_pc = (pc + simm) & PC_MASK
        elif major == 0x1E:
            offset = word & 0x1FFFFF
            if offset & 0x100000:
                offset -= 0x200000
            self.write(rd, (pc + 1) & PC_MASK)
            next_pc = (pc + offset) & PC_MASK
        elif major == 0x1F:
            self.write(rd, (pc + 1) & PC_MASK)
            next_pc = (a + simm) & PC_MASK
        elif major == 0x20:
            self.loops[rd & 3] = imm
        elif major == 0x21:
            self.loops[rd & 3] = a
        elif major == 0x22:
            counter = rd & 3
            if self.loops[counter]:
                self.loops[counter] -= 1
                if self.loops[counter]:
                    next_pc = (pc + simm) & PC_MASK
        elif major == 0x23:
            self.write(rd, self.loops[rs1 & 3])
        elif major == 0x28:
            qubit = word & 0xF
            if self.fmr is None:
                raise IsaError(f"FMR at 0x{pc:x} with no result provider")
            value = self.fmr(qubit, len(self.fifo)) & 0xFFFF
            self.fmr_log.append(FmrRecord(pc, self._slots, qubit, len(self.fifo), value))
            self.write(rd, value)
        elif major == 0x30:
            count = ((word >> 24) & 3) + 1
            self._push(KIND_ADVANCE, word & 0xFFFFFF, pc)
            for index in range(count):
                address = (pc + 1 + index) & PC_MASK
                self._push(KIND_OP, self.program[address], address, self._slots + 1 + index)
            self._slots += count
            next_pc = (pc + 1 + count) & PC_MASK
        elif major == 0x31:
            self._push(KIND_ADVANCE, a, pc)
        elif major == 0x32:
            self._push(KIND_MASK, (((word >> 21) & 7) << 16) | imm, pc)
        elif major == 0x33:
            self._push(KIND_MASK, (((word >> 21) & 7) << 16) | (a & 0xFFFF), pc)
        elif major == 0x34:
            self._push(KIND_SHOT, 0, pc)
        elif major == 0x3F:
            self._push(KIND_HALT, 0, pc)
            return self._halt(HALT_INSN, pc)
        else:
            return self._illegal(pc)

        self.pc = next_pc

    def _illegal(self, pc):
        self._halt(HALT_ILLEGAL, pc)


def alu_op(funct, a, b):
    shift = b & 31
    if funct == 0:
        return (a + b) & MASK32
    if funct == 1:
        return (a - b) & MASK32
    if funct == 2:
        return a & b
    if funct == 3:
        return a | b
    if funct == 4:
        return a ^ b
    if funct == 5:
        return int(signed32(a) < signed32(b))
    if funct == 6:
        return int(a < b)
    if funct == 7:
        return (a << shift) & MASK32
    if funct == 8:
        return a >> shift
    if funct == 9:
        return (signed32(a) >> shift) & MASK32
    raise IsaError(f"ALU funct {funct}")


def run_program(program, start_pc=0, scratchpad=None, fmr=None, max_instructions=1_000_000):
    """Run a program once on a fresh core and return (core, RunResult)."""
    core = Core(program, scratchpad, fmr)
    return core, core.run(start_pc, max_instructions)


def fixed_results(values):
    """FMR provider returning ``values[qubit]`` (a value or a list used in order)."""
    counters = {}

    def provide(qubit, _position):
        value = values.get(qubit, 0)
        if isinstance(value, (list, tuple)):
            index = counters.get(qubit, 0)
            counters[qubit] = index + 1
            return value[min(index, len(value) - 1)]
        return value

    return provide
