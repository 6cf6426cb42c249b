"""Top-level tests of rst_n, the core reset and STOP in mid-traffic."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiResp

import host as hostlib
from reset_bench import ALL_ERRORS, EPOCH, FETCH_THEN_LATE, Top, read_csrs, review, setup_for, with_program
from rqc_model.top import Record

WATCHDOG_US = 400

# Cycles after the W beat that sets CORE_RESET by which the lanes show their reset values
CORE_RESET_SETTLE = 4
RESET_CYCLES = 8
SCRATCH_WORDS = 1024

XY_LINES = 4
RO_LINES = 2
FLUX_CHANNELS = 16


def offset_word(offset):
    return (offset & 0xFFFF) * 0x0001_0001_0001_0001


def bench_words(bench, cycle):
    xy = [bench.xy_word(cycle, line) for line in range(XY_LINES)]
    ro = [bench.ro_word(cycle, line) for line in range(RO_LINES)]
    flux = [bench.flux_word(cycle, channel) for channel in range(FLUX_CHANNELS)]
    return xy, ro, flux


def model_words(expected, timebase_cycle):
    xy = [expected.dac_word("xy", line, timebase_cycle) for line in range(XY_LINES)]
    ro = [expected.dac_word("ro", line, timebase_cycle) for line in range(RO_LINES)]
    flux = [expected.dac_word("flux", channel, timebase_cycle) for channel in range(FLUX_CHANNELS)]
    return xy, ro, flux


def scratch_bytes(pattern):
    return b"".join(((pattern + 0x01010101 * index) & 0xFFFFFFFF).to_bytes(4, "little") for index in range(SCRATCH_WORDS))


# rst_n


TRAFFIC = """
        LSET    lc0, 24
next:   QBUNDLE 2, wait 40
          X90     0x0001
          MEAS    0x0100
        QBUNDLE 1, wait 40
          X180    0x0060
        LOOP    lc0, next
        HALT
"""


async def drive_master_pins(dut, value):
    """Hold every master valid and ready at ``value``, as a host that ignores rst_n would."""
    dut.s_axi_awaddr.value = 0x00008
    dut.s_axi_awlen.value = 0
    dut.s_axi_awsize.value = 3
    dut.s_axi_awburst.value = 1
    dut.s_axi_wdata.value = hostlib.CTRL_RUN
    dut.s_axi_wstrb.value = 0xFF
    dut.s_axi_wlast.value = 1
    dut.s_axi_araddr.value = hostlib.RESULTS + hostlib.RECORD_HI
    dut.s_axi_arlen.value = 0
    dut.s_axi_arsize.value = 3
    dut.s_axi_arburst.value = 1
    for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
        getattr(dut, f"s_axi_{name}").value = value


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    """rst_n with bursts in flight on both channels and pulses playing, then an access in the first cycle."""
    top = Top(dut)
    setup = setup_for(TRAFFIC, weight_qubits=(8,))
    await top.bring_up(setup)
    host = top.host
    bench = top.bench
    old_scratch = scratch_bytes(0x10000000)
    new_scratch = scratch_bytes(0x70000000)
    await host.write(hostlib.SCRATCHPAD, old_scratch)

    # Pulses and windows running, irq raised by a refused write, a write and a read burst in flight
    cursor = await top.run()
    await host.set_csr(hostlib.IRQ_EN, ALL_ERRORS)
    await top.access("program write while running", True, hostlib.PROGRAM, bytes(8), AxiResp.SLVERR)
    await top.settle()
    top.faults.check("irq before rst_n", top.irq_pin(), 1)
    await top.wait_timebase((cursor >> 2) + 100)
    mark = top.ports.mark()
    write = cocotb.start_soon(host.axi.write(hostlib.SCRATCHPAD, new_scratch[:2048]))
    read = cocotb.start_soon(host.axi.read(hostlib.OPTABLE, 2048))
    for _ in range(400):
        await RisingEdge(dut.clk)
        if (len(top.ports.transfers("w", mark)) >= 8 and len(top.ports.transfers("r", mark)) >= 4
                and top.ports.transfers("aw", mark) and top.ports.transfers("ar", mark)):
            break
    else:
        top.faults.add("the bursts never got under way")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    last_before = bench.cycle
    beats_before = len(top.ports.transfers("w", mark))

    # The run up to the reset against the model, before the bench renumbers its cycles
    expected = top.expect(setup, cursor, last_before)
    top.compare_dac(expected, top.run_cycle(cursor), last_before)

    # A master that keeps every valid and ready high in reset gets no transfer
    await top.falling(2)
    await drive_master_pins(dut, 1)
    await top.falling(RESET_CYCLES - 4)
    await drive_master_pins(dut, 0)
    await top.falling(2)
    bench.capture.clear()
    bench.adc_words.clear()
    bench.sync_cycle = None

    # An address on both channels in the first cycle after rst_n
    dut.rst_n.value = 1
    first_mark = top.ports.mark()
    epoch_value = 0x0000_0000_5A5A_5A50
    first_read = cocotb.start_soon(host.axi.read(hostlib.PROGRAM, 8))
    first_write = cocotb.start_soon(host.axi.write(hostlib.CSR + hostlib.EPOCH, epoch_value.to_bytes(8, "little")))
    read_response = await first_read
    write_response = await first_write
    for name in ("ar", "aw", "w"):
        sample = top.ports.first_valid(name, first_mark)
        top.faults.check(f"bench cycle of the first {name.upper()} valid after rst_n", sample and sample.cycle, 1)
    top.faults.check("response to the read in the first cycle", read_response.resp, AxiResp.OKAY)
    words = int.from_bytes(bytes(read_response.data), "little")
    top.faults.check("program words 0 and 1 after rst_n", [words & 0xFFFFFFFF, words >> 32], setup.program[:2])
    top.faults.check("response to the write in the first cycle", write_response.resp, AxiResp.OKAY)

    # Pins from the first edge that samples rst_n low to the first that samples it high
    samples = top.ports.since(mark)
    low = [index for index, sample in enumerate(samples) if sample.reset]
    top.faults.check("edges that sampled rst_n low", len(low), RESET_CYCLES)
    if low != list(range(low[0], low[0] + len(low))):
        top.faults.add(f"rst_n sampled low at scattered edges {low}")
    for sample in samples[low[0] : low[-1] + 1]:
        raised = {name: value for name, value in sample.outputs.items() if value != 0}
        if raised:
            top.faults.add(f"edge {sample.index - samples[low[0]].index} of rst_n: {raised} at an edge that samples it low")
    for sample in samples[low[0] + 1 : low[-1] + 2]:
        label = f"cycle {sample.index - samples[low[0]].index} of rst_n"
        if sample.irq != 0:
            top.faults.add(f"{label}: irq {sample.irq} in reset")
        if any(word != 0 for word in sample.dac):
            top.faults.add(f"{label}: a converter bus is not zero in reset")
    write_result = await write
    read_result = await read
    top.faults.check("the master dropped its bursts at rst_n", (write_result, read_result), (None, None))

    # Registers read their reset values, memories keep their contents
    values = await read_csrs(host)
    top.faults.check("ID", values["ID"], 0x52514350)
    for name in ("CTRL", "START_PC", "ERR", "IRQ_EN", "HALT_INFO", "CURSOR_START", "LATE_INFO", "SAT", "RECORD_CFG",
                 "VERSION", "ERR_INFO"):
        top.faults.check(f"{name} after rst_n", values[name], 0)
    top.faults.check("STATUS after rst_n, all but DRAINED", values["STATUS"] & ~hostlib.STATUS_DRAINED, 0)
    top.faults.check("LANE_CNT after rst_n", values["LANE_CNT"], ([0] * 24, [0] * 24))
    top.faults.check("EPOCH written in the first cycle", values["EPOCH"], epoch_value)
    top.faults.check("RESULT after rst_n", [value & 0xFF07 for value in await host.results()], [0] * 16)
    top.faults.check("RECORD_COUNT after rst_n", await top.record_count(), (0, 32))
    top.faults.check("SHOT_COUNT after rst_n", await top.shot_count(), 0)
    active = await host.read(hostlib.CAL_ACTIVE, 0x200)
    top.faults.check("active calibration after rst_n", active, bytes(0x200))
    program = await host.read(hostlib.PROGRAM, 4 * len(setup.program))
    top.faults.check("program after rst_n", program, b"".join(word.to_bytes(4, "little") for word in setup.program))

    # Each scratchpad beat of the cut burst is whole, old or new, and the new ones come first
    scratch = await host.read(hostlib.SCRATCHPAD, 2048)
    kinds = []
    for beat in range(256):
        seen = scratch[8 * beat : 8 * beat + 8]
        kind = "new" if seen == new_scratch[8 * beat : 8 * beat + 8] else "old" if seen == old_scratch[8 * beat : 8 * beat + 8] else "torn"
        kinds.append(kind)
    written = kinds.count("new")
    if "torn" in kinds or kinds[:written] != ["new"] * written or written > beats_before:
        top.faults.add(f"scratchpad after the cut burst: {written} new beats of {beats_before} accepted, {kinds[:24]}")

    # A second program from a fresh load matches the model
    await top.load(setup)
    commit_start = bench.cycle
    top.faults.check("VERSION after reloading", await host.commit(), 1)
    commit_end = bench.cycle
    await bench.sync(EPOCH)
    sat_errors = hostlib.err_names(await host.csr(hostlib.ERR)) & {"SAT"}
    top.faults.check("ERR.SAT before the second program", sorted(sat_errors), [])
    top.faults.check("SAT before the second program", await host.csr(hostlib.SAT), 0)
    await host.clear_errors()
    second = with_program(setup, TRAFFIC.replace("lc0, 24", "lc0, 3"))
    await host.load_program(second.program)
    cursor = await top.run()
    last = await top.finish()
    expected = top.expect(second, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.check("ERR after the second program", sorted(await top.errors()), sorted(expected.errors))
    top.faults.check("SAT after the second program", await host.csr(hostlib.SAT), expected.sat_lines)

    # From the first cycle after rst_n no tone plays and flux shows zero, then its offset once committed
    offsets = [offset_word(second.calibration.flux_offset[channel]) for channel in range(FLUX_CHANNELS)]
    for cycle in range(1, top.run_cycle(cursor)):
        xy, ro, flux = bench_words(bench, cycle)
        allowed = [[0] * FLUX_CHANNELS, offsets] if commit_start <= cycle <= commit_end else [offsets if cycle > commit_end else [0] * FLUX_CHANNELS]
        if any(xy) or any(ro) or flux not in allowed:
            top.faults.add(f"bench cycle {cycle} after rst_n: a tone bus is not zero or flux is not at its offset")
            break
    await top.check_results("second program", expected)
    top.check_records("second program", await top.records(), expected.records)
    top.faults.finish()


# Core reset


FIRST = """
        QMASK   m1, 0x0001
        ADDI    r5, r0, 1234
        QBUNDLE 1, wait 0
          H       0x0001
        QBUNDLE 1, wait 8
          MEAS    0x0100
        QBUNDLE 1, wait 32
          MEAS    0x0200
        QBUNDLE 2, wait 160
          MEAS    0x0004
          X90     0x0008 if q2
        QBUNDLE 1, wait 100
          FLUXLONG 0x0008
        QBUNDLE 1, wait 20
          XLONG   0x0010
        QBUNDLE 1, wait 20
          MEAS1K  0x0400
        QBUNDLE 1, wait 20
          MEASRO  0x0001
        QBUNDLE 1, wait 140
          RODRIVE 0x0002
        QBUNDLE 2, wait 2500
          X90     0x0020
          MEAS    0x0800
spin:   BEQ     r0, r0, spin
"""

# The model runs the same program to a halt
FIRST_MODEL = FIRST.split("spin:")[0] + "HALT\n"

SECOND = """
        QBUNDLE 1, wait 0
          X90     0x0001
        QBUNDLE 1, wait 40
          X90     m1
        QBUNDLE 1, wait 40
          X90     0x0002 ifnot q0
        QBUNDLE 1, wait 0
          Y90     0x0004 if q0
        QBUNDLE 1, wait 40
          MEAS    0x0001
        SW      r5, 0(r0)
        FMR     r1, q0
        SW      r1, 4(r0)
        HALT
"""


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_under_traffic(dut):
    """CORE_RESET with pulses playing, a window open and records pending, then the first cycle and a second program."""
    top = Top(dut)
    first = setup_for(FIRST, weight_qubits=(0, 2, 8, 9, 10, 11), flux_channels=(3,))
    await top.bring_up(first)
    host = top.host
    bench = top.bench

    cursor = await top.run()
    base = cursor >> 2
    await top.wait_timebase(base + 150)
    mark = top.ports.mark()
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    status = await host.csr(hostlib.STATUS)
    w_beats = top.ports.transfers("w", mark)
    if len(w_beats) != 1:
        top.faults.add(f"{len(w_beats)} W beats for the CORE_RESET write")
    set_cycle = w_beats[0].cycle
    reset_at = bench.timebase_cycle(set_cycle)
    if not base + 150 <= reset_at < base + 170:
        top.faults.add(f"CORE_RESET in timebase cycle {reset_at}, outside the planned {base + 150} to {base + 170}")
    top.faults.check("core state in the core reset, running before it", status & 3, hostlib.STOPPED)
    top.faults.check("STATUS.CORE_RESET in the core reset", status >> 6 & 1, 1)

    # Registers and records during the core reset
    early = top.expect(with_program(first, FIRST_MODEL), cursor, set_cycle + CORE_RESET_SETTLE)
    top.faults.check("RESULT in the core reset", [value & 0xFF07 for value in await host.results()], [0] * 16)
    held, _ = await top.record_count()
    top.faults.check("records held in the core reset", held, 4)
    low = await host.read64(hostlib.RESULTS + hostlib.RECORD_LO)
    high = await host.read64(hostlib.RESULTS + hostlib.RECORD_HI)
    popped = Record.decode(low | high << 64)
    top.faults.check("record popped in the core reset", popped, early.records[0] if early.records else None)
    late, unresolved = await host.lane_counts()
    top.faults.check("LANE_CNT unresolved kept in the core reset", unresolved, early.unresolved_count)
    top.faults.check("ERR kept in the core reset", sorted(await top.errors()), ["UNRESOLVED"])
    top.faults.check("ERR_INFO kept in the core reset", await host.csr(hostlib.ERR_INFO), 2)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET | hostlib.CTRL_RUN)
    status = await host.csr(hostlib.STATUS)
    top.faults.check("core state after RUN in the core reset", status & 3, hostlib.STOPPED)
    await ClockCycles(dut.clk, 40)

    # Release, and in the first cycle after it read the recomputed credits
    host.axi.read_if.ar_channel.pause = True
    release_mark = top.ports.mark()
    release = cocotb.start_soon(host.set_csr(hostlib.CTRL, 0))
    first_read = cocotb.start_soon(host.axi.read(hostlib.RESULTS + hostlib.RECORD_COUNT, 8))
    # Release the AR channel in the cycle of the W beat, so the master drives it from the next edge on
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            break
    host.axi.read_if.ar_channel.pause = False
    await RisingEdge(dut.clk)
    await release
    count = int.from_bytes(bytes((await first_read).data), "little")
    clear_cycle = top.ports.transfers("w", release_mark)[0].cycle
    ar = top.ports.first_valid("ar", release_mark)
    top.faults.check("bench cycle of the AR after the core reset ends", ar and ar.cycle, clear_cycle + 1)
    top.faults.check("RECORD_COUNT read in the first cycle after the core reset", (count & 0x3F, count >> 8 & 0x3F), (3, 29))
    status = await host.csr(hostlib.STATUS)
    top.faults.check("STATUS after the core reset", status & (3 | 1 << 6), hostlib.STOPPED)

    # Nothing queued before the reset plays: wait past the cancelled events, then the second program
    await top.wait_timebase(base + 800)
    await host.clear_errors()
    second = with_program(first, SECOND)
    await host.load_program(second.program)
    second_cursor = await top.run()
    last = await top.finish()
    later = top.expect(second, second_cursor, last)

    # Converter buses: the first run up to the write, either in the settle cycles, then the reset values and the second run
    for cycle in range(top.run_cycle(cursor), last + 1):
        timebase_cycle = bench.timebase_cycle(cycle)
        seen = bench_words(bench, cycle)
        after = model_words(later, timebase_cycle)
        if cycle <= set_cycle:
            allowed = [model_words(early, timebase_cycle)]
        elif cycle <= set_cycle + CORE_RESET_SETTLE:
            allowed = [model_words(early, timebase_cycle), after]
        else:
            allowed = [after]
        if seen not in allowed:
            top.faults.add(f"converter buses in bench cycle {cycle} (CORE_RESET set in {set_cycle}) differ from the model")
            top.compare_dac(early if cycle <= set_cycle else later, cycle, cycle)
    for cycle in range(set_cycle + CORE_RESET_SETTLE + 1, clear_cycle + 1):
        xy, ro, flux = bench_words(bench, cycle)
        if any(xy) or any(ro) or flux != [offset_word(first.calibration.flux_offset[channel]) for channel in range(16)]:
            top.faults.add(f"bench cycle {cycle} in the core reset: tone buses not zero or flux not at its offset")

    # The second program starts from cleared frames, masks, counts and registers
    stale_frame = top.expect(with_program(second, "QBUNDLE 1, wait 0\n PH180 0x0001\n" + SECOND), second_cursor, last, exact=False)
    stale_mask = top.expect(with_program(second, "QMASK m1, 0x0001\n" + SECOND), second_cursor, last, exact=False)
    second_first = top.run_cycle(second_cursor)
    top.check_sensitive("frame kept through the core reset", later, stale_frame, second_first, last, (("xy", 0),))
    top.check_sensitive("mask kept through the core reset", later, stale_mask, second_first, last, (("xy", 0),))
    words = await host.read(hostlib.SCRATCHPAD, 8)
    top.faults.check("scratchpad words 0 and 1", [int.from_bytes(words[:4], "little"), int.from_bytes(words[4:], "little")],
                     later.scratchpad[:2])
    top.faults.check("ERR after the second program", sorted(await top.errors()), sorted(later.errors))
    await top.check_results("second program", later)
    late_after, unresolved_after = await host.lane_counts()
    top.faults.check("LANE_CNT unresolved after the second program", unresolved_after,
                     [a + b for a, b in zip(early.unresolved_count, later.unresolved_count)])
    top.check_records("records", await top.records(), early.records[1:] + later.records)
    top.faults.finish()


KEPT = FETCH_THEN_LATE + "spin: BEQ r0, r0, spin\n"

# Registers whose value moves on its own or reflects the reset
MOVING = {"CTRL", "STATUS", "TIMEBASE"}


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_reset_keeps_registers(dut):
    """Every control and status register keeps its value through a core reset of a running core."""
    top = Top(dut)
    setup = setup_for(KEPT, weight_qubits=(0,))
    await top.bring_up(setup)
    host = top.host
    await host.set_csr(hostlib.IRQ_EN, 0x18)
    await host.set_csr(hostlib.RECORD_CFG, 3)
    await host.set_csr(hostlib.START_PC, 0)

    cursor = await top.run()
    await top.wait_timebase((cursor >> 2) + 120)
    before = await read_csrs(host)
    top.faults.check("ERR before the core reset", sorted(hostlib.err_names(before["ERR"])), ["LATE", "UNRESOLVED"])
    top.faults.check("CURSOR_START before the core reset", before["CURSOR_START"], cursor)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    during = await read_csrs(host)
    await host.set_csr(hostlib.CTRL, 0)
    after = await read_csrs(host)

    for name, value in before.items():
        if name in MOVING:
            continue
        top.faults.check(f"{name} in the core reset", during[name], value)
        top.faults.check(f"{name} after the core reset", after[name], value)
    top.faults.check("STATUS core state and CORE_RESET in the core reset", during["STATUS"] & 0x43, 0x40)
    top.faults.check("STATUS core state and CORE_RESET after it", after["STATUS"] & 0x43, 0)
    top.faults.check("CTRL in the core reset", during["CTRL"], hostlib.CTRL_CORE_RESET)
    top.faults.check("CTRL after the core reset", after["CTRL"], 0)
    top.faults.finish()


# STOP


STOPPED_RUN = """
        QMASK   m0, 0x0003
        ADDI    r7, r0, 77
        QBUNDLE 1, wait 0
          X90     m0
        QBUNDLE 2, wait 300
          MEAS1K  0x0100
          Y90     0x0004
        QBUNDLE 2, wait 2000
          X90     0x0008
          MEAS    0x0200
        FMR     r1, q8
        QBUNDLE 1, wait 100
          X90     0x0010
        SW      r1, 0(r0)
        HALT
"""

AFTER_STOP = """
        QBUNDLE 1, wait 0
          Y90     m0
        SW      r7, 4(r0)
        HALT
"""


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stop_mid_program(dut):
    """STOP while a fetch waits, with a pulse queued and a window open: what was handed to issue plays, the rest is discarded."""
    top = Top(dut)
    setup = setup_for(STOPPED_RUN, weight_qubits=(8, 9))
    await top.bring_up(setup)
    host = top.host
    marker = 0x5EED_0000
    await host.write(hostlib.SCRATCHPAD, b"".join((marker + index).to_bytes(4, "little") for index in range(4)))
    halt_info = await host.csr(hostlib.HALT_INFO)

    cursor = await top.run()
    base = cursor >> 2
    await top.wait_timebase(base + 150)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
    status = await host.csr(hostlib.STATUS)
    _, now, _ = await top.bench.read_timebase()
    if not base + 150 <= now >> 2 < base + 320:
        top.faults.add(f"STOP landed in timebase cycle {now >> 2}, outside the fetch's wait ({base + 150} to {base + 320})")
    top.faults.check("core state after STOP", status & 3, hostlib.STOPPED)
    top.faults.check("DRAINED after STOP with events queued", status >> 2 & 1, 0)
    last = await top.finish()

    # Everything before the fetch was handed to issue, nothing after it
    handed = STOPPED_RUN.split("FMR")[0] + "HALT\n"
    expected = top.expect(with_program(setup, handed), cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    everything = top.expect(setup, cursor, last, exact=False)
    top.check_sensitive("discarded bundle", expected, everything, top.run_cycle(cursor), last, (("xy", 1),))
    top.faults.check("core state when drained", await host.csr(hostlib.STATUS) & 3, hostlib.STOPPED)
    top.faults.check("ERR after STOP", sorted(await top.errors()), sorted(expected.errors - {"HALT"}))
    top.faults.check("HALT_INFO after STOP", await host.csr(hostlib.HALT_INFO), halt_info)
    await top.check_results("after STOP", expected)
    top.check_records("after STOP", await top.records(), expected.records)
    spad = await host.read(hostlib.SCRATCHPAD, 8)
    top.faults.check("scratchpad word 0 after STOP", int.from_bytes(spad[:4], "little"), marker)

    # Masks and registers are kept across STOP and RUN
    second = with_program(setup, AFTER_STOP)
    await host.load_program(second.program)
    second_cursor = await top.run()
    second_last = await top.finish()
    kept = with_program(setup, "QMASK m0, 0x0003\nADDI r7, r0, 77\n" + AFTER_STOP)
    later = top.expect(kept, second_cursor, second_last)
    top.compare_dac(later, top.run_cycle(second_cursor), second_last)
    spad = await host.read(hostlib.SCRATCHPAD, 8)
    top.faults.check("scratchpad word 1 after the second run", int.from_bytes(spad[4:], "little"), 77)
    top.faults.check("core state after the second run", await host.csr(hostlib.STATUS) & 3, hostlib.HALTED)
    top.faults.finish()



BACKLOG_BUNDLES = 120
BACKLOG_SPACING = 40
# At the STOP, the queue (32 entries) and the issue FIFO (16) are full behind
# the pulses already played, so at least this many more bundles were handed over
HANDED_LEAST = 40
# ... and at most the arm stage, queue, FIFO, the operation in issue and the pipeline
HANDED_MOST = 8 + 32 + 16 + 1 + 5


def backlog_program(count):
    lines = []
    for index in range(count):
        measured = index % 8 == 7
        lines.append(f"QBUNDLE {2 if measured else 1}, wait {BACKLOG_SPACING}")
        lines.append(f"  X90 {0x0001 if index % 2 == 0 else 0x0002}")
        if measured:
            lines.append("  MEAS 0x0200")
    lines.append("HALT")
    return "\n".join(lines)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stop_with_backlog(dut):
    """STOP while issue waits on a full queue: the bundles that play are exactly the first ones, in order."""
    top = Top(dut)
    setup = setup_for(backlog_program(BACKLOG_BUNDLES), weight_qubits=(9,))
    await top.bring_up(setup)
    host = top.host
    bench = top.bench

    cursor = await top.run()
    await top.wait_timebase((cursor >> 2) + 100)
    mark = top.ports.mark()
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_STOP)
    stop_cycle = bench.timebase_cycle(top.ports.transfers("w", mark)[0].cycle)
    top.faults.check("core state after STOP", await host.csr(hostlib.STATUS) & 3, hostlib.STOPPED)
    last = await top.finish()

    # The last pulse on XY line 0 gives the number of bundles that played
    final = None
    for cycle in range(top.run_cycle(cursor), last + 1):
        if bench.xy_word(cycle, 0):
            final = bench.timebase_cycle(cycle)
    played = 0 if final is None else (4 * final - cursor) // BACKLOG_SPACING
    started = (4 * stop_cycle - cursor) // BACKLOG_SPACING
    dut._log.info(f"STOP in timebase cycle {stop_cycle}: {started} bundles due by then, {played} played")
    if not started + HANDED_LEAST <= played <= min(started + HANDED_MOST, BACKLOG_BUNDLES - 1):
        top.faults.add(f"{played} bundles played after a STOP with {started} due, outside {HANDED_LEAST} to "
                       f"{HANDED_MOST} more")

    # Exactly the first bundles, as the model plays them. The model does not
    # stall issue on the full queue, which moves no event while none is late.
    expected = top.expect(with_program(setup, backlog_program(played)), cursor, last, exact=False)
    top.faults.check("model: late events", sum(expected.late_count), 0)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.check("ERR after STOP", sorted(await top.errors()), sorted(expected.errors - {"HALT"}))
    await top.check_results("after STOP", expected)
    top.check_records("after STOP", await top.records(), expected.records)
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lane_memory_in_core_reset(dut):
    """An envelope refused while a pulse waits is taken in the core reset, which drains the block, and plays next."""
    top = Top(dut)
    waiting = "QBUNDLE 1, wait 4000\n X90 0x0001\nspin: BEQ r0, r0, spin"
    setup = setup_for(waiting, xy_tones=(0,))
    await top.bring_up(setup)
    host = top.host
    envelope = review.drive_envelope(scale=-0.5)
    data = review.complex_bytes(envelope[: review.TONE_SAMPLES])

    await top.run()
    await top.access("envelope write with a pulse queued", True, hostlib.TONE_ENV, data, AxiResp.SLVERR)
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    status = await host.csr(hostlib.STATUS)
    top.faults.check("DRAINED in the core reset", status >> 2 & 1, 1)
    await top.access("envelope write in the core reset", True, hostlib.TONE_ENV, data, AxiResp.OKAY)
    await host.set_csr(hostlib.CTRL, 0)
    await top.read_back("envelope after the core reset", hostlib.TONE_ENV, data)
    top.faults.check("ERR", sorted(await top.errors()), ["BUSY_WRITE"])

    # The next run plays the new envelope
    second = with_program(setup, "QBUNDLE 1, wait 0\n X90 0x0001\n HALT")
    second.tone_envelopes = {**setup.tone_envelopes, 0: envelope}
    await host.load_program(second.program)
    cursor = await top.run()
    last = await top.finish()
    top.compare_dac(top.expect(second, cursor, last), top.run_cycle(cursor), last)
    top.faults.finish()
