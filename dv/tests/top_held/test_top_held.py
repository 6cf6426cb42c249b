"""Top-level tests of windows held in the arm stage behind an older window of their tones."""

import sys
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
for folder in ("top", "top_review", "top_stats", "top_reset"):
    if str(TESTS / folder) not in sys.path:
        sys.path.insert(0, str(TESTS / folder))

import cocotb  # noqa: E402

import host as hostlib  # noqa: E402
import test_top_review as review  # noqa: E402
from test_top_faults import run_on_constant_adc  # noqa: E402
from rqc_model import asm  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402

WATCHDOG_US = 400
OPCODES = {"WIN100": 1, "WIN64": 2}
WINDOW_QUBITS = (0, 1, 2, 3)
FIRST_WAIT = 300
# Sample offset of the 64-sample window after its bundle
WIN64_DELAY = 2


def held_program(first_mask, later):
    """A 100-sample window at CURSOR_START + 300, then 64-sample windows in the same cycle.

    ``later`` lists (wait, mask) of each following bundle. The program then
    fetches the result of the last window's lowest tone and stores it.
    """
    lines = [f"        QBUNDLE 1, wait {FIRST_WAIT}", f"          WIN100  0x{first_mask:04x}"]
    for wait, mask in later:
        lines += [f"        QBUNDLE 1, wait {wait}", f"          WIN64   0x{mask:04x}"]
    fetched = (later[-1][1] & -later[-1][1]).bit_length() - 1
    lines += [f"        FMR     r1, q{fetched}", "        SW      r1, 0(r0)", "        HALT"]
    return "\n".join(lines) + "\n"


def held_setup(program):
    setup = review.review_setup("HALT", xy_tones=(), ro_qubits=(), weight_qubits=WINDOW_QUBITS)
    setup.program = asm.assemble(program, OPCODES)
    setup.opcode_table[OPCODES["WIN100"]] = OpEntry(acq_en=1, acq_len=99)
    setup.opcode_table[OPCODES["WIN64"]] = OpEntry(acq_en=1, acq_len=63, acq_delay=WIN64_DELAY)
    return setup


async def run_held(dut, program):
    """Run ``program`` on a constant ADC and compare everything it leaves against the model.

    Returns the block, CURSOR_START and the model's expectation.
    """
    setup = held_setup(program)
    top = review.Block(dut)
    before, cursor, expected = await run_on_constant_adc(top, setup)
    host = top.host

    top.faults.check("ERR", sorted(await top.errors()), sorted(expected.errors))
    top.check_counts("run", before, await host.lane_counts(), expected)
    time, lane = expected.late_info or (0, 0)
    top.faults.check("LATE_INFO", await host.csr(hostlib.LATE_INFO), time | lane << 48)
    err_info = await host.csr(hostlib.ERR_INFO)
    if err_info not in expected.err_info:
        top.faults.add(f"ERR_INFO: seen 0x{err_info:x}, expected one of {sorted(hex(value) for value in expected.err_info)}")
    await top.check_results("results", expected)
    top.check_records("records", await top.records(), expected.records)
    stored = int.from_bytes(await host.read(hostlib.SCRATCHPAD, 8), "little") & 0xFFFFFFFF
    top.faults.check("FMR value stored to scratchpad word 0", stored, expected.scratchpad[0])
    return top, cursor, expected


def window_fields(expected, cursor):
    """(time after CURSOR_START, tones, bits, late, gap) of every record."""
    return [(record.time - cursor, record.tones, record.bits, record.late, record.gap) for record in expected.records]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def held_window_is_late(dut):
    """A window held one cycle behind an older window on one tone is late on all its tones.

    Window A (100 samples, tones 1 to 3) and window B (64 samples, tones 0
    and 3) fall in one cycle, two samples apart. B waits a cycle behind A on
    tone 3, where the gap mutes it, so it leaves after its entry cycle and
    must take no samples on tone 0 either. It reports muted and late on
    both tones with its queued time, counts once in lane 22's late count and
    sets ERR.LATE and LATE_INFO. The program fetches B's result on tone 0.
    """
    top, cursor, expected = await run_held(dut, held_program(0x000E, [(0, 0x0009)]))
    fields = window_fields(expected, cursor)
    top.faults.check("model: window B's record", [item[:2] + item[3:] for item in fields if item[1] == 0x9],
                     [(FIRST_WAIT + WIN64_DELAY, 0x9, 1, 1)])
    top.faults.check("model: window A's record flags", [item[3:] for item in fields if item[1] == 0xE], [(0, 0)])
    top.faults.check("model: late count of lane 22", expected.late_count[22], 1)
    top.faults.check("model: LATE_INFO", expected.late_info, (cursor + FIRST_WAIT + WIN64_DELAY, 22))
    top.faults.check("model: RESULT[0] flags", expected.registers[0] & 0x7, 0x2)
    top.faults.check("model: ERR", sorted(expected.errors - {"HALT"}), ["LATE", "WINDOW_GAP"])
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def held_window_gap_muted_everywhere(dut):
    """A held window whose every tone is shared with the older window is gap-muted only.

    As above with B on tones 1 and 3, both inside A's span, so the gap mutes
    it on every tone. It is not late: no late count, no ERR.LATE and a
    LATE_INFO of zero, and its results and record carry the gap flag alone.
    """
    top, cursor, expected = await run_held(dut, held_program(0x000E, [(0, 0x000A)]))
    fields = window_fields(expected, cursor)
    top.faults.check("model: window B's record", [item[:2] + item[3:] for item in fields if item[1] == 0xA],
                     [(FIRST_WAIT + WIN64_DELAY, 0xA, 0, 1)])
    top.faults.check("model: late counts", sum(expected.late_count), 0)
    top.faults.check("model: RESULT[1] and RESULT[3] flags", [expected.registers[q] & 0x7 for q in (1, 3)], [0x4, 0x4])
    top.faults.check("model: ERR", sorted(expected.errors - {"HALT"}), ["WINDOW_GAP"])
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def window_held_two_cycles(dut):
    """A chain of three windows in one cycle, each sharing one tone with the one before.

    A covers tones 0 and 1, B (two samples later) tones 1 and 2 and C (three
    samples later) tones 2 and 3, so B waits a cycle behind A and C two
    cycles behind B. Both are late on all their tones with their queued
    times, and the gap mutes B on tone 1 and C on tone 2. The program
    fetches C's result on tone 2.
    """
    top, cursor, expected = await run_held(dut, held_program(0x0003, [(0, 0x0006), (1, 0x000C)]))
    top.faults.check("model: records by time (time, tones, late, gap)",
                     sorted(item[:2] + item[3:] for item in window_fields(expected, cursor)),
                     [(FIRST_WAIT, 0x3, 0, 0), (FIRST_WAIT + 2, 0x6, 1, 1), (FIRST_WAIT + 3, 0xC, 1, 1)])
    top.faults.check("model: late count of lane 22", expected.late_count[22], 2)
    top.faults.finish()
