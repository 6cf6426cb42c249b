import pytest

from rqc_model import asm, isa
from rqc_model.isa import HALT_ILLEGAL, HALT_INSN, HALT_SPAD, KIND_ADVANCE, KIND_HALT, KIND_MASK, KIND_OP, KIND_SHOT


def run(source, **kwargs):
    return isa.run_program(asm.assemble(source, {"X": 0x20}), **kwargs)


def test_alu_and_immediates():
    core, result = run(
        """
        ADDI r1, r0, -5
        ADDI r2, r0, 3
        ADD  r3, r1, r2
        SUB  r4, r2, r1
        SLT  r5, r1, r2
        SLTU r6, r1, r2
        SRA  r7, r1, r2
        SRL  r8, r1, r2
        SLL  r9, r2, r2
        ANDI r10, r1, 0xff00
        ORI  r11, r0, 0x8000
        XORI r12, r1, 0xffff
        SLTI r13, r1, -4
        SLTIU r14, r2, -1
        LUI  r15, 0xabcd
        SLLI r16, r2, 31
        SRAI r17, r16, 31
        ADDI r0, r0, 7
        XOR  r18, r1, r2
        AND  r19, r1, r2
        OR   r20, r1, r2
        HALT
        """
    )
    r = core.regs
    assert result.halt_cause == HALT_INSN
    assert r[3] == 0xFFFFFFFE and r[4] == 8
    assert r[5] == 1 and r[6] == 0
    assert r[7] == 0xFFFFFFFF and r[8] == 0x1FFFFFFF and r[9] == 24
    assert r[10] == 0xFF00 and r[11] == 0x8000 and r[12] == 0xFFFF0004
    assert r[13] == 1 and r[14] == 1 and r[15] == 0xABCD0000
    assert r[16] == 0x80000000 and r[17] == 0xFFFFFFFF and core.read(0) == 0
    assert r[18] == 0xFFFFFFFB ^ 3
    assert r[19] == 3 and r[20] == 0xFFFFFFFB


@pytest.mark.parametrize("count,expected", [(0, 1), (1, 1), (3, 3), (7, 7)])
def test_loop_runs_n_times(count, expected):
    core, _ = run(
        f"""
        LSET lc2, {count}
    body: ADDI r1, r1, 1
        LOOP lc2, body
        LGET r2, lc2
        HALT
        """
    )
    assert core.regs[1] == expected
    assert core.regs[2] == 0


def test_branches_and_jumps():
    core, _ = run(
        """
        ADDI r1, r0, -1
        ADDI r2, r0, 1
        BLT  r1, r2, signed
        ADDI r10, r0, 1
    signed: BLTU r1, r2, wrong
        BGEU r1, r2, ok1
    wrong: ADDI r11, r0, 1
    ok1: BNE r1, r1, wrong
        BEQ r2, r2, ok2
        ADDI r12, r0, 1
    ok2: BGE r2, r1, ok3
        ADDI r13, r0, 1
    ok3: JAL r5, sub
        ADDI r6, r0, 9
        HALT
    sub: JALR r0, r5, 0
        """
    )
    r = core.regs
    assert r[10] == 0 and r[11] == 0 and r[12] == 0 and r[13] == 0
    assert r[5] == 13 and r[6] == 9


def test_scratchpad_and_errors():
    core, result = run(
        """
        ADDI r1, r0, 0x55
        SW   r1, 4092(r0)
        LW   r2, 4092(r0)
        SW   r1, 4096(r0)
        HALT
        """
    )
    assert core.spad[1023] == 0x55 and core.regs[2] == 0x55
    assert result.halt_cause == HALT_SPAD and result.halt_pc == 3
    core, result = run("ADDI r1, r0, 2\nLW r2, 0(r1)\nHALT")
    assert result.halt_cause == HALT_SPAD and core.regs[2] == 0
    core, result = run("ADDI r1, r0, -4\nSW r1, 0(r1)\nHALT")
    assert result.halt_cause == HALT_SPAD


@pytest.mark.parametrize(
    "word",
    [
        0x0B << 26,
        (0x00 << 26) | 10,
        (0x00 << 26) | (1 << 4),
        (0x07 << 26) | (1 << 5),
        (0x0A << 26) | (1 << 16),
        (0x3E << 26),
    ],
)
def test_illegal_instructions_halt(word):
    core, result = isa.run_program([asm.alu_imm("ADDI", 1, 0, 1), word, asm.halt()])
    assert result.halt_cause == HALT_ILLEGAL
    assert result.halt_pc == 1
    assert all(entry.kind != KIND_HALT for entry in result.fifo)


def test_fifo_stream_and_fmr():
    calls = []

    def provider(qubit, position):
        calls.append((qubit, position))
        return 0x0301

    core, result = run(
        """
        QMASK m3, 0x00f0
        ADDI r4, r0, 0x1234
        QMASKR m4, r4
        QBUNDLE 2, 100
        X m3
        X 0x0001 if q2
        QWAITR r4
        QSHOT
        FMR r7, q5
        SW r7, 0(r0)
        HALT
        """,
        fmr=provider,
    )
    kinds = [(entry.kind, entry.data) for entry in result.fifo]
    assert kinds == [
        (KIND_MASK, 0x300F0),
        (KIND_MASK, 0x41234),
        (KIND_ADVANCE, 100),
        (KIND_OP, asm.operation(0x20, mask_register=3)),
        (KIND_OP, asm.operation(0x20, mask=1, cond=True, polarity=1, qubit=2)),
        (KIND_ADVANCE, 0x1234),
        (KIND_SHOT, 0),
        (KIND_HALT, 0),
    ]
    assert calls == [(5, 7)]
    assert core.spad[0] == 0x0301


def test_state_kept_across_runs():
    core = isa.Core(asm.assemble("ADDI r1, r1, 1\nHALT"))
    core.run(0)
    core.run(0)
    assert core.regs[1] == 2
    core.reset()
    assert core.regs[1] == 0
