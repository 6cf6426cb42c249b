"""Encoder and small assembler for test programs and opcode-table entries."""

import re
from dataclasses import dataclass

# Major opcodes
MAJOR = {
    "ALU": 0x00,
    "ADDI": 0x01,
    "ANDI": 0x02,
    "ORI": 0x03,
    "XORI": 0x04,
    "SLTI": 0x05,
    "SLTIU": 0x06,
    "SLLI": 0x07,
    "SRLI": 0x08,
    "SRAI": 0x09,
    "LUI": 0x0A,
    "LW": 0x10,
    "SW": 0x11,
    "BEQ": 0x18,
    "BNE": 0x19,
    "BLT": 0x1A,
    "BGE": 0x1B,
    "BLTU": 0x1C,
    "BGEU": 0x1D,
    "JAL": 0x1E,
    "JALR": 0x1F,
    "LSET": 0x20,
    "LSETR": 0x21,
    "LOOP": 0x22,
    "LGET": 0x23,
    "FMR": 0x28,
    "QBUNDLE": 0x30,
    "QWAITR": 0x31,
    "QMASK": 0x32,
    "QMASKR": 0x33,
    "QSHOT": 0x34,
    "HALT": 0x3F,
}

ALU_FUNCT = {
    "ADD": 0,
    "SUB": 1,
    "AND": 2,
    "OR": 3,
    "XOR": 4,
    "SLT": 5,
    "SLTU": 6,
    "SLL": 7,
    "SRL": 8,
    "SRA": 9,
}


def _field(value, width, name):
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name}={value} does not fit in {width} bits")
    return value


def _imm16(value):
    if not -(1 << 15) <= value < (1 << 16):
        raise ValueError(f"immediate {value} does not fit in 16 bits")
    return value & 0xFFFF


def _word(major, rd=0, rs1=0, low=0):
    return (
        (major << 26)
        | (_field(rd, 5, "rd") << 21)
        | (_field(rs1, 5, "rs1") << 16)
        | low
    )


# Classical instructions


def alu(funct, rd, rs1, rs2):
    if isinstance(funct, str):
        funct = ALU_FUNCT[funct.upper()]
    return _word(MAJOR["ALU"], rd, rs1, (_field(rs2, 5, "rs2") << 11) | _field(funct, 4, "funct"))


def alu_imm(name, rd, rs1, imm):
    return _word(MAJOR[name.upper()], rd, rs1, _imm16(imm))


def shift_imm(name, rd, rs1, shamt):
    return _word(MAJOR[name.upper()], rd, rs1, _field(shamt, 5, "shamt"))


def lui(rd, imm):
    return _word(MAJOR["LUI"], rd, 0, _imm16(imm))


def lw(rd, offset, rs1):
    return _word(MAJOR["LW"], rd, rs1, _imm16(offset))


def sw(rs2, offset, rs1):
    return _word(MAJOR["SW"], rs2, rs1, _imm16(offset))


def branch(name, rs1, rs2, offset):
    return _word(MAJOR[name.upper()], rs1, rs2, _imm16(offset))


def jal(rd, offset):
    if not -(1 << 20) <= offset < (1 << 20):
        raise ValueError(f"JAL offset {offset} does not fit in 21 bits")
    return (MAJOR["JAL"] << 26) | (_field(rd, 5, "rd") << 21) | (offset & 0x1FFFFF)


def jalr(rd, rs1, imm):
    return _word(MAJOR["JALR"], rd, rs1, _imm16(imm))


def lset(counter, value):
    return _word(MAJOR["LSET"], _field(counter, 2, "lc"), 0, _field(value, 16, "imm16"))


def lsetr(counter, rs1):
    return _word(MAJOR["LSETR"], _field(counter, 2, "lc"), rs1)


def loop(counter, offset):
    return _word(MAJOR["LOOP"], _field(counter, 2, "lc"), 0, _imm16(offset))


def lget(rd, counter):
    return _word(MAJOR["LGET"], rd, _field(counter, 2, "lc"))


def fmr(rd, qubit):
    return _word(MAJOR["FMR"], rd, 0, _field(qubit, 4, "qubit"))


def halt():
    return MAJOR["HALT"] << 26


# Quantum instructions


def qbundle(count, wait):
    if not 1 <= count <= 4:
        raise ValueError(f"bundle of {count} operations")
    return (MAJOR["QBUNDLE"] << 26) | ((count - 1) << 24) | _field(wait, 24, "wait")


def qwaitr(rs1):
    return _word(MAJOR["QWAITR"], 0, rs1)


def qmask(register, value):
    return (MAJOR["QMASK"] << 26) | (_field(register, 3, "m") << 21) | _field(value, 16, "imm16")


def qmaskr(register, rs1):
    return (MAJOR["QMASKR"] << 26) | (_field(register, 3, "m") << 21) | (_field(rs1, 5, "rs1") << 16)


def qshot():
    return MAJOR["QSHOT"] << 26


def operation(opcode, mask=None, mask_register=None, cond=False, own=False, polarity=0, qubit=0):
    """Operation word. Give either an immediate mask or a mask register."""
    if (mask is None) == (mask_register is None):
        raise ValueError("give exactly one of mask and mask_register")
    word = _field(opcode, 8, "opcode") << 24
    if mask is not None:
        word |= (1 << 23) | (_field(mask, 16, "mask") << 7)
    else:
        word |= _field(mask_register, 3, "mask register") << 7
    if cond:
        word |= 1 << 6
        if own:
            word |= 1 << 5
        word |= _field(polarity, 1, "polarity") << 4
        word |= _field(qubit, 4, "qubit")
    return word


# Opcode-table entry

# COND_SET values; 3 is reserved and acts as COND_SET_1
COND_SET_1 = 0
COND_SET_2 = 1
COND_SET_12 = 2
COND_SET_RESERVED = 3


@dataclass
class OpEntry:
    """One 256-bit opcode-table entry, field names as in the specification."""

    xy_pulse_en: int = 0
    xy_phase_en: int = 0
    flux_en: int = 0
    ro_en: int = 0
    acq_en: int = 0
    cond_set: int = 0
    xy_phase: int = 0
    xy_start: int = 0
    xy_len: int = 0
    xy_amp: int = 0
    xy_flat: int = 0
    flux_start: int = 0
    flux_len: int = 0
    flux_amp: int = 0
    flux_flat: int = 0
    ro_start: int = 0
    ro_len: int = 0
    ro_amp: int = 0
    ro_flat: int = 0
    acq_len: int = 0
    acq_wstart: int = 0
    acq_delay: int = 0

    # (low bit, width) of every field
    LAYOUT = {
        "xy_pulse_en": (0, 1),
        "xy_phase_en": (1, 1),
        "flux_en": (2, 1),
        "ro_en": (3, 1),
        "acq_en": (4, 1),
        "cond_set": (5, 2),
        "xy_phase": (16, 16),
        "xy_start": (32, 11),
        "xy_len": (48, 12),
        "xy_amp": (64, 16),
        "xy_flat": (80, 12),
        "flux_start": (96, 11),
        "flux_len": (112, 12),
        "flux_amp": (128, 16),
        "flux_flat": (144, 12),
        "ro_start": (160, 11),
        "ro_len": (176, 12),
        "ro_amp": (192, 16),
        "ro_flat": (208, 12),
        "acq_len": (224, 12),
        "acq_wstart": (236, 10),
        "acq_delay": (246, 10),
    }

    def encode(self):
        value = 0
        for name, (low, width) in self.LAYOUT.items():
            value |= _field(getattr(self, name), width, name) << low
        return value

    @classmethod
    def decode(cls, value):
        return cls(**{name: (value >> low) & ((1 << width) - 1) for name, (low, width) in cls.LAYOUT.items()})

    def to_bytes(self):
        return self.encode().to_bytes(32, "little")


def entry_value(entry):
    """Accept an OpEntry or a 256-bit integer and return the integer."""
    return entry.encode() if isinstance(entry, OpEntry) else int(entry)


# Text assembler

_REGISTER = re.compile(r"^r(\d+)$", re.IGNORECASE)
_MASK_REGISTER = re.compile(r"^m([0-7])$", re.IGNORECASE)
_LOOP_COUNTER = re.compile(r"^lc([0-3])$", re.IGNORECASE)
_QUBIT = re.compile(r"^q(\d+)$", re.IGNORECASE)
_MEMORY = re.compile(r"^(.+)\((r\d+)\)$", re.IGNORECASE)


class AsmError(ValueError):
    pass


def _reg(text):
    match = _REGISTER.match(text)
    if not match or int(match.group(1)) > 31:
        raise AsmError(f"bad register {text!r}")
    return int(match.group(1))


def _num(text, symbols):
    if text in symbols:
        return symbols[text]
    try:
        return int(text, 0)
    except ValueError as error:
        raise AsmError(f"bad number {text!r}") from error


def _prefixed(pattern, text, what):
    match = pattern.match(text)
    if not match:
        raise AsmError(f"bad {what} {text!r}")
    return int(match.group(1))


def assemble(source, opcodes=None, symbols=None):
    """Assemble program text into a list of 32-bit words.

    One instruction per line; ``;`` or ``#`` starts a comment and ``name:``
    defines a label. Branch, JAL and LOOP targets may be labels (the offset is
    taken from the instruction's own address). A leading ``0x000  c8000001``
    listing column pair is skipped, so the specification's listings assemble
    as they are. Inside a bundle the words are operations, written as
    ``NAME MASK [if|ifnot QUBIT]`` where NAME is a key of ``opcodes`` (or a
    number), MASK is ``mK`` or an immediate, and QUBIT is ``qN`` or ``own``.
    """
    opcodes = {name.upper(): code for name, code in (opcodes or {}).items()}
    symbols = dict(symbols or {})
    lines = []
    for raw in source.splitlines():
        text = re.split(r"[;#]", raw, maxsplit=1)[0].strip()
        text = re.sub(r"^0x[0-9a-fA-F]+\s+[0-9a-fA-F]{8}\s+", "", text)
        while True:
            match = re.match(r"^([A-Za-z_]\w*):\s*(.*)$", text)
            if not match:
                break
            symbols[match.group(1)] = len(lines)
            text = match.group(2)
        if text:
            lines.append(text)

    words = []
    pending_ops = 0
    for address, text in enumerate(lines):
        parts = text.split(None, 1)
        mnemonic = parts[0].upper()
        operands = [item.strip() for item in parts[1].split(",")] if len(parts) > 1 else []
        if pending_ops:
            words.append(_assemble_operation(mnemonic, operands, opcodes, symbols))
            pending_ops -= 1
            continue
        word = _assemble_insn(mnemonic, operands, address, symbols)
        if mnemonic == "QBUNDLE":
            pending_ops = ((word >> 24) & 3) + 1
        words.append(word)
    if pending_ops:
        raise AsmError("program ends inside a bundle")
    return words


def _assemble_operation(mnemonic, operands, opcodes, symbols):
    if mnemonic in opcodes:
        opcode = opcodes[mnemonic]
    else:
        opcode = _num(mnemonic.lower(), symbols)
    if len(operands) != 1:
        raise AsmError(f"operation {mnemonic} needs one mask operand")
    tokens = operands[0].split()
    mask_text = tokens[0]
    kwargs = {}
    if _MASK_REGISTER.match(mask_text):
        kwargs["mask_register"] = _prefixed(_MASK_REGISTER, mask_text, "mask register")
    else:
        kwargs["mask"] = _num(mask_text, symbols)
    if len(tokens) > 1:
        if len(tokens) != 3 or tokens[1].lower() not in ("if", "ifnot"):
            raise AsmError(f"bad condition in {operands[0]!r}")
        kwargs["cond"] = True
        kwargs["polarity"] = 1 if tokens[1].lower() == "if" else 0
        if tokens[2].lower() == "own":
            kwargs["own"] = True
        else:
            kwargs["qubit"] = _prefixed(_QUBIT, tokens[2], "qubit")
    return operation(opcode, **kwargs)


def _offset(text, address, symbols):
    if text in symbols:
        return symbols[text] - address
    return _num(text, symbols)


def _assemble_insn(mnemonic, ops, address, symbols):
    def need(count):
        if len(ops) != count:
            raise AsmError(f"{mnemonic} takes {count} operands, got {ops}")

    if mnemonic in ALU_FUNCT:
        need(3)
        return alu(mnemonic, _reg(ops[0]), _reg(ops[1]), _reg(ops[2]))
    if mnemonic in ("ADDI", "ANDI", "ORI", "XORI", "SLTI", "SLTIU"):
        need(3)
        return alu_imm(mnemonic, _reg(ops[0]), _reg(ops[1]), _num(ops[2], symbols))
    if mnemonic in ("SLLI", "SRLI", "SRAI"):
        need(3)
        return shift_imm(mnemonic, _reg(ops[0]), _reg(ops[1]), _num(ops[2], symbols))
    if mnemonic == "LUI":
        need(2)
        return lui(_reg(ops[0]), _num(ops[1], symbols))
    if mnemonic in ("LW", "SW"):
        need(2)
        match = _MEMORY.match(ops[1].replace(" ", ""))
        if not match:
            raise AsmError(f"bad memory operand {ops[1]!r}")
        offset = _num(match.group(1), symbols)
        base = _reg(match.group(2))
        return (lw if mnemonic == "LW" else sw)(_reg(ops[0]), offset, base)
    if mnemonic in ("BEQ", "BNE", "BLT", "BGE", "BLTU", "BGEU"):
        need(3)
        return branch(mnemonic, _reg(ops[0]), _reg(ops[1]), _offset(ops[2], address, symbols))
    if mnemonic == "JAL":
        need(2)
        return jal(_reg(ops[0]), _offset(ops[1], address, symbols))
    if mnemonic == "JALR":
        need(3)
        return jalr(_reg(ops[0]), _reg(ops[1]), _num(ops[2], symbols))
    if mnemonic == "LSET":
        need(2)
        return lset(_prefixed(_LOOP_COUNTER, ops[0], "loop counter"), _num(ops[1], symbols))
    if mnemonic == "LSETR":
        need(2)
        return lsetr(_prefixed(_LOOP_COUNTER, ops[0], "loop counter"), _reg(ops[1]))
    if mnemonic == "LOOP":
        need(2)
        return loop(_prefixed(_LOOP_COUNTER, ops[0], "loop counter"), _offset(ops[1], address, symbols))
    if mnemonic == "LGET":
        need(2)
        return lget(_reg(ops[0]), _prefixed(_LOOP_COUNTER, ops[1], "loop counter"))
    if mnemonic == "FMR":
        need(2)
        return fmr(_reg(ops[0]), _prefixed(_QUBIT, ops[1], "qubit"))
    if mnemonic == "QBUNDLE":
        need(2)
        wait = ops[1]
        if wait.lower().startswith("wait"):
            wait = wait[4:].strip()
        return qbundle(_num(ops[0], symbols), _num(wait, symbols))
    if mnemonic == "QWAITR":
        need(1)
        return qwaitr(_reg(ops[0]))
    if mnemonic == "QMASK":
        need(2)
        return qmask(_prefixed(_MASK_REGISTER, ops[0], "mask register"), _num(ops[1], symbols))
    if mnemonic == "QMASKR":
        need(2)
        return qmaskr(_prefixed(_MASK_REGISTER, ops[0], "mask register"), _reg(ops[1]))
    if mnemonic == "QSHOT":
        need(0)
        return qshot()
    if mnemonic == "HALT":
        need(0)
        return halt()
    if mnemonic == ".WORD":
        need(1)
        return _num(ops[0], symbols) & 0xFFFFFFFF
    raise AsmError(f"unknown mnemonic {mnemonic}")
