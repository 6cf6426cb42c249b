"""Top-level tests of a host that drives after the falling edge, and of resets one edge long."""

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_reset"))

import cocotb  # noqa: E402
from cocotb.triggers import ClockCycles, FallingEdge  # noqa: E402
from cocotbext.axi import AxiResp  # noqa: E402

import host as hostlib  # noqa: E402
from late_master import LateMaster, burst_faults, park_cocotbext, read_words  # noqa: E402
from reset_bench import EPOCH, Top, read_csrs, setup_for, with_program  # noqa: E402
from test_top_reset import TRAFFIC  # noqa: E402

WATCHDOG_US = 400
ID_VALUE = 0x52514350
SHORT = TRAFFIC.replace("lc0, 24", "lc0, 3")


def words(seed, count):
    rng = random.Random(seed)
    return [rng.getrandbits(64) for _ in range(count)]


def pattern(seed, busy):
    """A READY that is low in a random ``busy`` share of cycles."""
    rng = random.Random(seed)
    levels = {}

    def ready(cycle):
        if cycle not in levels:
            levels[cycle] = rng.random() >= busy
        return levels[cycle]

    return ready


async def late_host(dut):
    """The block out of reset with the falling-edge master on its port."""
    top = Top(dut)
    await top.bench.start()
    await FallingEdge(dut.clk)
    park_cocotbext(top.host.axi)
    master = LateMaster(dut).start()
    await ClockCycles(dut.clk, 2)
    return top, master


def check_bursts(top, master, label, bursts, write):
    for index, burst_item in enumerate(bursts):
        for fault in burst_faults(f"{label} {index}", burst_item, write):
            top.faults.add(fault)
    for fault in master.faults:
        top.faults.add(fault)
    master.faults.clear()


# AXI with a master that drives after the falling edge


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def optable_write_back_to_back(dut):
    """A 4-beat write to the opcode table with the W beats offered back to back, then read back."""
    top, master = await late_host(dut)
    entry = words(1, 4)
    address = hostlib.OPTABLE + 32 * 0x45
    write = master.write(id=3, address=address, words=entry)
    await master.wait([write])
    check_bursts(top, master, "opcode table write", [write], True)
    accepted = [beat.accept_cycle for beat in write.beats]
    stalled = any(later - earlier > 1 for earlier, later in zip(accepted, accepted[1:]))
    top.faults.check("WREADY dropped inside the burst, so the master held a beat", stalled, True)

    read = master.read(id=5, address=address, beats=4)
    await master.wait([read])
    check_bursts(top, master, "opcode table read", [read], False)
    top.faults.check("opcode table entry read back", read_words(read), entry)
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def register_reads_in_flight(dut):
    """Single-beat register reads offered back to back with R held back, answered in order."""
    top, master = await late_host(dut)
    values = {hostlib.START_PC: 0x2A5, hostlib.IRQ_EN: 0x4321, hostlib.EPOCH: 0x0000_0012_3456_7890}
    writes = [master.write(id=index, address=hostlib.CSR + offset, words=[value])
              for index, (offset, value) in enumerate(values.items())]
    await master.wait(writes)
    check_bursts(top, master, "register write", writes, True)

    # RREADY held low at first, so every read waits in the port
    offsets = [hostlib.ID, hostlib.START_PC, hostlib.IRQ_EN, hostlib.EPOCH] * 2
    start = master.cycle + 1
    master.rready = lambda cycle: cycle >= start + 16
    reads = [master.read(id=8 + index, address=hostlib.CSR + offset, beats=1) for index, offset in enumerate(offsets)]
    await master.wait(reads)
    check_bursts(top, master, "register read", reads, False)
    accepted = [read.accept_cycle for read in reads]
    first_r = min(read.response[0][4] for read in reads)
    top.log.info(f"AR taken in cycles {accepted}, first R beat in {first_r}")
    top.faults.check("reads in flight before the first R beat, at least three",
                     sum(cycle < first_r for cycle in accepted) >= 3, True)
    expected = [ID_VALUE if offset == hostlib.ID else values[offset] for offset in offsets]
    top.faults.check("register read data", [read_words(read)[0] for read in reads], expected)
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def burst_reads_with_rready_low(dut):
    """4-beat reads of the scratchpad with RREADY low in some cycles."""
    top, master = await late_host(dut)
    image = words(2, 16)
    write = master.write(id=1, address=hostlib.SCRATCHPAD, words=image)
    await master.wait([write])
    check_bursts(top, master, "scratchpad write", [write], True)

    master.rready = pattern(3, 0.4)
    reads = [master.read(id=4 + index, address=hostlib.SCRATCHPAD + 32 * index, beats=4) for index in range(4)]
    await master.wait(reads)
    check_bursts(top, master, "scratchpad read", reads, False)
    top.faults.check("scratchpad read back", [word for read in reads for word in read_words(read)], image)
    stalls = sum(1 for read in reads for (_, _, _, _, cycle), (_, _, _, _, after) in
                 zip(read.response, read.response[1:]) if after - cycle > 1)
    top.faults.check("R beats that waited for RREADY", stalls > 0, True)
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def register_writes_with_bready_low(dut):
    """Single-beat register writes with different IDs and BREADY low in some cycles."""
    top, master = await late_host(dut)
    master.bready = pattern(4, 0.5)
    values = [(hostlib.START_PC, 0x0123, 13), (hostlib.IRQ_EN, 0x0F0F, 2), (hostlib.EPOCH, 0x0000_00AB_CDEF_0120, 9),
              (hostlib.START_PC, 0x1FFF, 6), (hostlib.IRQ_EN, 0x00FF, 13), (hostlib.RECORD_CFG, 3, 0)]
    writes = [master.write(id=id, address=hostlib.CSR + offset, words=[value]) for offset, value, id in values]
    await master.wait(writes)
    check_bursts(top, master, "register write", writes, True)
    order = [write.accept_cycle for write in writes]
    top.faults.check("AW beats taken in order", order, sorted(order))

    master.bready = lambda cycle: True
    offsets = [hostlib.START_PC, hostlib.IRQ_EN, hostlib.EPOCH, hostlib.RECORD_CFG]
    reads = [master.read(id=index, address=hostlib.CSR + offset, beats=1) for index, offset in enumerate(offsets)]
    await master.wait(reads)
    check_bursts(top, master, "register read", reads, False)
    top.faults.check("registers after the writes", [read_words(read)[0] for read in reads],
                     [0x1FFF, 0x00FF, 0x0000_00AB_CDEF_0120, 3])
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_data_before_address(dut):
    """A 4-beat scratchpad write whose first W beat is taken before its AW."""
    top, master = await late_host(dut)
    image = words(5, 4)
    start = master.cycle + 1
    write = master.write(id=7, address=hostlib.SCRATCHPAD + 0x100, words=image, offer_cycle=start + 6,
                         w_offer_cycle=start)
    await master.wait([write])
    check_bursts(top, master, "scratchpad write", [write], True)
    top.faults.check("first W beat taken before the AW", write.beats[0].accept_cycle < write.accept_cycle, True)

    master.rready = pattern(6, 0.3)
    read = master.read(id=2, address=hostlib.SCRATCHPAD + 0x100, beats=4)
    await master.wait([read])
    check_bursts(top, master, "scratchpad read", [read], False)
    top.faults.check("scratchpad read back", read_words(read), image)
    top.faults.finish()


# Resets one edge long


async def one_edge_reset(top):
    """Pull rst_n low for exactly one rising edge and start a read and a write in the first cycle after it."""
    dut = top.dut
    mark = top.ports.mark()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    top.bench.capture.clear()
    top.bench.adc_words.clear()
    top.bench.sync_cycle = None
    dut.rst_n.value = 1
    epoch = 0x0000_0000_5A5A_5A50
    first_read = cocotb.start_soon(top.host.axi.read(hostlib.PROGRAM, 8))
    first_write = cocotb.start_soon(top.host.axi.write(hostlib.CSR + hostlib.EPOCH, epoch.to_bytes(8, "little")))
    read_response = await first_read
    write_response = await first_write
    samples = top.ports.since(mark)
    top.faults.check("edges that sampled rst_n low", sum(sample.reset for sample in samples), 1)
    for name in ("ar", "aw", "w"):
        sample = top.ports.first_valid(name, mark)
        top.faults.check(f"bench cycle of the first {name.upper()} after rst_n", sample and sample.cycle, 1)
    top.faults.check("response to the read in the first cycle", read_response.resp, AxiResp.OKAY)
    top.faults.check("response to the write in the first cycle", write_response.resp, AxiResp.OKAY)
    return int.from_bytes(bytes(read_response.data), "little"), epoch


async def check_block_reset(top, setup, program_words, epoch):
    """Registers, calibration and VERSION at their reset values, memories kept."""
    host = top.host
    values = await read_csrs(host)
    top.faults.check("ID", values["ID"], ID_VALUE)
    for name in ("CTRL", "START_PC", "ERR", "IRQ_EN", "HALT_INFO", "CURSOR_START", "LATE_INFO", "SAT", "RECORD_CFG",
                 "VERSION", "ERR_INFO"):
        top.faults.check(f"{name} after rst_n", values[name], 0)
    top.faults.check("STATUS after rst_n, all but DRAINED", values["STATUS"] & ~hostlib.STATUS_DRAINED, 0)
    top.faults.check("EPOCH written in the first cycle", values["EPOCH"], epoch)
    top.faults.check("LANE_CNT after rst_n", values["LANE_CNT"], ([0] * 24, [0] * 24))
    top.faults.check("RESULT after rst_n", [value & 0xFF07 for value in await host.results()], [0] * 16)
    top.faults.check("active calibration after rst_n", await host.read(hostlib.CAL_ACTIVE, 0x200), bytes(0x200))
    top.faults.check("program words 0 and 1 read in the first cycle",
                     [program_words & 0xFFFFFFFF, program_words >> 32], setup.program[:2])
    program = await host.read(hostlib.PROGRAM, 4 * len(setup.program))
    top.faults.check("program after rst_n", program, b"".join(word.to_bytes(4, "little") for word in setup.program))


async def second_run(top, setup):
    """Commit the setup again and run a short program against the model."""
    host = top.host
    await top.load(setup)
    top.faults.check("VERSION after reloading", await host.commit(), 1)
    await top.bench.sync(EPOCH)
    expected = await play_short(top, setup)
    await top.check_results("second program", expected)


async def play_short(top, setup):
    """Run a short program on the committed setup and compare the buses and ERR with the model."""
    await top.host.clear_errors()
    second = with_program(setup, SHORT)
    await top.host.load_program(second.program)
    cursor = await top.run()
    last = await top.finish()
    expected = top.expect(second, cursor, last)
    top.compare_dac(expected, top.run_cycle(cursor), last)
    top.faults.check("ERR after the second program", sorted(await top.errors()), sorted(expected.errors))
    return expected


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_one_edge_after_commit(dut):
    """rst_n for one edge on a stopped, drained block whose commit set VERSION to 1."""
    top = Top(dut)
    setup = setup_for(TRAFFIC, weight_qubits=(8,))
    await top.bring_up(setup)
    host = top.host
    await host.wait_drained()
    top.faults.check("VERSION before rst_n", await host.csr(hostlib.VERSION), 1)
    active = await host.read(hostlib.CAL_ACTIVE, 0x200)
    top.faults.check("a commit made the active calibration nonzero", active != bytes(0x200), True)

    program_words, epoch = await one_edge_reset(top)
    await check_block_reset(top, setup, program_words, epoch)
    await second_run(top, setup)
    top.faults.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_one_edge_mid_traffic(dut):
    """rst_n for one edge with a program playing pulses and windows."""
    top = Top(dut)
    setup = setup_for(TRAFFIC, weight_qubits=(8,))
    await top.bring_up(setup)
    cursor = await top.run()
    await top.wait_timebase((cursor >> 2) + 100)
    mark = top.ports.mark()

    program_words, epoch = await one_edge_reset(top)
    await ClockCycles(dut.clk, 8)
    samples = top.ports.since(mark)
    low = next(index for index, sample in enumerate(samples) if sample.reset)
    for sample in samples[low + 1 :]:
        if any(word != 0 for word in sample.dac) or sample.irq:
            top.faults.add(f"edge {sample.index - samples[low].index} after rst_n: a converter bus or irq is not zero")
            break
    top.faults.check("core state after rst_n", await top.host.csr(hostlib.STATUS) & 3, hostlib.STOPPED)
    await check_block_reset(top, setup, program_words, epoch)
    await second_run(top, setup)
    top.faults.finish()
