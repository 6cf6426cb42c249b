"""Top-level tests of host writes that meet an event of the block in one cycle."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

import host as hostlib
from reset_bench import EPOCH, Top, setup_for, with_program

WATCHDOG_US = 400

MEASURED = """
        QBUNDLE 2, wait 0
          X90     0x0001
          MEAS    0x0100
        QBUNDLE 1, wait 40
          MEAS    0x0001
        FMR     r1, q0
        SW      r1, 0(r0)
        QBUNDLE 1, wait 0
          X90     0x0002 if q0
        HALT
"""

PULSES = """
        QBUNDLE 1, wait 0
          X90     0x0001
        QBUNDLE 1, wait 40
          X90     0x0002
        HALT
        QBUNDLE 1, wait 0
          X90     0x0004
        HALT
"""
# START_PC of the second program of PULSES
SECOND_START = 5


def word_bytes(*words):
    return b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)


def write_cycles(top, mark):
    """Cycle in which each single-beat write since ``mark`` is performed.

    By the interface specification: the latest of the second cycle after its
    AW beat is accepted, the first cycle after its W beat is accepted and the
    cycle after the write before it.
    """
    aw = [sample.cycle for sample in top.ports.transfers("aw", mark)]
    w = [sample.cycle for sample in top.ports.transfers("w", mark)]
    cycles = []
    for aw_cycle, w_cycle in zip(aw, w):
        cycles.append(max(aw_cycle + 2, w_cycle + 1, cycles[-1] + 1 if cycles else 0))
    return cycles


async def back_to_back(host, writes):
    """Start single-beat writes (address, 8 bytes) at once, so the master sends them in order without gaps."""
    tasks = [cocotb.start_soon(host.write(address, data, expect=None)) for address, data in writes]
    return [await task for task in tasks]


def ctrl(value):
    return (hostlib.CSR + hostlib.CTRL, value.to_bytes(8, "little"))


def filler():
    return (hostlib.CSR + hostlib.IRQ_EN, bytes(8))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def run_clears_core_reset(dut):
    """RUN in the write that clears CORE_RESET starts the core in the next cycle, and the run matches the model."""
    top = Top(dut)
    setup = setup_for(MEASURED, weight_qubits=(0, 8))
    await top.bring_up(setup)
    host = top.host
    await host.write(hostlib.SCRATCHPAD, bytes(8))

    await host.set_csr(hostlib.CTRL, hostlib.CTRL_CORE_RESET)
    await ClockCycles(dut.clk, 20)
    mark = top.ports.mark()
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)
    (run_write,) = write_cycles(top, mark)
    cursor = await host.csr(hostlib.CURSOR_START)
    top.faults.check("cycle the RUN takes effect, after its write's cycle", top.run_cycle(cursor) - run_write, 1)
    status = await host.csr(hostlib.STATUS)
    top.faults.check("STATUS.CORE_RESET after the RUN", status >> 6 & 1, 0)

    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.check("ERR", sorted(await top.errors()), sorted(expected.errors))
    top.faults.check("core state", await host.csr(hostlib.STATUS) & 3, hostlib.HALTED)
    await top.check_results("run out of the core reset", expected)
    top.check_records("run out of the core reset", await top.records(), expected.records)
    top.faults.check("RECORD_COUNT once popped", await top.record_count(), (0, 32))
    spad = await host.read(hostlib.SCRATCHPAD, 4)
    top.faults.check("scratchpad word 0", int.from_bytes(spad, "little"), expected.scratchpad[0])
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def writes_behind_run(dut):
    """A program write right behind a RUN is refused whole, and a START_PC write behind it waits for the next RUN."""
    top = Top(dut)
    setup = setup_for(PULSES)
    await top.bring_up(setup)
    host = top.host
    halts = word_bytes(setup.program[4], setup.program[4])

    mark = top.ports.mark()
    start_pc = (hostlib.CSR + hostlib.START_PC, SECOND_START.to_bytes(8, "little"))
    responses = await back_to_back(host, [ctrl(hostlib.CTRL_RUN), (hostlib.PROGRAM, halts), start_pc])
    cycles = write_cycles(top, mark)
    if len(cycles) != 3 or cycles[1] != cycles[0] + 1:
        top.faults.add(f"writes performed in cycles {cycles}: the program beat is not right behind the RUN")
    top.faults.check("responses of RUN, program write and START_PC", responses,
                     [AxiResp.OKAY, AxiResp.SLVERR, AxiResp.OKAY])
    cursor = await host.csr(hostlib.CURSOR_START)
    top.faults.check("cycle the RUN takes effect", top.run_cycle(cursor) - cycles[0], 1)

    last = await top.finish()
    expected = top.expect(setup, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    halted_at_once = top.expect(with_program(setup, "HALT\n"), cursor, last, exact=False)
    top.check_sensitive("program write behind RUN", expected, halted_at_once, top.run_cycle(cursor), last,
                        (("xy", 0),))
    top.faults.check("ERR", sorted(await top.errors()), sorted(expected.errors | {"BUSY_WRITE"}))
    top.faults.check("program after the refused write", await host.read(hostlib.PROGRAM, 8),
                     word_bytes(*setup.program[:2]))
    top.faults.check("HALT_INFO PC of the first run", await host.csr(hostlib.HALT_INFO) & 0x3FFF, 4)

    # The START_PC written behind the RUN starts the next one
    await host.clear_errors()
    cursor = await top.run()
    last = await top.finish()
    top.faults.check("HALT_INFO PC of the second run", await host.csr(hostlib.HALT_INFO) & 0x3FFF, SECOND_START + 2)
    second = with_program(setup, PULSES.split("HALT", 1)[1])
    top.compare_dac(top.expect(second, cursor, last), top.run_cycle(cursor), last)
    top.faults.finish()


async def halted_cycle(top, limit=64):
    """First bench cycle in which the core state that STATUS shows is HALTED."""
    dut = top.dut
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if int(dut.u_host_port.core_state.value) == hostlib.HALTED:
            return top.bench.cycle
    return None


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stop_meets_halt(dut):
    """STOP written around the cycle the core halts: the halt stands if it came first, otherwise STOP wins."""
    top = Top(dut)
    setup = setup_for("HALT\nHALT\n")
    await top.bring_up(setup)
    host = top.host

    # Reference: cycles from the RUN's write to the first cycle that reads HALTED
    mark = top.ports.mark()
    watch = cocotb.start_soon(halted_cycle(top))
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)
    halted = await watch
    (run_write,) = write_cycles(top, mark)
    if halted is None:
        top.faults.add("the reference run did not halt")
        top.faults.finish()
    lead = halted - run_write

    outcomes = set()
    for fill in range(lead + 2):
        # HALT_INFO first holds another PC
        await host.set_csr(hostlib.START_PC, 1)
        await host.run()
        await top.wait_state(hostlib.HALTED)
        await host.set_csr(hostlib.START_PC, 0)
        await host.clear_errors()
        before = await host.csr(hostlib.HALT_INFO)

        mark = top.ports.mark()
        await back_to_back(host, [ctrl(hostlib.CTRL_RUN)] + [filler()] * fill + [ctrl(hostlib.CTRL_STOP)])
        cycles = write_cycles(top, mark)
        await ClockCycles(dut.clk, 8)
        halt_cycle = cycles[0] + lead
        halt_wins = cycles[-1] + 1 >= halt_cycle
        outcomes.add(halt_wins)
        label = f"STOP {cycles[-1] - cycles[0]} cycles after the RUN, halt seen {lead} cycles after it"
        status = await host.csr(hostlib.STATUS)
        errors = await top.errors()
        if halt_wins:
            top.faults.check(f"{label}: core state", status & 3, hostlib.HALTED)
            top.faults.check(f"{label}: ERR", sorted(errors), ["HALT"])
            top.faults.check(f"{label}: HALT_INFO", await host.csr(hostlib.HALT_INFO), 1 << 16)
        else:
            top.faults.check(f"{label}: core state", status & 3, hostlib.STOPPED)
            top.faults.check(f"{label}: ERR", sorted(errors), [])
            top.faults.check(f"{label}: HALT_INFO", await host.csr(hostlib.HALT_INFO), before)
    top.faults.check("outcomes seen in the sweep", sorted(outcomes), [False, True])
    top.faults.finish()


async def sync_near_write(top, mark, index, offset):
    """Raise sync_in so that its edge is judged ``offset`` cycles after write ``index`` since ``mark``.

    The edge is judged in the cycle after sync_in first goes high. The plan
    takes the writes to be performed one a cycle from the first, which the
    caller checks afterwards. Returns the cycle in which sync_in went high,
    or None if that cycle had passed when the first write was seen.
    """
    bench = top.bench
    while True:
        await FallingEdge(top.dut.clk)
        await ReadOnly()
        cycles = write_cycles(top, mark)
        if not cycles:
            continue
        high = cycles[0] + index + offset - 1
        if bench.cycle >= high - 1:
            return None
        while bench.cycle < high - 1:
            await FallingEdge(top.dut.clk)
            await ReadOnly()
        bench._sync_request = True
        return high


async def sync_case(top, writes, index, offset, honoured):
    """Send ``writes`` with a SYNC edge judged ``offset`` cycles after write ``index``.

    ``honoured(offset)`` gives the epoch that the edge loads, or None when it
    does nothing. The TIMEBASE and the SYNC bits of ERR are checked against it.
    """
    bench = top.bench
    host = top.host
    await host.clear_errors()
    kept = (bench.sync_cycle, bench.epoch)
    mark = top.ports.mark()
    task = cocotb.start_soon(sync_near_write(top, mark, index, offset))
    await back_to_back(host, writes)
    high = await task
    cycles = write_cycles(top, mark)
    if high is None or high + 1 - cycles[index] != offset:
        top.faults.add(f"SYNC for offset {offset} not placed: sync_in high in {high}, writes in cycles {cycles}")
        return
    await ClockCycles(top.dut.clk, 6)
    want = honoured(offset)
    if want is None:
        bench.sync_cycle, bench.epoch = kept
    else:
        bench.sync_cycle, bench.epoch = high + 2, want & ~3
    before, value, after = await bench.read_timebase()
    if not bench.timebase_cycle(before) <= value >> 2 <= bench.timebase_cycle(after):
        top.faults.add(f"edge {offset} cycles after the write: TIMEBASE {value} not in timebase cycles "
                       f"{bench.timebase_cycle(before)} to {bench.timebase_cycle(after)} (epoch {want})")
    sync_errors = hostlib.err_names(await host.csr(hostlib.ERR)) & {"SYNC_DONE", "SYNC_IGNORED"}
    top.faults.check(f"edge {offset} cycles after the write: SYNC bits of ERR", sorted(sync_errors),
                     ["SYNC_DONE"] if want is not None else [])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sync_meets_writes(dut):
    """EPOCH and SYNC_ARM written in the cycles around the one in which a SYNC edge is judged."""
    top = Top(dut)
    setup = setup_for("HALT\n")
    await top.bring_up(setup)
    host = top.host
    old_epoch, new_epoch = EPOCH + 0x4000_0000, EPOCH + 0x8000_0000

    async def armed():
        return await host.csr(hostlib.STATUS) >> 4 & 1

    # EPOCH written in the judging cycle or later applies to the next edge
    for offset in (-1, 0, 1):
        await host.arm_sync(old_epoch)
        writes = [filler()] * 3 + [(hostlib.CSR + hostlib.EPOCH, new_epoch.to_bytes(8, "little"))]
        await sync_case(top, writes, 3, offset, lambda d: new_epoch if d > 0 else old_epoch)
        top.faults.check(f"SYNC_ARMED after an EPOCH write {offset} cycles before the edge", await armed(), 0)

    # SYNC_ARM written in the judging cycle, while clear, waits for the next edge
    await host.set_csr(hostlib.EPOCH, EPOCH)
    for offset in (-1, 0, 1):
        top.faults.check("SYNC_ARMED before the case", await armed(), 0)
        await sync_case(top, [filler()] * 3 + [ctrl(hostlib.CTRL_SYNC_ARM)], 3, offset,
                        lambda d: EPOCH if d > 0 else None)
        if offset <= 0:
            top.faults.check(f"SYNC_ARMED after an arm {-offset} cycles after the edge", await armed(), 1)
            await top.bench.sync(EPOCH)
        top.faults.check(f"SYNC_ARMED once the arm with offset {offset} is used", await armed(), 0)

    # SYNC_ARM written in the cycle after the judging cycle stays set for the next edge
    for offset in (-2, -1, 0):
        await host.set_csr(hostlib.CTRL, hostlib.CTRL_SYNC_ARM)
        await sync_case(top, [filler()] * 3 + [ctrl(hostlib.CTRL_SYNC_ARM)], 3, offset, lambda d: EPOCH)
        stays = offset <= -1
        top.faults.check(f"SYNC_ARMED after an arm {-offset} cycles after an honoured edge", await armed(), int(stays))
        if stays:
            await top.bench.sync(EPOCH)
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commit_meets_writes(dut):
    """COMMIT and shadow writes right behind a COMMIT on a drained block: what joins the copy and what follows it."""
    top = Top(dut)
    setup = setup_for("HALT\n")
    await top.bring_up(setup)
    host = top.host
    tone = [hostlib.CAL_SHADOW + 8 * index for index in range(3)]
    active = [hostlib.CAL_ACTIVE + 8 * index for index in range(3)]

    async def version():
        return await host.csr(hostlib.VERSION)

    # A shadow write before the COMMIT is in the new version, one right behind it is not
    start = await version()
    old = [await host.read64(address) for address in active]
    await host.write64(tone[0], 0x1111_0000_1111)
    mark = top.ports.mark()
    await back_to_back(host, [ctrl(hostlib.CTRL_COMMIT), (tone[1], (0x2222_0000_2222).to_bytes(8, "little"))])
    cycles = write_cycles(top, mark)
    if cycles[1:] != [cycles[0] + 1]:
        top.faults.add(f"writes performed in cycles {cycles}: the shadow write is not right behind the COMMIT")
    await top.wait_commit()
    top.faults.check("VERSION after one COMMIT", await version(), (start + 1) & 0xFFFF)
    top.faults.check("active TONE[0] written before the COMMIT", await host.read64(active[0]), 0x1111_0000_1111)
    top.faults.check("active TONE[1] written behind the COMMIT", await host.read64(active[1]), old[1])
    top.faults.check("shadow TONE[1] written behind the COMMIT", await host.read64(tone[1]), 0x2222_0000_2222)

    # A COMMIT right behind a COMMIT joins its copy; one more write behind, it asks for another
    for fill, steps in ((0, 1), (1, 2)):
        start = await version()
        mark = top.ports.mark()
        await back_to_back(host, [ctrl(hostlib.CTRL_COMMIT)] + [filler()] * fill + [ctrl(hostlib.CTRL_COMMIT)])
        cycles = write_cycles(top, mark)
        if cycles[-1] != cycles[0] + 1 + fill:
            top.faults.add(f"writes performed in cycles {cycles}, not one a cycle")
        await top.wait_commit()
        top.faults.check(f"VERSION steps for two COMMITs {fill + 1} cycles apart", (await version() - start) & 0xFFFF,
                         steps)
    top.faults.check("active TONE[1] after the later commits", await host.read64(active[1]), 0x2222_0000_2222)
    top.faults.finish()


REBASE = 0x078
NEVER_FREE = 40

SHOTS = """
        QBUNDLE 1, wait 0
          MEAS    0x0001
        QSHOT
        QBUNDLE 1, wait 0
          X90     0x0002
        QSHOT
        QBUNDLE 1, wait 0
          X90     0x0004
        HALT
"""


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def record_reserve_meets_boundary(dut):
    """A RECORD_CFG write counts from the cycle after its write, and one in the cycle a boundary is left applies to the next."""
    top = Top(dut)
    setup = setup_for(SHOTS, weight_qubits=(0,))
    await top.bring_up(setup)
    host = top.host
    reserve = hostlib.CSR + hostlib.RECORD_CFG

    # A reserve that never frees holds the first boundary
    await host.set_csr(hostlib.RECORD_CFG, NEVER_FREE)
    cursor = await top.run()
    await top.wait_timebase((cursor >> 2) + 400)
    rebase = await host.csr(REBASE)
    top.faults.check("REBASE held at the first boundary", rebase, cursor)

    # Free it, and raise it again right behind: the first boundary is left in
    # the cycle after the first write, and the second boundary waits
    mark = top.ports.mark()
    await back_to_back(host, [(reserve, bytes(8)), (reserve, NEVER_FREE.to_bytes(8, "little"))])
    cycles = write_cycles(top, mark)
    if cycles[1:] != [cycles[0] + 1]:
        top.faults.add(f"writes performed in cycles {cycles}: the second write is not right behind the first")
    left = top.bench.timebase_cycle(cycles[0] + 1)
    await ClockCycles(dut.clk, 400)
    top.faults.check("REBASE after the first boundary", await host.csr(REBASE), 1 << 48 | 4 * left + 192)
    await host.set_csr(hostlib.RECORD_CFG, 0)
    await top.finish()
    top.faults.check("REBASE count after the second boundary", await host.csr(REBASE) >> 48, 2)
    top.faults.finish()


async def first_push(top, limit=2000):
    """Bench cycle in which the next record enters the record FIFO."""
    dut = top.dut
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if int(dut.u_results.u_fifo.wr_en.value):
            return top.bench.cycle
    return None


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def record_read_meets_arrival(dut):
    """RECORD_HI read reaching results just before, in and after the cycle a record enters an empty FIFO."""
    top = Top(dut)
    setup = setup_for("QBUNDLE 1, wait 0\n MEAS 0x0001\nHALT\n", weight_qubits=(0,))
    await top.bring_up(setup)
    host = top.host
    record_hi = hostlib.RESULTS + hostlib.RECORD_HI

    # Reference run: cycles from the RUN's write to the record's arrival, and
    # from the call of a read to its AR beat
    mark = top.ports.mark()
    watch = cocotb.start_soon(first_push(top))
    await host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)
    (run_write,) = write_cycles(top, mark)
    arrival = await watch
    if arrival is None:
        top.faults.add("no record in the reference run")
        top.faults.finish()
    lead = arrival - run_write
    await top.finish()
    await host.pop_records()
    await FallingEdge(dut.clk)
    called = top.bench.cycle
    mark = top.ports.mark()
    await host.axi.read(hostlib.RESULTS + hostlib.RECORD_COUNT, 8)
    ar_delay = top.ports.transfers("ar", mark)[0].cycle - called

    seen = set()
    for planned in (-2, -1, 0, 1, 2):
        mark = top.ports.mark()
        watch = cocotb.start_soon(first_push(top))
        await host.set_csr(hostlib.CTRL, hostlib.CTRL_RUN)
        (run_write,) = write_cycles(top, mark)
        # The read reaches results in the third cycle after its AR beat
        call_at = run_write + lead + planned - 3 - ar_delay
        while top.bench.cycle < call_at:
            await FallingEdge(dut.clk)
        read_mark = top.ports.mark()
        response = await host.axi.read(record_hi, 8)
        arrival = await watch
        reached = top.ports.transfers("ar", read_mark)[0].cycle + 3
        offset = reached - arrival
        seen.add(offset)
        value = int.from_bytes(bytes(response.data), "little")
        await top.finish()
        held, _ = await top.record_count()
        label = f"RECORD_HI reaching results {offset} cycles after the record"
        if offset <= 0:
            top.faults.check(f"{label}: data", value, 0)
            top.faults.check(f"{label}: records held after it", held, 1)
        else:
            top.faults.check(f"{label}: valid bit", value >> 63, 1)
            top.faults.check(f"{label}: records held after it", held, 0)
        await host.pop_records()
    missing = {-1, 0, 1} - seen
    if missing:
        top.faults.add(f"offsets {sorted(missing)} not reached, only {sorted(seen)}")
    top.faults.finish()


async def run_takes_effect(top, label, mark):
    """After the RUN, the last write since ``mark``: it takes effect in the cycle after its write cycle."""
    cycles = write_cycles(top, mark)
    cursor = await top.host.csr(hostlib.CURSOR_START)
    top.faults.check(f"{label}: cycle the RUN takes effect, after its write cycle", top.run_cycle(cursor) - cycles[-1], 1)
    await top.wait_state(hostlib.HALTED)
    return cycles


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_cycle_with_b_held_or_aw_late(dut):
    """The write-cycle rule for a RUN behind a write whose B response waits, and with AW and W accepted apart."""
    top = Top(dut)
    setup = setup_for("HALT\n")
    await top.bring_up(setup)
    host = top.host
    channels = host.axi.write_if
    run = ctrl(hostlib.CTRL_RUN)

    # The write before the RUN has its B response waiting in the RUN's write cycle
    for gap in (3, 8):
        for hold in (2, 24):
            label = f"RUN {gap} cycles behind a write whose B waits until {hold} cycles after the RUN"
            mark = top.ports.mark()
            channels.b_channel.pause = True
            first = cocotb.start_soon(host.write(*filler(), expect=None))
            await ClockCycles(dut.clk, gap)
            second = cocotb.start_soon(host.write(*run, expect=None))
            while len(write_cycles(top, mark)) < 2:
                await FallingEdge(dut.clk)
            await ClockCycles(dut.clk, hold)
            run_write = write_cycles(top, mark)[1]
            waiting = [sample for sample in top.ports.since(mark)
                       if sample.cycle == run_write and sample.valid["b"] and not sample.ready["b"]]
            if not waiting:
                top.faults.add(f"{label}: no B response waited in the RUN's write cycle")
            channels.b_channel.pause = False
            top.faults.check(f"{label}: responses", [await first, await second], [AxiResp.OKAY, AxiResp.OKAY])
            await run_takes_effect(top, label, mark)

    # AW held back behind W, and W held back behind AW
    for late, early in (("aw", "w"), ("w", "aw")):
        held = getattr(channels, f"{late}_channel")
        for delay in (1, 2, 3, 5):
            label = f"{late.upper()} sent {delay} cycles after {early.upper()}"
            mark = top.ports.mark()
            held.pause = True
            task = cocotb.start_soon(host.write(*run, expect=None))
            while top.ports.first_valid(early, mark) is None:
                await FallingEdge(dut.clk)
            await ClockCycles(dut.clk, delay)
            held.pause = False
            top.faults.check(f"{label}: response", await task, AxiResp.OKAY)
            cycles = await run_takes_effect(top, label, mark)
            accepted = {channel: top.ports.transfers(channel, mark)[0].cycle for channel in ("aw", "w")}
            if accepted[late] <= accepted[early] and delay > 1:
                top.faults.add(f"{label}: {late.upper()} accepted in {accepted[late]}, "
                               f"not after {early.upper()} in {accepted[early]}")
            dut._log.info(f"{label}: AW in {accepted['aw']}, W in {accepted['w']}, performed in {cycles[-1]}")
    top.faults.finish()


async def read_reaching(top, address, reach, ar_delay):
    """A single-beat read planned to reach its unit in bench cycle ``reach``; returns (value, cycle reached)."""
    while top.bench.cycle < reach - 3 - ar_delay:
        await FallingEdge(top.dut.clk)
    mark = top.ports.mark()
    response = await top.host.axi.read(address, 8)
    reached = top.ports.transfers("ar", mark)[0].cycle + 3
    return int.from_bytes(bytes(response.data), "little"), reached


async def read_delay(top):
    """Cycles from the call of a read on an idle port to the acceptance of its AR beat."""
    await FallingEdge(top.dut.clk)
    called = top.bench.cycle
    mark = top.ports.mark()
    await top.host.axi.read(hostlib.RESULTS + hostlib.RESULT, 8)
    return top.ports.transfers("ar", mark)[0].cycle - called


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_timing_of_results_and_calibration(dut):
    """RESULT reads around the cycle a result is first seen, and active calibration reads around a commit."""
    top = Top(dut)
    setup = setup_for("QBUNDLE 1, wait 0\n MEAS 0x0001\nHALT\n", weight_qubits=(0,))
    await top.bring_up(setup)
    host = top.host
    ar_delay = await read_delay(top)
    result = hostlib.RESULTS + hostlib.RESULT

    # A window of 32 samples at CURSOR_START is seen in RESULT[0] from W + 10
    seen = set()
    for planned in (-2, -1, 0, 1, 2):
        old = await host.read64(result)
        cursor = await top.run()
        last_sample = (cursor + 31) >> 2
        reach = top.bench.bench_cycle(last_sample + 10 + planned)
        value, reached = await read_reaching(top, result, reach, ar_delay)
        offset = top.bench.timebase_cycle(reached) - (last_sample + 10)
        seen.add(offset)
        label = f"RESULT[0] reaching results {offset} cycles after W + 10"
        if offset < 0:
            top.faults.check(f"{label}: old value", value, old)
        else:
            top.faults.check(f"{label}: sequence number", value >> 8 & 0xFF, (old >> 8) + 1 & 0xFF)
        await top.finish()
        await host.pop_records()
    if {-1, 0, 1} - seen:
        top.faults.add(f"RESULT offsets {sorted({-1, 0, 1} - seen)} not reached, only {sorted(seen)}")

    # COMMIT on the drained block, three writes behind a filler: the copy
    # starts in S = P + 1 and the registers are active from S + 2
    seen = set()
    active = hostlib.CAL_ACTIVE
    for planned in (-2, -1, 0, 1, 2):
        old = await host.read64(active)
        new = old ^ (0x0101_0101 << (planned + 2))
        await host.write64(hostlib.CAL_SHADOW, new)
        mark = top.ports.mark()
        writes = cocotb.start_soon(back_to_back(host, [filler()] * 3 + [ctrl(hostlib.CTRL_COMMIT)]))
        while not write_cycles(top, mark):
            await FallingEdge(dut.clk)
        activation = write_cycles(top, mark)[0] + 3 + 3
        value, reached = await read_reaching(top, active, activation + planned, ar_delay)
        await writes
        cycles = write_cycles(top, mark)
        if cycles[-1] != cycles[0] + 3:
            top.faults.add(f"writes performed in cycles {cycles}, not one a cycle")
        offset = reached - (cycles[-1] + 3)
        seen.add(offset)
        await top.wait_commit()
        label = f"active TONE[0] reaching the bank {offset} cycles after S + 2"
        top.faults.check(label, value, new if offset >= 0 else old)
    if {-1, 0, 1} - seen:
        top.faults.add(f"calibration offsets {sorted({-1, 0, 1} - seen)} not reached, only {sorted(seen)}")
    top.faults.finish()
