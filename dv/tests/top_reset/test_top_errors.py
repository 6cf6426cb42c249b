"""Top-level cases of the error table: bit, information, counters, interrupt and what the block does next."""

import cocotb
from cocotbext.axi import AxiResp

import host as hostlib
from reset_bench import EPOCH, FETCH_THEN_LATE, Top, review, setup_for, with_program

WATCHDOG_US = 300
RECORD_DROPS = 0x138


async def run_checked(top, setup, irq_names=()):
    """RUN with IRQ_EN set for ``irq_names``, wait for the drained block and compare with the model.

    Returns (cursor, last bench cycle, expectation, lane counts before).
    """
    host = top.host
    enable = sum(1 << hostlib.ERR_NAMES.index(name) for name in irq_names)
    await host.set_csr(hostlib.IRQ_EN, enable)
    await top.settle()
    top.faults.check("irq before the run", top.irq_pin(), 0)
    before = await host.lane_counts()
    cursor = await top.run()
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    if enable:
        top.faults.check(f"irq after the run with IRQ_EN {sorted(irq_names)}", top.irq_pin(), 1)
    await host.set_csr(hostlib.IRQ_EN, 0)
    top.faults.check("ERR", sorted(await top.errors()), sorted(expected.errors))
    top.faults.check("SAT", await host.csr(hostlib.SAT), expected.sat_lines)
    top.check_counts("run", before, await host.lane_counts(), expected)
    await top.check_results("results", expected)
    return cursor, last, expected, before


async def err_info_at(top, cycle):
    """ERR_INFO as (qubit, lane) once the timebase has passed ``cycle``."""
    await top.wait_timebase(cycle)
    value = await top.host.csr(hostlib.ERR_INFO)
    return value & 0xF, value >> 8 & 0x1F


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def halt_causes(dut):
    """HALT, ILLEGAL and SPAD: the core halts, PC and cause are captured, handed-over events still play."""
    top = Top(dut)
    illegal = """
            QBUNDLE 1, wait 400
              X90     0x0001
            .word   0xf8000000
            QBUNDLE 1, wait 40
              X90     0x0002
            HALT
    """
    setup = setup_for(illegal)
    await top.bring_up(setup)
    host = top.host

    # Illegal major opcode after a queued pulse
    cursor, last, expected, _ = await run_checked(top, setup, ("ILLEGAL",))
    top.faults.check("core state", await host.csr(hostlib.STATUS) & 3, hostlib.HALTED)
    top.faults.check("HALT_INFO after an illegal instruction", await host.csr(hostlib.HALT_INFO), 2 | 2 << 16)
    top.faults.check("model: pulses", [pulse.tone for pulse in expected.pulses], [0])
    await top.check_irq("illegal instruction", "ILLEGAL", "HALT")

    # Store past the scratchpad, then an unaligned load: neither is done
    await host.write(hostlib.SCRATCHPAD + 0xFFC, (0x600D).to_bytes(4, "little"))
    for label, program, pc in (
        ("store past the end", "ADDI r1, r0, 99\nADDI r2, r0, 4092\nSW r1, 4(r2)\nSW r1, 0(r2)\nHALT", 2),
        ("unaligned load", "ADDI r2, r0, 4092\nLW r3, 2(r0)\nSW r2, 0(r2)\nHALT", 1),
    ):
        await host.clear_errors()
        spad = with_program(setup, program)
        await host.load_program(spad.program)
        await run_checked(top, spad, ("SPAD",))
        top.faults.check(f"{label}: HALT_INFO", await host.csr(hostlib.HALT_INFO), pc | 3 << 16)
        word = int.from_bytes(await host.read(hostlib.SCRATCHPAD + 0xFFC, 4), "little")
        top.faults.check(f"{label}: last scratchpad word", word, 0x600D)
        await top.check_irq(label, "SPAD")

    # A HALT instruction
    await host.clear_errors()
    plain = with_program(setup, "QBUNDLE 1, wait 0\n X90 0x0001\n HALT")
    await host.load_program(plain.program)
    await run_checked(top, plain, ("HALT",))
    top.faults.check("HALT: HALT_INFO", await host.csr(hostlib.HALT_INFO), 2 | 1 << 16)
    await top.check_irq("HALT instruction", "HALT")
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def dup_qubit_and_replaced(dut):
    """DUP_QUBIT drops the later operation whole; REPLACED keeps the later pulse of one tone and cycle."""
    top = Top(dut)
    program = """
            QBUNDLE 2, wait 0
              X180    0x0003
              Y90     0x0006
            QBUNDLE 1, wait 400
              X90     0x0010
            QBUNDLE 1, wait 0
              Y90     0x0010
            QBUNDLE 1, wait 400
              X90     0x0100
            HALT
    """
    setup = setup_for(program, xy_tones=range(12))
    await top.bring_up(setup)
    host = top.host
    cursor = await top.run()
    base = cursor >> 2
    # No lane raises DUP_QUBIT, so ERR_INFO gives lane 0
    top.faults.check("ERR_INFO after DUP_QUBIT", await err_info_at(top, base + 40), (1, 0))
    top.faults.check("ERR_INFO after REPLACED", await err_info_at(top, base + 130), (4, 1))
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.check("model: errors", sorted(expected.errors), ["DUP_QUBIT", "HALT", "REPLACED"])
    top.faults.check("ERR", sorted(await top.errors()), sorted(expected.errors))
    top.faults.check("model: pulses played", sorted((pulse.lane, pulse.tone, pulse.start) for pulse in expected.pulses),
                     [(0, 0, 0), (0, 1, 0), (1, 0, 32), (2, 0, 0)])
    await top.check_irq("bundle and same-cycle pulses", "DUP_QUBIT", "REPLACED")
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cut_and_spacing(dut):
    """CUT: a pulse cuts one still playing, and pulses too close on a tone or flux channel are dropped."""
    top = Top(dut)
    program = """
            QBUNDLE 1, wait 0
              XLONG   0x0001
            QBUNDLE 1, wait 100
              X90     0x0001
            QBUNDLE 1, wait 300
              X90     0x0020
            QBUNDLE 1, wait 4
              Y90     0x0020
            QBUNDLE 1, wait 400
              FLUX    0x0004
            QBUNDLE 1, wait 8
              FLUX    0x0004
            QBUNDLE 1, wait 400
              FLUX    0x0004
            HALT
    """
    setup = setup_for(program, flux_channels=(2,))
    await top.bring_up(setup)
    cursor = await top.run()
    base = cursor >> 2
    top.faults.check("ERR_INFO after the cut", await err_info_at(top, base + 50), (0, 0))
    top.faults.check("ERR_INFO after the tone pulse too close", await err_info_at(top, base + 150), (5, 1))
    top.faults.check("ERR_INFO after the flux pulse too close", await err_info_at(top, base + 250), (2, 8))
    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.check("ERR", sorted(await top.errors()), ["CUT", "HALT"])
    await top.check_irq("CUT", "CUT")
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def window_gap(dut):
    """WINDOW_GAP: a window closer than 16 samples to the last on its tone is muted and flagged, later ones run."""
    top = Top(dut)
    program = """
            QBUNDLE 1, wait 0
              MEAS    0x0200
            QBUNDLE 1, wait 40
              MEAS    0x0200
            QBUNDLE 1, wait 200
              MEAS    0x0200
            HALT
    """
    setup = setup_for(program, weight_qubits=(9,))
    setup.calibration.disc_thr[9] = -(1 << 31) & 0xFFFFFFFF
    await top.bring_up(setup)
    cursor, last, expected, _ = await run_checked(top, setup, ("WINDOW_GAP",))
    records = await top.records()
    top.check_records("records", records, expected.records)
    top.faults.check("record flags (bit, gap)", [(record.bits, record.gap) for record in records], [(2, 0), (0, 1), (2, 0)])
    top.faults.check("ERR_INFO", await top.host.csr(hostlib.ERR_INFO), 9 | 23 << 8)
    await top.check_irq("WINDOW_GAP", "WINDOW_GAP")
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def two_unresolved_in_one_cycle(dut):
    """Two unresolved events of one lane leave in one cycle: ERR_INFO takes the first in queue order."""
    top = Top(dut)

    # Seven phase updates fill XY line 0's arm stage until cycle C0 - 10, so the
    # first conditional pulse takes the last slot and the second one the lowest
    # slot after the group leaves. Both are decided in C0 - 5, before the
    # windows on qubits 8 and 9 report. The second group swaps the conditions.
    group = """
            QBUNDLE 4, wait 400
              PH90    0x0001
              PH90    0x0002
              PH90    0x0004
              PH90    0x0008
            QBUNDLE 4, wait 0
              PH90    0x0001
              PH90    0x0002
              PH90    0x0004
              MEAS    0x0300
            QBUNDLE 2, wait 20
              X90     0x0001 if q{}
              X90     0x0002 if q{}
    """
    setup = setup_for(group.format(8, 9) + group.format(9, 8) + "HALT\n", weight_qubits=(8, 9))
    await top.bring_up(setup)
    host = top.host
    before = await host.lane_counts()
    cursor = await top.run()
    base = cursor >> 2

    # The first group has reported and the second is still queued
    top.faults.check("ERR_INFO after q8 before q9", await err_info_at(top, base + 150), (8, 0))
    middle = top.expect(setup, cursor, top.bench.cycle)
    top.faults.check("model: ERR_INFO after q8 before q9", middle.err_info, {8})

    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.check("model: ERR_INFO after q9 before q8", expected.err_info, {9})
    top.faults.check("ERR_INFO after q9 before q8", await host.csr(hostlib.ERR_INFO), 9)
    top.faults.check("model: pulses played", expected.pulses, [])
    top.faults.check("model: unresolved events of lane 0", expected.unresolved_count[0], 4)
    top.faults.check("ERR", sorted(await top.errors()), sorted(expected.errors))
    top.check_counts("run", before, await host.lane_counts(), expected)
    await top.check_results("results", expected)
    await top.check_irq("two unresolved events in one cycle", "UNRESOLVED")
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturation(dut):
    """SAT: four full-scale tones on one line and a flux pulse on a high offset clamp, flag their lines and clear by write."""
    top = Top(dut)
    program = """
            QBUNDLE 2, wait 0
              XFULL   0x000f
              FLUX    0x0020
            QBUNDLE 1, wait 200
              X90     0x0010
            HALT
    """
    setup = setup_for(program, flux_channels=(5,))
    setup.calibration.flux_offset[5] = 32000
    await top.bring_up(setup)
    host = top.host
    cursor, last, expected, _ = await run_checked(top, setup, ("SAT",))
    top.faults.check("model: saturated lines", expected.sat_lines, 1 | 1 << 11)
    top.faults.check("SAT", await host.csr(hostlib.SAT), expected.sat_lines)
    await host.set_csr(hostlib.SAT, 1)
    top.faults.check("SAT after clearing line 0", await host.csr(hostlib.SAT), 1 << 11)
    await top.check_irq("SAT", "SAT")
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def busy_program_and_decerr(dut):
    """BUSY_WRITE on program accesses while running, DECERR on unmapped addresses, and the block carries on."""
    top = Top(dut)
    program = """
            QBUNDLE 1, wait 2000
              X90     0x0001
    spin:   BEQ     r0, r0, spin
    """
    setup = setup_for(program)
    await top.bring_up(setup)
    host = top.host
    await host.set_csr(hostlib.IRQ_EN, 1 << hostlib.ERR_NAMES.index("BUSY_WRITE"))

    cursor = await top.run()
    await top.access("program write while running", True, hostlib.PROGRAM, bytes(8), AxiResp.SLVERR)
    await top.access("program read while running", False, hostlib.PROGRAM, 8, AxiResp.SLVERR)
    top.faults.check("ERR after program accesses", sorted(await top.errors()), ["BUSY_WRITE"])
    await top.settle()
    top.faults.check("irq after BUSY_WRITE", top.irq_pin(), 1)
    await host.set_csr(hostlib.IRQ_EN, 0)

    # Unmapped windows and a burst that runs off the scratchpad
    for address in (0x05000, 0x0A000, 0x80000, 0xFFFF8):
        await top.access(f"read of 0x{address:05x}", False, address, 8, AxiResp.DECERR)
        await top.access(f"write of 0x{address:05x}", True, address, bytes(8), AxiResp.DECERR)
    data = (0x1122334455667788).to_bytes(8, "little") + bytes(8)
    await top.access("write across the scratchpad end", True, hostlib.SCRATCHPAD + 0xFF8, data, AxiResp.DECERR)
    top.faults.check("scratchpad beat before the end", await host.read(hostlib.SCRATCHPAD + 0xFF8, 8), data[:8])
    top.faults.check("ERR after DECERR", sorted(await top.errors()), ["BUSY_WRITE"])

    # The run is untouched: STOP it once the pulse has played
    await top.wait_timebase((cursor + 2000 >> 2) + 20)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
    last = await top.finish()
    expected = top.expect(with_program(setup, program.split("spin")[0] + "HALT"), cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    words = await host.read(hostlib.PROGRAM, 4 * len(setup.program))
    top.faults.check("program after the refused write", words, b"".join(word.to_bytes(4, "little") for word in setup.program))
    await top.check_irq("BUSY_WRITE", "BUSY_WRITE")
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def interrupt_of_other_rows(dut):
    """The interrupt of the rows whose outcome the review tests check: COMMIT_DONE, SYNC_DONE, LATE, UNRESOLVED, SYNC_IGNORED, RECORD_DROP."""
    top = Top(dut)
    program = FETCH_THEN_LATE + "QBUNDLE 1, wait 4000\n X90 0x0008\n HALT\n"
    setup = setup_for(program, weight_qubits=(0,))
    await top.bench.start()
    top.ports.start()
    await top.load(setup)
    host = top.host
    await top.host.commit()
    await top.check_irq("commit", "COMMIT_DONE")
    await top.bench.sync(EPOCH)
    await top.check_irq("SYNC", "SYNC_DONE")
    await host.clear_errors()

    # A late pulse after the fetch, an unresolved one before it, and SYNC while events wait
    cursor = await top.run()
    await top.wait_state(hostlib.HALTED)
    await host.arm_sync(EPOCH)
    await review.pulse_sync_pin(top.bench)
    top.faults.check("ERR.SYNC_IGNORED", "SYNC_IGNORED" in await top.errors(), True)
    last = await top.finish()
    expected = top.expect(setup, cursor, last, exact=False)
    top.faults.check("ERR", sorted(await top.errors()), ["HALT", "LATE", "SYNC_IGNORED", "UNRESOLVED"])
    top.faults.check("model: late and unresolved lanes",
                     (expected.late_count[0], expected.unresolved_count[0]), (1, 1))
    await top.check_irq("late, unresolved and SYNC while events wait", "LATE", "UNRESOLVED", "SYNC_IGNORED")
    await host.pop_records()

    # Thirty-three windows for thirty-two credits
    await host.clear_errors()
    drops_before = await host.read64(hostlib.RESULTS + RECORD_DROPS)
    fill = with_program(setup, "LSET lc0, 33\nnext: QBUNDLE 1, wait 64\n MEAS 0x0001\nLOOP lc0, next\nHALT")
    await host.load_program(fill.program)
    await top.run()
    await top.finish()
    top.faults.check("ERR after 33 windows", sorted(await top.errors()), ["HALT", "RECORD_DROP"])
    top.faults.check("RECORD_COUNT after 33 windows", await top.record_count(), (32, 0))
    drops = await host.read64(hostlib.RESULTS + RECORD_DROPS)
    top.faults.check("RECORD_DROPS step over 33 windows", drops - drops_before, 1)
    await top.check_irq("record dropped", "RECORD_DROP")
    top.faults.finish()

