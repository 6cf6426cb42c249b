"""Random programs for the classical pipeline that always terminate.

Branches and jumps only go forward to block boundaries, loops have small
counts and straight bodies, and the program ends with HALT or, now and then,
with an error that halts the core.
"""

import random

from rqc_model import asm

MEAS_OPCODE = 0x10
WORK_REGS = list(range(1, 12))
ALU_NAMES = ["ADD", "SUB", "AND", "OR", "XOR", "SLT", "SLTU", "SLL", "SRL", "SRA"]
IMM_NAMES = ["ADDI", "ANDI", "ORI", "XORI", "SLTI", "SLTIU"]
SHIFT_NAMES = ["SLLI", "SRLI", "SRAI"]
BRANCH_NAMES = ["BEQ", "BNE", "BLT", "BGE", "BLTU", "BGEU"]
JUMP_REG = 30
BASE_REG = 29


class Generator:
    def __init__(self, seed, quantum=True, fmr=True):
        self.rng = random.Random(seed)
        self.quantum = quantum
        self.fmr = fmr

    def reg(self):
        return self.rng.choice(WORK_REGS)

    def imm(self):
        choice = self.rng.random()
        if choice < 0.3:
            return self.rng.randrange(-16, 16)
        if choice < 0.5:
            return self.rng.choice([-32768, 32767, -1, 0x7FFF, 0x4000])
        return self.rng.randrange(-32768, 32768)

    def simple(self):
        """One block of straight-line instructions, as assembler text."""
        rng = self.rng
        pick = rng.random()
        if pick < 0.25:
            return [f"{rng.choice(ALU_NAMES)} r{self.reg()}, r{self.reg()}, r{self.reg()}"]
        if pick < 0.40:
            name = rng.choice(IMM_NAMES)
            value = self.imm() if name in ("ADDI", "SLTI", "SLTIU") else rng.randrange(0, 65536)
            return [f"{name} r{self.reg()}, r{self.reg()}, {value}"]
        if pick < 0.45:
            return [f"{rng.choice(SHIFT_NAMES)} r{self.reg()}, r{self.reg()}, {rng.randrange(32)}"]
        if pick < 0.50:
            return [f"LUI r{self.reg()}, {rng.randrange(65536)}"]
        if pick < 0.62:
            word = rng.randrange(0, 1024)
            return [f"LW r{self.reg()}, {4 * word}(r0)"]
        if pick < 0.72:
            word = rng.randrange(0, 1024)
            return [f"SW r{self.reg()}, {4 * word}(r0)"]
        if pick < 0.76:
            base = rng.randrange(0, 1024)
            offset = rng.randrange(-base, 1024 - base)
            op = rng.choice(["LW", "SW"])
            return [f"ADDI r{BASE_REG}, r0, {4 * base}", f"{op} r{self.reg()}, {4 * offset}(r{BASE_REG})"]
        if pick < 0.80:
            return [f"LGET r{self.reg()}, lc{rng.randrange(4)}"]
        if self.quantum and pick < 0.95:
            return self.quantum_block()
        if self.fmr and pick < 0.98:
            return [f"FMR r{self.reg()}, q{rng.randrange(16)}"]
        return [f"ADDI r{self.reg()}, r{self.reg()}, {self.imm()}"]

    def operation_word(self):
        rng = self.rng
        opcode = MEAS_OPCODE if rng.random() < 0.3 else rng.randrange(256)
        mask = f"{rng.randrange(1, 65536):#x}" if rng.random() < 0.5 else f"m{rng.randrange(8)}"
        text = f"{opcode:#x} {mask}"
        if rng.random() < 0.3:
            target = "own" if rng.random() < 0.3 else f"q{rng.randrange(16)}"
            text += f" {rng.choice(['if', 'ifnot'])} {target}"
        return text

    def quantum_block(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.5:
            count = rng.randrange(1, 5)
            lines = [f"QBUNDLE {count}, {rng.randrange(1 << 24)}"]
            return lines + [self.operation_word() for _ in range(count)]
        if pick < 0.65:
            return [f"QMASK m{rng.randrange(8)}, {rng.randrange(65536)}"]
        if pick < 0.75:
            return [f"QMASKR m{rng.randrange(8)}, r{self.reg()}"]
        if pick < 0.9:
            return [f"QWAITR r{self.reg()}"]
        return ["QSHOT"]

    def program(self, blocks=120):
        """Assembler text of a random program."""
        rng = self.rng
        items = []
        counter = 0
        while len(items) < blocks:
            pick = rng.random()
            if pick < 0.08:
                items.append(("branch", rng.choice(BRANCH_NAMES), self.reg(), self.reg(), rng.randrange(1, 4)))
            elif pick < 0.10:
                items.append(("jal", self.reg(), rng.randrange(1, 4)))
            elif pick < 0.12:
                items.append(("jalr", self.reg(), rng.randrange(1, 4)))
            elif pick < 0.18:
                counter = (counter + 1) % 4
                outer = counter
                body = [self.simple() for _ in range(rng.randrange(1, 4))]
                if rng.random() < 0.4:
                    inner = (outer + 1) % 4
                    inner_body = [line for _ in range(rng.randrange(1, 3)) for line in self.simple()]
                    body.append([f"LSET lc{inner}, {rng.randrange(0, 4)}"])
                    body.append(inner_body + [f"LOOP lc{inner}, -{len(inner_body)}"])
                if rng.random() < 0.3:
                    setup = [f"ADDI r{BASE_REG}, r0, {rng.randrange(0, 4)}", f"LSETR lc{outer}, r{BASE_REG}"]
                else:
                    setup = [f"LSET lc{outer}, {rng.randrange(0, 4)}"]
                body_lines = [line for block in body for line in block]
                items.append(("block", setup + body_lines + [f"LOOP lc{outer}, -{len(body_lines)}"]))
            else:
                items.append(("block", self.simple()))

        # Lay out blocks, then fill in forward targets at block starts
        starts = []
        address = 0
        for item in items:
            starts.append(address)
            address += 2 if item[0] == "jalr" else (1 if item[0] in ("branch", "jal") else len(item[1]))
        end = address
        starts.append(end)
        lines = []
        for index, item in enumerate(items):
            here = starts[index]
            if item[0] == "block":
                lines += item[1]
                continue
            skip = item[-1]
            target = starts[min(index + 1 + skip, len(items))]
            if item[0] == "branch":
                _, name, first, second, _ = item
                lines.append(f"{name} r{first}, r{second}, {target - here}")
            elif item[0] == "jal":
                lines.append(f"JAL r{item[1]}, {target - here}")
            else:
                lines.append(f"ADDI r{JUMP_REG}, r0, {target}")
                lines.append(f"JALR r{item[1]}, r{JUMP_REG}, 0")

        ending = rng.random()
        if ending < 0.05:
            lines.append(".WORD 0x3c000000")
        elif ending < 0.10:
            lines.append(f".WORD {asm.alu(0, 1, 2, 3) | 0xC:#x}")
        elif ending < 0.15:
            lines.append(f"SW r1, {rng.choice([4096, 4094, -4, 2])}(r0)")
        lines.append("HALT")
        return "\n".join(lines)
