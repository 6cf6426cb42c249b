"""Classical pipeline unit tests against the instruction-set model.

Architectural results (registers, loop counters, scratchpad, the issue-FIFO
entry stream, halt PC and cause) come from the model in rqc_model.isa. Cycle
counts are checked as differences between two programs, against the timing
rules of the specification (one instruction a cycle, two stalls for a load
followed by its use, two cycles for a taken branch, n+1 cycles for a bundle).
"""

import cocotb
from cocotb.triggers import FallingEdge

from classical_env import MEAS_OPCODE, ClassicalEnv, compare, run_model
from program_gen import Generator
from rqc_model import asm, isa

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 400


async def check_program(env, text, label, start_pc=0, spad=None):
    program = asm.assemble(text)
    env.program = {}
    env.load(program)
    env.entries = []
    if spad is not None:
        env.spad = list(spad)
    model_spad = list(env.spad)
    await env.run(start_pc)
    core, result = run_model(program, start_pc, spad=model_spad)
    faults = compare(env, core, result, label)
    return faults, core


async def fresh_env(dut, **kwargs):
    env = ClassicalEnv(dut, **kwargs)
    await env.start()
    return env


def reset_registers(env):
    """A core reset so that each directed program starts from zeroed registers."""
    env.core_reset(2)


async def run_cases(dut, cases, **kwargs):
    env = await fresh_env(dut, **kwargs)
    faults = []
    for label, text in cases:
        reset_registers(env)
        await env.cycles(4)
        env.spad = [0] * len(env.spad)
        found, _ = await check_program(env, text, label)
        faults += found
    assert not faults, "\n".join(faults[:30])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def alu_and_immediates(dut):
    """Every ALU function and immediate form on edge values."""
    cases = []
    values = [0, 1, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x12345678, 31, 32]
    lines = []
    for index, value in enumerate(values):
        lines += [f"LUI r{index + 1}, {value >> 16}", f"ORI r{index + 1}, r{index + 1}, {value & 0xFFFF}"]
    for funct in ["ADD", "SUB", "AND", "OR", "XOR", "SLT", "SLTU", "SLL", "SRL", "SRA"]:
        body = list(lines)
        dest = 10
        for first in range(1, 9):
            for second in range(1, 9):
                body.append(f"{funct} r{dest}, r{first}, r{second}")
                body.append(f"SW r{dest}, {4 * (dest - 10)}(r0)")
                dest = 10 + (dest - 9) % 20
        cases.append((funct, "\n".join(body + ["HALT"])))
    for name in ["ADDI", "SLTI", "SLTIU"]:
        body = list(lines)
        for index in range(1, 9):
            for imm in [0, 1, -1, 32767, -32768, 5]:
                body.append(f"{name} r20, r{index}, {imm}")
                body.append(f"SW r20, {4 * (index * 8 + (imm & 7))}(r0)")
        cases.append((name, "\n".join(body + ["HALT"])))
    for name in ["ANDI", "ORI", "XORI"]:
        body = list(lines)
        for index in range(1, 9):
            for imm in [0, 1, 0xFFFF, 0x8000, 0x1234]:
                body.append(f"{name} r20, r{index}, {imm}")
                body.append(f"SW r20, {4 * (index * 8 + (imm & 7))}(r0)")
        cases.append((name, "\n".join(body + ["HALT"])))
    for name in ["SLLI", "SRLI", "SRAI"]:
        body = list(lines)
        for index in range(1, 9):
            for shift in [0, 1, 15, 31]:
                body.append(f"{name} r20, r{index}, {shift}")
                body.append(f"SW r20, {4 * (index * 8 + shift % 8)}(r0)")
        cases.append((name, "\n".join(body + ["HALT"])))
    cases.append(("r0", "ADDI r0, r0, 5\nADD r1, r0, r0\nLUI r0, 7\nADDI r2, r0, 1\nHALT"))
    await run_cases(dut, cases, ready_prob=1.0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def forwarding(dut):
    """A result used one, two, three and four instructions later, by every consumer."""
    consumers = [
        "ADD r9, r{src}, r8",
        "ADD r9, r8, r{src}",
        "ADDI r9, r{src}, 3",
        "SW r{src}, 12(r0)",
        "SW r8, 0(r{src})",
        "QWAITR r{src}",
        "QMASKR m3, r{src}",
        "LSETR lc2, r{src}",
        "BEQ r{src}, r8, 2",
        "BNE r8, r{src}, 2",
        "JALR r9, r{src}, 0",
    ]
    producers = [
        "ADDI r{src}, r0, 40",
        "LUI r{src}, 0",
        "LGET r{src}, lc0",
        "FMR r{src}, q3",
        "JAL r{src}, 1",
        "LW r{src}, 16(r0)",
    ]
    cases = []
    for producer in producers:
        for consumer in consumers:
            # JALR needs a producer whose value is the landing pad at 40
            if "JALR" in consumer and not producer.startswith(("ADDI", "LGET", "LW")):
                continue
            for distance in range(1, 5):
                lines = ["ADDI r8, r0, 40", "ADDI r1, r0, 40", "SW r1, 16(r0)", "LSET lc0, 40"]
                lines.append(producer.format(src=5))
                lines += ["ADDI r7, r7, 1"] * (distance - 1)
                lines.append(consumer.format(src=5))
                lines += ["ADDI r10, r10, 1", "ADDI r11, r11, 1", "ADDI r12, r12, 1", "SW r9, 20(r0)", "HALT"]
                cases.append((f"{producer} -> {consumer} at {distance}", "\n".join(lines)))
    # The target of JALR is 40, so place a landing pad there
    padded = []
    for label, text in cases:
        program = text.split("\n")
        program += ["HALT"] * (40 - len(program)) + ["ADDI r13, r13, 1", "SW r13, 24(r0)", "HALT"]
        padded.append((label, "\n".join(program)))
    await run_cases(dut, padded, ready_prob=0.8)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def loads_and_branches_in_load_shadow(dut):
    """Load followed by uses at each distance, and branches on a loaded value."""
    cases = []
    for distance in range(1, 4):
        for use in ["ADD r3, r1, r2", "ADD r3, r2, r1", "SW r1, 40(r0)", "LW r3, 0(r1)", "BEQ r1, r2, 2",
                    "BNE r1, r2, 2", "BLT r2, r1, 2", "JALR r4, r1, 0", "QWAITR r1", "LSETR lc1, r1"]:
            lines = ["ADDI r5, r0, 24", "SW r5, 8(r0)", "ADDI r2, r0, 24", "LW r1, 8(r0)"]
            lines += ["ADDI r6, r6, 1"] * (distance - 1)
            lines += [use, "ADDI r7, r7, 1", "ADDI r8, r8, 1", "SW r3, 44(r0)", "HALT"]
            lines += ["HALT"] * (24 - len(lines)) + ["ADDI r9, r9, 9", "LGET r10, lc1", "HALT"]
            cases.append((f"LW then {use} at {distance}", "\n".join(lines)))
    cases.append(("load to r0", "ADDI r1, r0, 9\nSW r1, 0(r0)\nLW r0, 0(r0)\nADD r2, r0, r1\nHALT"))
    cases.append(("back-to-back loads", "ADDI r1, r0, 4\nSW r1, 4(r0)\nLW r2, 4(r0)\nLW r3, 0(r2)\nLW r4, 0(r3)\n"
                  "ADD r5, r4, r3\nHALT"))
    await run_cases(dut, cases, ready_prob=0.9)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def branches_and_jumps(dut):
    """Every branch condition taken and not taken, JAL and JALR links."""
    pairs = [(0, 0), (1, 2), (2, 1), (0xFFFFFFFF, 1), (1, 0xFFFFFFFF), (0x80000000, 0x7FFFFFFF), (5, 5)]
    cases = []
    for name in ["BEQ", "BNE", "BLT", "BGE", "BLTU", "BGEU"]:
        lines = []
        for index, (first, second) in enumerate(pairs):
            lines += [f"LUI r1, {first >> 16}", f"ORI r1, r1, {first & 0xFFFF}",
                      f"LUI r2, {second >> 16}", f"ORI r2, r2, {second & 0xFFFF}",
                      f"{name} r1, r2, 3", f"ADDI r{10 + index}, r0, 1", f"ADDI r{20 + index}, r0, 1",
                      f"ADDI r{3}, r3, 1"]
        cases.append((name, "\n".join(lines + ["HALT"])))
    cases.append(("backward branch", "ADDI r1, r0, 5\nL: ADDI r2, r2, 3\nADDI r1, r1, -1\nBNE r1, r0, L\nHALT"))
    cases.append(("JAL and JALR", "JAL r1, 3\nADDI r5, r0, 1\nHALT\nADDI r6, r0, 7\nJALR r2, r1, 1\n"
                  "ADDI r7, r0, 1\nHALT"))
    cases.append(("JAL back", "JAL r0, 4\nADDI r3, r0, 3\nJAL r4, 4\nHALT\nJAL r0, -3\nHALT\nHALT\nHALT"))
    await run_cases(dut, cases, ready_prob=0.7)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def loops(dut):
    """Nested loops, counts of zero and one, LSETR and LGET."""
    cases = [
        ("count 3", "LSET lc0, 3\nL: ADDI r1, r1, 1\nLOOP lc0, L\nLGET r2, lc0\nHALT"),
        ("count 1", "LSET lc1, 1\nL: ADDI r1, r1, 1\nLOOP lc1, L\nLGET r2, lc1\nHALT"),
        ("count 0", "LSET lc2, 0\nL: ADDI r1, r1, 1\nLOOP lc2, L\nLGET r2, lc2\nHALT"),
        ("nested", "LSET lc0, 3\nA: LSET lc1, 4\nB: ADDI r1, r1, 1\nLGET r3, lc1\nADD r4, r4, r3\nLOOP lc1, B\n"
                   "LGET r5, lc0\nADD r6, r6, r5\nLOOP lc0, A\nHALT"),
        ("nested with zero inner", "LSET lc3, 2\nA: LSET lc2, 0\nB: ADDI r1, r1, 1\nLOOP lc2, B\n"
                                   "ADDI r2, r2, 1\nLOOP lc3, A\nHALT"),
        ("lsetr", "ADDI r1, r0, 5\nLSETR lc0, r1\nL: ADDI r2, r2, 2\nLOOP lc0, L\nLUI r3, 0x8000\n"
                  "LSETR lc1, r3\nLGET r4, lc1\nHALT"),
        ("loop with bundle", "LSET lc0, 3\nL: QBUNDLE 2, 10\n0x10 0x3\n0x22 m1\nQSHOT\nLOOP lc0, L\nHALT"),
        ("four counters", "LSET lc0, 2\nA: LSET lc1, 2\nB: LSET lc2, 2\nC: LSET lc3, 2\nD: ADDI r1, r1, 1\n"
                          "LOOP lc3, D\nLOOP lc2, C\nLOOP lc1, B\nLOOP lc0, A\nHALT"),
    ]
    await run_cases(dut, cases, ready_prob=0.6)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def quantum_stream(dut):
    """Bundles, waits, masks and shots reach the FIFO in order under heavy backpressure."""
    text = """
        ADDI r1, r0, 1000
        LUI r2, 0xABCD
        ORI r2, r2, 0x1234
        QMASK m0, 0x0001
        QMASKR m7, r2
        QBUNDLE 1, 5
        0x10 m0
        QBUNDLE 4, 0xFFFFFF
        0x01 0xFFFF
        0x02 m7 if q3
        0x03 m1 ifnot own
        0x10 0x8000
        QWAITR r1
        QWAITR r2
        QBUNDLE 2, 0
        0x05 m2
        0x06 m3
        QBUNDLE 3, 7
        0x07 0x1
        0x08 0x2
        0x09 0x4
        QSHOT
        QMASK m5, 0xFFFF
        HALT
    """
    env = await fresh_env(dut, seed=5, ready_prob=0.2)
    faults, _ = await check_program(env, text, "stream")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def result_fetch(dut):
    """FMR stalls until issue is idle and the result count has caught up."""
    text = """
        QMASK m1, 0x00F0
        QBUNDLE 2, 100
        0x10 0x0003
        0x10 m1
        FMR r1, q0
        FMR r2, q5
        FMR r3, q9
        QBUNDLE 1, 100
        0x10 0x0001
        QBUNDLE 1, 100
        0x10 0x0001
        FMR r4, q0
        ADD r5, r4, r1
        SW r5, 0(r0)
        LSET lc0, 4
        L: QBUNDLE 1, 8
        0x10 0x0200
        FMR r6, q9
        ADD r7, r7, r6
        LOOP lc0, L
        FMR r8, q9
        HALT
    """
    env = await fresh_env(dut, seed=7, ready_prob=0.5, expand_prob=0.2, complete_prob=0.05)
    slow_faults, _ = await check_program(env, text, "slow")
    slow = env.run_cycles[-1]
    env.expand_prob = 1.0
    env.complete_prob = 1.0
    env.ready_prob = 1.0
    reset_registers(env)
    await env.cycles(4)
    env.issued = [0] * 16
    env.completed = [0] * 16
    fast_faults, _ = await check_program(env, text, "fast")
    fast = env.run_cycles[-1]
    assert not slow_faults + fast_faults, "\n".join(slow_faults + fast_faults)
    assert slow > fast + 50, f"result fetch did not wait: {slow} cycles slow against {fast} fast"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def halts_and_errors(dut):
    """Illegal words and scratchpad faults halt with the right PC and cause, with no store."""
    cases = [
        ("major 0x0f", "ADDI r1, r0, 1\n.WORD 0x3c000000\nADDI r2, r0, 2\nHALT"),
        ("major 0x3e", "ADDI r1, r0, 1\n.WORD 0xf8000000\nHALT"),
        ("ALU funct 10", f"ADDI r1, r0, 1\n.WORD {asm.alu(0, 2, 1, 1) | 0xA:#x}\nHALT"),
        ("ALU bits 10:4", f"ADDI r1, r0, 1\n.WORD {asm.alu(0, 2, 1, 1) | 0x10:#x}\nHALT"),
        ("shift bits 15:5", f"ADDI r1, r0, 1\n.WORD {asm.shift_imm('SLLI', 2, 1, 3) | 0x20:#x}\nHALT"),
        ("LUI rs1", f"ADDI r1, r0, 1\n.WORD {asm.lui(2, 5) | (1 << 16):#x}\nHALT"),
        ("store past the end", "ADDI r1, r0, 7\nSW r1, 4092(r0)\nSW r1, 4096(r0)\nSW r1, 0(r0)\nHALT"),
        ("store unaligned", "ADDI r1, r0, 7\nSW r1, 2(r0)\nHALT"),
        ("load negative", "ADDI r2, r0, 4\nLW r1, -8(r2)\nHALT"),
        ("load unaligned", "ADDI r2, r0, 1\nLW r1, 0(r2)\nHALT"),
        ("halt after bundle", "QBUNDLE 1, 3\n0x00 0x1\nHALT\nADDI r1, r0, 1"),
        ("illegal in a branch shadow", "BEQ r0, r0, 3\n.WORD 0x3c000000\n.WORD 0x3c000000\nADDI r1, r0, 1\nHALT"),
        ("illegal after a load", "ADDI r1, r0, 5\nSW r1, 0(r0)\nLW r2, 0(r0)\n.WORD 0x3c000000\nHALT"),
    ]
    env = await fresh_env(dut, seed=9)
    faults = []
    for label, text in cases:
        reset_registers(env)
        await env.cycles(4)
        env.spad = [0] * len(env.spad)
        found, _ = await check_program(env, text, label)
        faults += found
    assert not faults, "\n".join(faults[:30])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def timing(dut):
    """Cycle counts against the specification's pipeline timing."""
    env = await fresh_env(dut, seed=3, ready_prob=1.0, expand_prob=1.0, complete_prob=1.0)

    async def cycles(text):
        program = asm.assemble(text)
        env.program = {}
        env.load(program)
        reset_registers(env)
        await env.cycles(4)
        _, result = run_model(program)
        # The model counts a bundle as one instruction, the pipeline takes each word
        words = result.instructions + sum(1 for entry in result.fifo if entry.kind == isa.KIND_OP)
        return await env.run(), words

    base, base_count = await cycles("\n".join(["ADDI r1, r1, 1"] * 8 + ["HALT"]))
    checks = [
        ("one more instruction", ["ADDI r1, r1, 1"] * 9, 0),
        ("independent load", ["SW r1, 0(r0)", "LW r2, 0(r0)", "ADD r3, r4, r4"] + ["ADDI r1, r1, 1"] * 5, 0),
        ("load then use", ["SW r1, 0(r0)", "LW r2, 0(r0)", "ADD r3, r2, r4"] + ["ADDI r1, r1, 1"] * 5, 2),
        ("load then store of it", ["SW r1, 0(r0)", "LW r2, 0(r0)", "SW r2, 4(r0)"] + ["ADDI r1, r1, 1"] * 5, 2),
        ("load, one gap, use", ["SW r1, 0(r0)", "LW r2, 0(r0)", "ADDI r5, r5, 1", "ADD r3, r2, r4"]
         + ["ADDI r1, r1, 1"] * 4, 1),
        ("load, two gaps, use", ["SW r1, 0(r0)", "LW r2, 0(r0)", "ADDI r5, r5, 1", "ADDI r6, r6, 1",
                                 "ADD r3, r2, r4"] + ["ADDI r1, r1, 1"] * 3, 0),
        ("load then branch on it", ["SW r1, 0(r0)", "LW r2, 0(r0)", "BEQ r2, r2, 1"]
         + ["ADDI r1, r1, 1"] * 5, 4),
        ("load then load through it", ["SW r0, 0(r0)", "LW r2, 0(r0)", "LW r3, 4(r2)"]
         + ["ADDI r1, r1, 1"] * 5, 2),
        ("branch not taken", ["BNE r0, r0, 1"] + ["ADDI r1, r1, 1"] * 7, 0),
        ("branch taken", ["BEQ r0, r0, 1"] + ["ADDI r1, r1, 1"] * 7, 2),
        ("jump", ["JAL r0, 1"] + ["ADDI r1, r1, 1"] * 7, 2),
        ("jump register", ["ADDI r9, r0, 2", "JALR r0, r9, 0"] + ["ADDI r1, r1, 1"] * 6, 2),
        ("bundle of four", ["QBUNDLE 4, 1", "0x01 0x1", "0x02 0x2", "0x03 0x4", "0x04 0x8"]
         + ["ADDI r1, r1, 1"] * 3, 0),
        ("bundle of one", ["QBUNDLE 1, 1", "0x01 0x1"] + ["ADDI r1, r1, 1"] * 6, 0),
        ("result fetch, nothing pending", ["FMR r2, q4"] + ["ADDI r1, r1, 1"] * 7, 0),
        ("loop taken twice", ["LSET lc0, 3", "L: ADDI r1, r1, 1", "LOOP lc0, L", "ADDI r1, r1, 1"], 4),
    ]
    faults = []
    for label, lines, extra in checks:
        measured, executed = await cycles("\n".join(lines + ["HALT"]))
        expected = executed - base_count + extra
        if measured - base != expected:
            faults.append(f"{label}: {measured - base} cycles over the base, expected {expected}")
    dut._log.info("straight-line base: %d cycles from RUN to the halt pulse for 9 instructions", base)
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stop_and_run_again(dut):
    """STOP ends the run at an instruction boundary, RUN later continues with kept registers."""
    env = await fresh_env(dut, seed=11, ready_prob=0.6)
    text = """
        L: ADDI r1, r1, 1
        QWAITR r1
        JAL r0, L
    """
    env.load(asm.assemble(text))
    env.load(asm.assemble("ADDI r2, r1, 0\nLGET r3, lc0\nHALT"), base=0x200)
    dut.start_pc.value = 0
    env._run = 1
    await env.cycles(300)
    env.stop()
    await env.cycles(2)
    assert env.core_state() == isa.STOPPED, "core did not stop"
    await env.settle()
    value = env.registers()[1]
    count = len(env.entries)
    await env.cycles(50)
    assert env.registers()[1] == value and len(env.entries) == count, "the core kept running after STOP"
    waits = [data for kind, data in env.entries]
    assert all(kind == isa.KIND_ADVANCE for kind, _ in env.entries)
    assert waits == list(range(1, count + 1)), "FIFO stream is not the loop's sequence"
    assert count in (value, value - 1), f"r1={value} with {count} waits is not an instruction boundary"
    await env.run(0x200)
    regs = env.registers()
    assert regs[2] == value, f"register kept across STOP: r2={regs[2]}, expected {value}"
    assert env.halts[-1][1:] == (0x202, isa.HALT_INSN)

    # STOP while a result fetch waits
    env.program = {}
    env.load(asm.assemble("QBUNDLE 1, 1\n0x10 0x1\nFMR r4, q0\nADDI r5, r0, 1\nHALT"))
    env.complete_prob = 0.0
    env.entries = []
    dut.start_pc.value = 0
    env._run = 1
    await env.cycles(60)
    assert env.core_state() == isa.RUNNING, "core left RUNNING during the result fetch"
    env.stop()
    await env.cycles(3)
    assert env.core_state() == isa.STOPPED
    assert env.registers()[4] == 0 and env.registers()[5] == 0, "instructions after the stalled FMR completed"


async def reset_under_traffic(dut, signal):
    env = await fresh_env(dut, seed=13, ready_prob=0.3)
    text = """
        LSET lc2, 9
        ADDI r3, r0, 77
        L: ADDI r1, r1, 1
        QBUNDLE 2, 4
        0x01 0x3
        0x02 0x4
        SW r1, 0(r0)
        JAL r0, L
    """
    env.load(asm.assemble(text))
    dut.start_pc.value = 0
    env._run = 1
    await env.cycles(200)
    assert env.registers()[1] > 0
    env.core_reset(3, signal)
    await env.cycles(1)
    await FallingEdge(dut.clk)
    env.pending = []
    assert env.core_state() == isa.STOPPED
    assert not int(dut.m_qi_valid.value), "an issue entry survived the reset"
    assert env.registers() == [0] * 32, "registers not cleared by the reset"
    assert env.loop_counters() == [0] * 4, "loop counters not cleared by the reset"

    # RUN in the first cycle after the reset ends
    env.core_reset(1, signal)
    await FallingEdge(dut.clk)
    env.program = {}
    env.entries = []
    program = asm.assemble("ADDI r1, r0, 3\nQMASK m1, 5\nHALT")
    env.load(program)
    spad = list(env.spad)
    await env.run(0)
    core, result = run_model(program, spad=spad)
    faults = compare(env, core, result, f"after {signal}")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_under_traffic(dut):
    """A core reset in mid-run clears the core, and RUN works in the first cycle after it."""
    await reset_under_traffic(dut, "core_rst_n")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def block_reset_under_traffic(dut):
    """The same with rst_n."""
    await reset_under_traffic(dut, "rst_n")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_programs(dut):
    """Random programs on fixed seeds with random backpressure and result delays."""
    env = await fresh_env(dut, seed=21)
    faults = []
    runs = 0
    for seed in range(1, 41):
        env.rng.seed(seed)
        env.ready_prob = [1.0, 0.7, 0.3][seed % 3]
        env.expand_prob = [1.0, 0.5, 0.2][seed % 3]
        env.complete_prob = [1.0, 0.3, 0.1][(seed // 3) % 3]
        text = Generator(seed).program(160)
        reset_registers(env)
        await env.cycles(4)
        env.issued = [0] * 16
        env.completed = [0] * 16
        env.pending = []
        env.masks = [0] * 8
        spad = [(seed * 2654435761 + index * 40503) & 0xFFFFFFFF for index in range(1024)]
        found, _ = await check_program(env, text, f"seed {seed}", spad=spad)
        faults += found
        runs += 1
        if len(faults) > 20:
            break
    assert not faults, "\n".join(faults[:30])
    dut._log.info("%d random programs matched the model", runs)
