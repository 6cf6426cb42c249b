"""Host port unit tests: AXI bursts, errors, registers, core ports and resets."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, ReadWrite, RisingEdge
from cocotbext.axi import AxiBurstType

from hp_env import HostPortEnv
from hp_model import (
    CAL_ACTIVE,
    CAL_SHADOW,
    CSR,
    DECERR,
    FLUX_ENV,
    HISTOGRAM,
    OKAY,
    OPTABLE,
    PROGRAM,
    RESULTS,
    SCRATCHPAD,
    SLVERR,
    TONE_ENV,
    WEIGHTS,
    HostModel,
    active_lanes,
    beat_addresses,
)

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 2000

FIXED, INCR, WRAP = AxiBurstType.FIXED, AxiBurstType.INCR, AxiBurstType.WRAP

# CSR offsets and fields (interface specification, Control and status registers)
ID, CTRL, START_PC, STATUS, ERR, IRQ_EN = 0x000, 0x008, 0x010, 0x018, 0x020, 0x028
HALT_INFO, EPOCH, TIMEBASE, CURSOR_START, LATE_INFO = 0x030, 0x038, 0x040, 0x048, 0x050
REBASE = 0x078
SAT, RECORD_CFG, VERSION, ERR_INFO = 0x058, 0x060, 0x068, 0x070
LANE_CNT, ACTIVITY = 0x100, 0x200
ID_VALUE = 0x52514350
RUN, STOP, CORE_RESET, COMMIT, SYNC_ARM, GATE_FORCE = 1, 2, 4, 8, 16, 256
ERR_HALT, ERR_ILLEGAL, ERR_SPAD, ERR_UNRESOLVED, ERR_DUP_QUBIT = 0, 1, 2, 4, 5
ERR_CUT, ERR_REPLACED, ERR_RECORD_DROP, ERR_SYNC_IGNORED, ERR_WINDOW_GAP = 6, 7, 8, 10, 12
ERR_LATE, ERR_SAT, ERR_BUSY_WRITE, ERR_SYNC_DONE, ERR_COMMIT_DONE = 3, 9, 11, 13, 14
STATUS_DRAINED, STATUS_COMMIT_PENDING, STATUS_SYNC_ARMED = 4, 8, 16
STATUS_COPY_BUSY, STATUS_CORE_RESET = 32, 64
STOPPED, RUNNING, HALTED = 0, 1, 2

MASK64 = (1 << 64) - 1

# ERR bits each unit reports on its own event input
ERR_SOURCES = (
    ("err_set_classical", (ERR_HALT, ERR_ILLEGAL, ERR_SPAD)),
    ("err_set_issue", (ERR_DUP_QUBIT, ERR_RECORD_DROP)),
    ("err_set_timeline", (ERR_LATE, ERR_UNRESOLVED, ERR_REPLACED, ERR_WINDOW_GAP, ERR_SYNC_IGNORED)),
)


def drive_events(dut, bits):
    """Drive the ERR bits in ``bits`` on the event inputs of the units that report them."""
    for name, source_bits in ERR_SOURCES:
        getattr(dut, name).value = bits & sum(1 << bit for bit in source_bits)


async def write64(env, address, value, strb=0xFF, expect=OKAY):
    resp, _ = await env.axi.write(address, [(value & MASK64, strb)])
    assert resp == expect, f"write 0x{address:05x}: resp {resp}, expected {expect}"


async def read64(env, address, expect=OKAY):
    beats = await env.axi.read(address, 1)
    data, resp, last, _ = beats[0]
    assert resp == expect, f"read 0x{address:05x}: resp {resp}, expected {expect}"
    assert last == 1
    return data


def lanes_value(data, lanes):
    return {lane: data >> 8 * lane & 0xFF for lane in lanes}


def check_read(model_beats, beats, what):
    assert len(beats) == len(model_beats), f"{what}: {len(beats)} beats, expected {len(model_beats)}"
    for index, ((expect_resp, expect_bytes), (data, resp, last, _)) in enumerate(zip(model_beats, beats)):
        assert resp == expect_resp, f"{what} beat {index}: resp {resp}, expected {expect_resp}"
        assert last == int(index == len(beats) - 1), f"{what} beat {index}: RLAST {last}"
        for lane, value in expect_bytes.items():
            if value is None:
                continue
            got = data >> 8 * lane & 0xFF
            assert got == value, f"{what} beat {index} lane {lane}: 0x{got:02x}, expected 0x{value:02x}"


# Random bursts

REGIONS_A = [
    (PROGRAM, 0x800),
    (SCRATCHPAD, 0x800),
    (TONE_ENV, 0x2000),
    (FLUX_ENV, 0x1000),
    (WEIGHTS, 0x1000),
    (CAL_SHADOW, 0x800),
    (OPTABLE, 0x1000),
    (RESULTS, 0x1000),
    (CSR + LANE_CNT, 0xC0),
]
REGIONS_B = [
    (PROGRAM + 0x8000, 0x800),
    (SCRATCHPAD + 0x800, 0x800),
    (TONE_ENV + 0x2000 * 17, 0x2000),
    (FLUX_ENV + 0xF000, 0x1000),
    (WEIGHTS + 0xF000, 0x1000),
    (CAL_ACTIVE, 0x800),
    (OPTABLE + 0x1000, 0x1000),
    (HISTOGRAM, 0x1000),
    (CSR + ACTIVITY, 0xC0),
]
UNMAPPED = [(0x05000, 0x1000), (0x07000, 0x1000), (0x09000, 0x1000), (0x80000, 0x1000), (0xFF000, 0x1000)]


def random_burst(rng, regions):
    """(address, beats, size, burst) of a legal AXI burst inside one region."""
    base, length = rng.choice(regions + UNMAPPED[: 1 + rng.randrange(len(UNMAPPED))] if rng.random() < 0.1 else regions)
    size = rng.choice([3, 3, 3, 3, 2, 1, 0])
    nbytes = 1 << size
    burst = rng.choice([INCR, INCR, INCR, FIXED, WRAP])
    if burst == WRAP:
        beats = rng.choice([2, 4, 8, 16])
        container = beats * nbytes
        lower = base + rng.randrange(0, length, container)
        return lower + rng.randrange(0, container, nbytes), beats, size, burst
    address = base + rng.randrange(0, length, nbytes)
    if burst == FIXED:
        return address, rng.randint(1, 16), size, burst
    beats = rng.choice([1, 2, rng.randint(3, 15), rng.randint(16, 64), rng.randint(65, 255), 256])
    room = min(base + length, (address | 0xFFF) + 1) - address
    return address, max(1, min(beats, room // nbytes)), size, burst


def random_beats(rng, address, count, size, burst):
    beats = []
    for beat_address in beat_addresses(address, count, size, burst):
        lanes = active_lanes(beat_address, size)
        strb = 0
        for lane in lanes:
            if rng.random() < 0.85 or len(lanes) == 1:
                strb |= 1 << lane
        if rng.random() < 0.03:
            strb = 0
        beats.append((rng.getrandbits(64), strb))
    return beats


async def writer(env, model, rng, regions, count):
    for _ in range(count):
        address, count_beats, size, burst = random_burst(rng, regions)
        beats = random_beats(rng, address, count_beats, size, burst)
        expect, _ = model.write_burst(address, beats, size, burst)
        awid = rng.randrange(16)
        resp, bid = await env.axi.write(address, beats, size, burst, awid)
        assert bid == awid
        assert resp == expect, f"write 0x{address:05x} x{count_beats} size {size} {burst!r}: B {resp}, expected {expect}"


async def reader(env, model, rng, regions, count):
    for _ in range(count):
        address, count_beats, size, burst = random_burst(rng, regions)
        expected = model.read_burst(address, count_beats, size, burst)
        arid = rng.randrange(16)
        beats = await env.axi.read(address, count_beats, size, burst, arid)
        assert all(beat[3] == arid for beat in beats)
        check_read(expected, beats, f"read 0x{address:05x} x{count_beats} size {size} {burst!r}")


async def read_back(env, model, regions):
    for base, length in regions:
        for start in range(base, base + length, 0x800):
            count = min(256, (base + length - start) // 8)
            expected = model.read_burst(start, count, 3, INCR)
            beats = await env.axi.read(start, count)
            check_read(expected, beats, f"read-back 0x{start:05x}")


def check_targets(env, model):
    for (target, address), value in model.regbus.items():
        if target in ("tl", "pwr"):
            continue
        got = env.targets[target].word(address)
        assert got == value, f"{target} word 0x{address:05x}: 0x{got:016x}, expected 0x{value:016x}"
    for sel, address in set(env.lmem.writes):
        expected = model.lmem_word(sel, address)
        got = env.lmem.memory[(sel, address)]
        for index, value in enumerate(expected):
            if value is not None:
                assert got >> 8 * index & 0xFF == value, f"lane memory {sel}/{address} byte {index}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_bursts_with_backpressure(dut):
    """INCR, FIXED and WRAP bursts of every size, strobes and backpressure on all channels."""
    env = HostPortEnv(dut)
    model = HostModel()
    rng = random.Random(11)
    await env.reset()
    env.axi.backpressure(seed=5, busy=0.3)
    for phase in range(4):
        write_regions, read_regions = (REGIONS_A, REGIONS_B) if phase % 2 == 0 else (REGIONS_B, REGIONS_A)
        write_task = cocotb.start_soon(writer(env, model, random.Random(rng.getrandbits(32)), write_regions, 30))
        read_task = cocotb.start_soon(reader(env, model, random.Random(rng.getrandbits(32)), read_regions, 30))
        await write_task
        await read_task
    env.axi.no_backpressure()
    await read_back(env, model, REGIONS_A + REGIONS_B)
    check_targets(env, model)
    tl_reads = [access for access in env.targets["tl"].accesses if access[0] == "r"]
    assert tl_reads, "no LANE_CNT read reached the timeline target"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def wide_word_holding(dut):
    """Envelope words are written when the high half arrives, from one holding register per window kind."""
    env = HostPortEnv(dut)
    model = HostModel()
    await env.reset()
    cases = [
        (TONE_ENV + 0x2000 * 3 + 0x40, [(0x0101010101010101, 0xFF), (0x0202020202020202, 0xFF)]),
        (FLUX_ENV + 0x1000 * 5 + 0x80, [(0x0303030303030303, 0xFF), (0x0404040404040404, 0x0F)]),
        (WEIGHTS + 0x1000 * 15 + 0xFF0, [(0x0505050505050505, 0xFF), (0x0606060606060606, 0xFF)]),
    ]
    for address, beats in cases:
        expect, _ = model.write_burst(address, beats, 3, INCR)
        resp, _ = await env.axi.write(address, beats)
        assert resp == expect == OKAY
    # A high half alone writes the holding register's low half with it
    lone = TONE_ENV + 0x2000 * 3 + 0x58
    expect, _ = model.write_burst(lone, [(0x0707070707070707, 0xFF)], 3, INCR)
    assert (await env.axi.write(lone, [(0x0707070707070707, 0xFF)]))[0] == expect
    # A low half alone writes nothing
    requests = env.lmem.requests
    assert (await env.axi.write(FLUX_ENV + 0x100, [(0x0808080808080808, 0xFF)]))[0] == OKAY
    await env.cycles(4)
    assert env.lmem.requests == requests
    for address, beats in cases:
        check_read(model.read_burst(address, 2, 3, INCR), await env.axi.read(address, 2), f"0x{address:05x}")
    check_read(model.read_burst(lone - 8, 2, 3, INCR), await env.axi.read(lone - 8, 2), "lone high half")
    check_targets(env, model)
    word = env.lmem.memory[(2 * 3 + 1, (0x58 >> 4) >> 1)]
    assert word == 0x07070707070707070101010101010101, hex(word)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def slverr_and_decerr(dut):
    """Program access while running, envelope and weight access while not drained, unmapped addresses."""
    env = HostPortEnv(dut)
    model = HostModel()
    await env.reset()
    await write64(env, PROGRAM + 0x100, 0x1111111122222222)
    await write64(env, SCRATCHPAD + 0x10, 0x3333333344444444)

    # Program while running
    env.set_running(True)
    await env.cycles(3)
    await write64(env, PROGRAM + 0x100, 0xDEADBEEFDEADBEEF, expect=SLVERR)
    await read64(env, PROGRAM + 0x100, expect=SLVERR)
    err = await read64(env, CSR + ERR)
    assert err >> ERR_BUSY_WRITE & 1, f"ERR 0x{err:x} has no BUSY_WRITE"
    await write64(env, CSR + ERR, 1 << ERR_BUSY_WRITE)
    await write64(env, SCRATCHPAD + 0x18, 0x5555555566666666)
    assert await read64(env, SCRATCHPAD + 0x18) == 0x5555555566666666
    assert await read64(env, CSR + ERR) == 0
    env.set_running(False)
    await env.cycles(3)
    assert await read64(env, PROGRAM + 0x100) == 0x1111111122222222

    # Lane memories while not drained
    env.set_drained(False)
    await env.cycles(3)
    assert not await read64(env, CSR + STATUS) & STATUS_DRAINED
    requests = env.lmem.requests
    await write64(env, TONE_ENV + 0x8, 0x77, expect=SLVERR)
    await read64(env, WEIGHTS + 0x2000, expect=SLVERR)
    resp, _ = await env.axi.write(FLUX_ENV, [(1, 0xFF), (2, 0xFF)])
    assert resp == SLVERR
    await env.cycles(4)
    assert env.lmem.requests == requests, "a refused access reached the lane memory bus"
    assert await read64(env, CSR + ERR) >> ERR_BUSY_WRITE & 1
    env.set_drained(True)
    await env.cycles(3)

    # Unmapped
    for address in (0x05000, 0x07FF8, 0x09000, 0x0F000, 0x80000, 0xFFFF8):
        await write64(env, address, 1, expect=DECERR)
        await read64(env, address, expect=DECERR)

    # A burst across windows answers each beat and B carries the worst
    cases = [
        (SCRATCHPAD + 0xFF0, False, True),
        (PROGRAM - 0x10, False, True),
        (PROGRAM - 0x10, True, True),
        (FLUX_ENV - 0x10, False, False),
    ]
    for address, running, drained in cases:
        env.set_running(running)
        env.set_drained(drained)
        model.running, model.drained = running, drained
        await env.cycles(3)
        beats = [(0x0102030405060708 * (index + 1) & MASK64, 0xFF) for index in range(4)]
        expect, per_beat = model.write_burst(address, beats, 3, INCR)
        resp, _ = await env.axi.write(address, beats)
        assert resp == expect, f"crossing write at 0x{address:05x}: B {resp}, expected {expect} ({per_beat})"
        check_read(model.read_burst(address, 4, 3, INCR), await env.axi.read(address, 4), f"crossing read 0x{address:05x}")
    env.set_running(False)
    env.set_drained(True)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def control_and_status_registers(dut):
    """Reset values, masks, strobes, pulses, sticky bits, irq and forwarded counters."""
    env = HostPortEnv(dut)
    pulses = {"run_pulse": [], "stop_pulse": [], "late_clear": []}
    cycle = [0]

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle[0] += 1
            for name in pulses:
                if int(getattr(dut, name).value):
                    pulses[name].append(cycle[0])

    cocotb.start_soon(monitor())
    await env.reset()

    # Reset values
    assert await read64(env, CSR + ID) == ID_VALUE
    for offset in (CTRL, START_PC, ERR, IRQ_EN, HALT_INFO, EPOCH, LATE_INFO, SAT, RECORD_CFG, ERR_INFO, REBASE, 0x080, 0x0F8, 0x1C0, 0x2C0, 0xFF8):
        assert await read64(env, CSR + offset) == 0, f"offset 0x{offset:03x}"
    assert await read64(env, CSR + STATUS) == STATUS_DRAINED
    assert int(dut.core_rst_n.value) == 1 and int(dut.irq.value) == 0

    # Masks and strobes
    await write64(env, CSR + START_PC, MASK64)
    assert await read64(env, CSR + START_PC) == 0x3FFF
    assert int(dut.start_pc.value) == 0x3FFF
    await write64(env, CSR + START_PC, 0, strb=0x01)
    assert await read64(env, CSR + START_PC) == 0x3F00
    await write64(env, CSR + EPOCH, MASK64)
    assert await read64(env, CSR + EPOCH) == (1 << 48) - 1
    await write64(env, CSR + EPOCH, 0x123456789ABC, strb=0x3C)
    assert await read64(env, CSR + EPOCH) == 0x12345678FFFF
    assert int(dut.epoch.value) == 0x12345678FFFF
    await write64(env, CSR + RECORD_CFG, MASK64)
    assert await read64(env, CSR + RECORD_CFG) == 0x3F and int(dut.record_reserve.value) == 0x3F
    await write64(env, CSR + ID, 0)
    assert await read64(env, CSR + ID) == ID_VALUE

    # Status inputs
    dut.halt_pc.value = 0x2ABC
    dut.halt_cause.value = 3
    dut.timebase.value = 0x123456789AB4
    dut.cursor_start.value = 0xABCDEF012340
    dut.rebase.value = 0x8001_0000_0001_2344
    dut.version.value = 0xBEEF
    await env.cycles(1)
    assert await read64(env, CSR + HALT_INFO) == 0x3 << 16 | 0x2ABC
    assert await read64(env, CSR + TIMEBASE) == 0x123456789AB4
    assert await read64(env, CSR + CURSOR_START) == 0xABCDEF012340
    assert await read64(env, CSR + REBASE) == 0x8001_0000_0001_2344
    assert await read64(env, CSR + VERSION) == 0xBEEF

    # Drained follows every condition
    for name, value in (("core_state", RUNNING), ("issue_idle", 0), ("timeline_empty", 0), ("lane_busy", 1 << 23), ("results_busy", 1)):
        saved = int(getattr(dut, name).value)
        getattr(dut, name).value = value
        await env.cycles(3)
        assert not await read64(env, CSR + STATUS) & STATUS_DRAINED, name
        assert int(dut.drained.value) == 0, name
        getattr(dut, name).value = saved
        await env.cycles(3)
        assert await read64(env, CSR + STATUS) & STATUS_DRAINED, name

    # Sticky errors, write one to clear, irq
    async def pulse(name, value, cycles=1):
        getattr(dut, name).value = value
        await env.cycles(cycles)
        getattr(dut, name).value = 0

    drive_events(dut, 0x0123)
    await env.cycles(1)
    drive_events(dut, 0)
    assert await read64(env, CSR + ERR) == 0x0123
    assert int(dut.irq.value) == 0
    await write64(env, CSR + IRQ_EN, 0x0100)
    await env.cycles(2)
    assert int(dut.irq.value) == 1
    await write64(env, CSR + ERR, 0x0100)
    await env.cycles(2)
    assert int(dut.irq.value) == 0
    assert await read64(env, CSR + ERR) == 0x0023
    await write64(env, CSR + ERR, 0x0023, strb=0x02)
    assert await read64(env, CSR + ERR) == 0x0023
    # An event held through the clear keeps its bit
    drive_events(dut, 0x0002)
    await write64(env, CSR + ERR, 0xFFFF)
    drive_events(dut, 0)
    assert await read64(env, CSR + ERR) == 0x0002
    await write64(env, CSR + ERR, 0xFFFF)
    assert await read64(env, CSR + ERR) == 0

    # Saturation flags
    await pulse("sat_set", 0x200001)
    assert await read64(env, CSR + SAT) == 0x200001
    assert await read64(env, CSR + ERR) == 1 << ERR_SAT
    await write64(env, CSR + SAT, 0x000001)
    assert await read64(env, CSR + SAT) == 0x200000
    await write64(env, CSR + SAT, MASK64)
    await write64(env, CSR + ERR, MASK64)

    # LATE_INFO shows the timeline's capture, and writing one to ERR.LATE
    # sends late_clear so the timeline captures again
    dut.late_info.value = 0x15 << 48 | 0x1000
    await env.cycles(1)
    assert await read64(env, CSR + LATE_INFO) == 0x15 << 48 | 0x1000
    dut.late_info.value = (1 << 53) - 1
    await env.cycles(1)
    assert await read64(env, CSR + LATE_INFO) == (1 << 53) - 1
    await pulse("err_set_timeline", 1 << ERR_LATE)
    clears = len(pulses["late_clear"])
    await write64(env, CSR + ERR, 1 << ERR_SAT)
    await write64(env, CSR + ERR, 1 << ERR_LATE, strb=0x02)
    await env.cycles(2)
    assert len(pulses["late_clear"]) == clears
    assert await read64(env, CSR + ERR) == 1 << ERR_LATE
    await write64(env, CSR + ERR, 1 << ERR_LATE)
    await env.cycles(2)
    assert len(pulses["late_clear"]) == clears + 1
    assert await read64(env, CSR + ERR) == 0

    # ERR_INFO keeps the last report, fields only
    dut.err_info.value = 0x1FFF
    await pulse("err_info_pulse", 1)
    assert await read64(env, CSR + ERR_INFO) == 0x1F0F
    dut.err_info.value = 0x0A05
    await pulse("err_info_pulse", 1)
    assert await read64(env, CSR + ERR_INFO) == 0x0A05

    # RUN and STOP pulses
    await write64(env, CSR + CTRL, RUN)
    await env.cycles(2)
    assert len(pulses["run_pulse"]) == 1
    dut.core_state.value = RUNNING
    await write64(env, CSR + CTRL, RUN)
    await write64(env, CSR + CTRL, RUN | STOP)
    await env.cycles(2)
    assert len(pulses["run_pulse"]) == 1 and not pulses["stop_pulse"]
    await write64(env, CSR + CTRL, STOP)
    await env.cycles(2)
    assert len(pulses["stop_pulse"]) == 1
    dut.core_state.value = HALTED
    await write64(env, CSR + CTRL, STOP)
    await write64(env, CSR + CTRL, RUN, strb=0x02)
    await env.cycles(2)
    assert len(pulses["stop_pulse"]) == 1 and len(pulses["run_pulse"]) == 1
    assert await read64(env, CSR + STATUS) & 3 == HALTED

    # Core reset: level, reads STOPPED, wins over RUN
    dut.core_state.value = RUNNING
    await write64(env, CSR + CTRL, CORE_RESET | RUN)
    status = await read64(env, CSR + STATUS)
    assert status & 3 == STOPPED and status & STATUS_CORE_RESET, hex(status)
    assert await read64(env, CSR + CTRL) == CORE_RESET
    assert int(dut.core_rst_n.value) == 0
    await env.cycles(2)
    assert len(pulses["run_pulse"]) == 1
    dut.core_state.value = STOPPED
    await write64(env, CSR + CTRL, 0)
    assert int(dut.core_rst_n.value) == 1
    assert not await read64(env, CSR + STATUS) & STATUS_CORE_RESET

    # Gate force level
    await write64(env, CSR + CTRL, GATE_FORCE)
    assert int(dut.gate_force.value) == 1 and await read64(env, CSR + CTRL) == GATE_FORCE
    await write64(env, CSR + CTRL, 0, strb=0x01)
    assert int(dut.gate_force.value) == 1
    await write64(env, CSR + CTRL, 0)
    assert int(dut.gate_force.value) == 0

    # COMMIT pending until commit_done_pulse
    await write64(env, CSR + CTRL, COMMIT)
    assert int(dut.commit_pending.value) == 1
    assert await read64(env, CSR + CTRL) == COMMIT
    assert await read64(env, CSR + STATUS) & STATUS_COMMIT_PENDING
    await env.cycles(5)
    assert int(dut.commit_pending.value) == 1
    dut.copy_busy.value = 1
    assert await read64(env, CSR + STATUS) & STATUS_COPY_BUSY
    # A second request during the copy asks for one more commit
    await write64(env, CSR + CTRL, COMMIT)
    dut.copy_busy.value = 0
    await pulse("commit_done_pulse", 1)
    await env.cycles(1)
    assert int(dut.commit_pending.value) == 1
    assert await read64(env, CSR + ERR) >> ERR_COMMIT_DONE & 1
    await pulse("commit_done_pulse", 1)
    await env.cycles(1)
    assert int(dut.commit_pending.value) == 0
    assert not await read64(env, CSR + STATUS) & STATUS_COMMIT_PENDING

    # SYNC_ARM until sync_done_pulse
    await write64(env, CSR + CTRL, SYNC_ARM)
    assert int(dut.sync_arm.value) == 1 and await read64(env, CSR + STATUS) & STATUS_SYNC_ARMED
    await pulse("sync_done_pulse", 1)
    await env.cycles(1)
    assert int(dut.sync_arm.value) == 0
    assert await read64(env, CSR + ERR) >> ERR_SYNC_DONE & 1

    # LANE_CNT and ACTIVITY come from the timeline and power targets
    for offset, target in ((LANE_CNT + 8 * 5, "tl"), (ACTIVITY + 8 * 23, "pwr")):
        value = await read64(env, CSR + offset)
        assert value == env.targets[target].word(CSR + offset)
        assert env.targets[target].accesses[-1] == ("r", CSR + offset)
    writes = len(env.targets["tl"].accesses)
    await write64(env, CSR + LANE_CNT, 1)
    assert len(env.targets["tl"].accesses) == writes, "a LANE_CNT write was forwarded"


async def pulse_at_write(dut, offset, name, value, delay=0):
    """Drive ``name`` for one cycle, ``delay`` cycles after the register write to ``offset`` reaches the CSRs.

    Returns late_clear as seen in the write's cycle and in the next one.
    """
    while True:
        await FallingEdge(dut.clk)
        if int(dut.u_csr.wr_en.value) and int(dut.u_csr.wr_addr.value) == offset >> 3:
            break
    clears = [int(dut.late_clear.value)]
    for _ in range(delay):
        await FallingEdge(dut.clk)
    getattr(dut, name).value = value
    await FallingEdge(dut.clk)
    getattr(dut, name).value = 0
    clears.append(int(dut.late_clear.value))
    return clears


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def events_meet_a_clear(dut):
    """Every sticky bit, ERR_INFO, late_clear and irq when an event meets the write that clears its bit."""
    env = HostPortEnv(dut)
    irq_low = []

    async def watch_irq():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.irq.value):
                irq_low.append(env.cycle)

    await env.reset()
    cocotb.start_soon(watch_irq())
    await write64(env, CSR + IRQ_EN, 0x7FFF)
    sources = [(name, 1 << bit, bit) for name, source_bits in ERR_SOURCES for bit in source_bits]
    sources += [("cut_set", 1 << line, ERR_CUT) for line in (0, 5, 6)]
    sources += [("commit_done_pulse", 1, ERR_COMMIT_DONE), ("sync_done_pulse", 1, ERR_SYNC_DONE)]
    sources += [("sat_set", 1 << line, ERR_SAT) for line in (0, 5, 6, 21)]
    faults = []
    for name, value, bit in sources:
        for delay, kept in ((0, True), (1, False)):
            # The bit is set by an earlier event, so irq is high when the clear comes
            getattr(dut, name).value = value
            await env.cycles(1)
            getattr(dut, name).value = 0
            await env.cycles(2)
            irq_low.clear()
            task = cocotb.start_soon(pulse_at_write(dut, ERR, name, value, delay))
            await write64(env, CSR + ERR, MASK64)
            clears = await task
            await env.cycles(2)
            err = await read64(env, CSR + ERR)
            if err != 1 << bit:
                faults.append(f"{name} {value:#x} {delay} cycles after the clear: ERR {err:#x}")
            if kept and irq_low:
                faults.append(f"{name} {value:#x} in the clear's cycle: irq low in cycles {irq_low}")
            if not kept and len(irq_low) != 1:
                faults.append(f"{name} {value:#x} after the clear: irq low {len(irq_low)} cycles, expected 1")
            if clears != [1, 0]:
                faults.append(f"late_clear {clears} in the write's cycle and the next, expected [1, 0]")
            if name == "sat_set":
                task = cocotb.start_soon(pulse_at_write(dut, SAT, name, value, delay))
                await write64(env, CSR + SAT, MASK64)
                await task
                sat = await read64(env, CSR + SAT)
                if sat != value:
                    faults.append(f"SAT {sat:#x} after {value:#x} {delay} cycles after its clear")
                await write64(env, CSR + SAT, MASK64)
            await write64(env, CSR + ERR, MASK64)

    # ERR_INFO takes the event's report whatever the write to ERR does
    dut.err_info.value = 0x0A05
    task = cocotb.start_soon(pulse_at_write(dut, ERR, "err_info_pulse", 1))
    await write64(env, CSR + ERR, MASK64)
    await task
    info = await read64(env, CSR + ERR_INFO)
    if info != 0x0A05:
        faults.append(f"ERR_INFO {info:#x} after a report in the clear's cycle, expected 0xa05")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def drained_falls_with_run(dut):
    """drained is low in the cycle a RUN takes effect and in every cycle after it while the core runs."""
    env = HostPortEnv(dut)
    seen = []

    async def monitor():
        # The bench plays the core: RUNNING from the cycle after run_pulse
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            run = int(dut.run_pulse.value)
            seen.append((run, int(dut.drained.value), int(dut.core_state.value)))
            if run:
                await FallingEdge(dut.clk)
                dut.core_state.value = RUNNING

    for name, value in (("core_state", STOPPED), ("issue_idle", 1), ("timeline_empty", 1), ("lane_busy", 0),
                        ("results_busy", 0)):
        getattr(dut, name).value = value
    cocotb.start_soon(monitor())
    await env.reset()
    await env.cycles(4)
    assert int(dut.drained.value) == 1, "not drained before the RUN"
    await write64(env, CSR + CTRL, RUN)
    await env.cycles(6)
    starts = [index for index, (run, _, _) in enumerate(seen) if run]
    assert len(starts) == 1, f"{len(starts)} run pulses"
    after = seen[starts[0]:]
    faults = [f"cycle {offset} from the RUN: drained high" for offset, (_, drained, _) in enumerate(after) if drained]
    assert len(after) >= 4 and not faults, "\n".join(faults) or "too few cycles after the RUN"
    assert not await read64(env, CSR + STATUS) & STATUS_DRAINED, "STATUS.DRAINED high while running"
    dut.core_state.value = STOPPED


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_cycle_after_reset(dut):
    """Nothing is accepted during reset; a write and a read in the first cycle after it complete."""
    env = HostPortEnv(dut, axi=False)
    await one_beat_in_first_cycle(env, write_address=CSR + START_PC, value=0x1357, read_address=CSR + ID, expect=ID_VALUE)


async def one_beat_in_first_cycle(env, write_address, value, read_address, expect, reset_cycles=4):
    """Hold one write and one read on the channels through reset, then check both in the first cycle."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.s_axi_awvalid.value = 1
    dut.s_axi_awaddr.value = write_address
    dut.s_axi_awid.value = 3
    dut.s_axi_awlen.value = 0
    dut.s_axi_awsize.value = 3
    dut.s_axi_awburst.value = 1
    dut.s_axi_wvalid.value = 1
    dut.s_axi_wdata.value = value
    dut.s_axi_wstrb.value = 0xFF
    dut.s_axi_wlast.value = 1
    dut.s_axi_arvalid.value = 1
    dut.s_axi_araddr.value = read_address
    dut.s_axi_arid.value = 5
    dut.s_axi_arlen.value = 0
    dut.s_axi_arsize.value = 3
    dut.s_axi_arburst.value = 1
    dut.s_axi_bready.value = 1
    dut.s_axi_rready.value = 1
    for _ in range(reset_cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
            assert int(getattr(dut, f"s_axi_{name}").value) == 0, f"{name} during reset"
        assert int(dut.irq.value) == 0
        assert int(dut.core_rst_n.value) == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.s_axi_awready.value) == 1, "AW not accepted in the first cycle after reset"
    assert int(dut.s_axi_wready.value) == 1, "W not accepted in the first cycle after reset"
    assert int(dut.s_axi_arready.value) == 1, "AR not accepted in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axi_awvalid.value = 0
    dut.s_axi_wvalid.value = 0
    dut.s_axi_arvalid.value = 0
    got_b = got_r = None
    for _ in range(40):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axi_bvalid.value) and got_b is None:
            got_b = (int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value))
        if int(dut.s_axi_rvalid.value) and got_r is None:
            got_r = (int(dut.s_axi_rid.value), int(dut.s_axi_rresp.value), int(dut.s_axi_rdata.value), int(dut.s_axi_rlast.value))
    assert got_b == (3, OKAY), got_b
    assert got_r == (5, OKAY, expect, 1), got_r
    await RisingEdge(dut.clk)
    dut.s_axi_bready.value = 0
    dut.s_axi_rready.value = 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_in_mid_burst(dut):
    """rst_n in the middle of long write and read bursts, then an access in the first cycle after it."""
    env = HostPortEnv(dut, axi=False)
    dut.rst_n.value = 0
    await env.cycles(3)
    dut.rst_n.value = 1
    await env.cycles(1)
    for cut in (5, 37, 120):
        # Long bursts in flight, with master-side backpressure on B and R
        dut.s_axi_awvalid.value = 1
        dut.s_axi_awaddr.value = PROGRAM
        dut.s_axi_awid.value = 1
        dut.s_axi_awlen.value = 255
        dut.s_axi_awsize.value = 3
        dut.s_axi_awburst.value = 1
        dut.s_axi_arvalid.value = 1
        dut.s_axi_araddr.value = TONE_ENV
        dut.s_axi_arid.value = 2
        dut.s_axi_arlen.value = 255
        dut.s_axi_arsize.value = 3
        dut.s_axi_arburst.value = 1
        dut.s_axi_wvalid.value = 1
        dut.s_axi_wstrb.value = 0xFF
        dut.s_axi_wdata.value = 0xA5A5A5A5A5A5A5A5
        dut.s_axi_wlast.value = 0
        dut.s_axi_rready.value = 1
        dut.s_axi_bready.value = 0
        beats_w = beats_r = 0
        aw_done = ar_done = False
        for _ in range(cut):
            await RisingEdge(dut.clk)
            if aw_done:
                dut.s_axi_awvalid.value = 0
            if ar_done:
                dut.s_axi_arvalid.value = 0
            await ReadOnly()
            aw_done = aw_done or (int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value))
            ar_done = ar_done or (int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value))
            beats_w += int(dut.s_axi_wready.value)
            beats_r += int(dut.s_axi_rvalid.value)
        assert 0 < beats_w < 256 and beats_r < 256
        await one_beat_in_first_cycle(
            env, write_address=SCRATCHPAD + 8 * cut, value=cut * 0x0101010101, read_address=CSR + ID, expect=ID_VALUE
        )
        # The written word is there and nothing of the cut bursts comes out
        dut.s_axi_arvalid.value = 1
        dut.s_axi_araddr.value = SCRATCHPAD + 8 * cut
        dut.s_axi_arid.value = 7
        dut.s_axi_arlen.value = 0
        dut.s_axi_rready.value = 1
        await ReadOnly()
        assert int(dut.s_axi_arready.value)
        await RisingEdge(dut.clk)
        dut.s_axi_arvalid.value = 0
        for _ in range(20):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.s_axi_bvalid.value), "B from a burst cut by reset"
            if int(dut.s_axi_rvalid.value):
                assert int(dut.s_axi_rid.value) == 7
                assert int(dut.s_axi_rdata.value) == cut * 0x0101010101
                break
        else:
            raise AssertionError("no read data after reset")
        await RisingEdge(dut.clk)
        dut.s_axi_rready.value = 0


async def manual_beats(dut, write=None, read=None, limit=60):
    """Present one write beat and one read beat in the same cycle; return (bresp, (rresp, rdata))."""
    await RisingEdge(dut.clk)
    if write is not None:
        address, value, strb = write
        dut.s_axi_awvalid.value = 1
        dut.s_axi_awaddr.value = address
        dut.s_axi_awid.value = 1
        dut.s_axi_awlen.value = 0
        dut.s_axi_awsize.value = 3
        dut.s_axi_awburst.value = 1
        dut.s_axi_wvalid.value = 1
        dut.s_axi_wdata.value = value
        dut.s_axi_wstrb.value = strb
        dut.s_axi_wlast.value = 1
    if read is not None:
        dut.s_axi_arvalid.value = 1
        dut.s_axi_araddr.value = read
        dut.s_axi_arid.value = 2
        dut.s_axi_arlen.value = 0
        dut.s_axi_arsize.value = 3
        dut.s_axi_arburst.value = 1
    dut.s_axi_bready.value = 1
    dut.s_axi_rready.value = 1
    pending = {"aw": write is not None, "w": write is not None, "ar": read is not None}
    bresp = rbeat = None
    for _ in range(limit):
        await ReadOnly()
        accepted = {name: pending[name] and int(getattr(dut, f"s_axi_{name}ready").value) for name in pending}
        if int(dut.s_axi_bvalid.value):
            bresp = int(dut.s_axi_bresp.value)
        if int(dut.s_axi_rvalid.value):
            rbeat = (int(dut.s_axi_rresp.value), int(dut.s_axi_rdata.value))
        await RisingEdge(dut.clk)
        for name, done in accepted.items():
            if done:
                pending[name] = False
                getattr(dut, f"s_axi_{name}valid").value = 0
        if (write is None or bresp is not None) and (read is None or rbeat is not None):
            break
    dut.s_axi_bready.value = 0
    dut.s_axi_rready.value = 0
    return bresp, rbeat


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_and_read_meet(dut):
    """A write and a read of one register or word presented together: the read returns the written value."""
    env = HostPortEnv(dut, axi=False)
    await env.reset()
    rng = random.Random(3)
    cases = [
        CSR + START_PC,
        CSR + EPOCH,
        SCRATCHPAD + 0x40,
        PROGRAM + 0x1238,
        CAL_SHADOW + 0x18,
        RESULTS + 0x100,
        TONE_ENV + 0x2000 * 9 + 0x18,
        FLUX_ENV + 0x1000 * 2 + 0x28,
    ]
    for address in cases:
        for _ in range(3):
            value = rng.getrandbits(64)
            if address >= FLUX_ENV:
                # The low half goes first; the high half and the read then meet
                await manual_beats(dut, write=(address - 8, rng.getrandbits(64), 0xFF))
            bresp, rbeat = await manual_beats(dut, write=(address, value, 0xFF), read=address)
            assert bresp == OKAY and rbeat[0] == OKAY, (hex(address), bresp, rbeat)
            if address == CSR + START_PC:
                value &= 0x3FFF
            if address == CSR + EPOCH:
                value &= (1 << 48) - 1
            assert rbeat[1] == value, f"0x{address:05x}: read 0x{rbeat[1]:016x}, written 0x{value:016x}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def core_ports_share_the_rams(dut):
    """Fetch and pipeline accesses win over the host, read data is held, and no pipeline store is lost."""
    env = HostPortEnv(dut)
    model = HostModel()
    rng = random.Random(21)
    await env.reset()

    # Program words for the fetch, then fetch while the host writes and reads elsewhere
    program = {address: rng.getrandbits(32) for address in range(0, 256)}
    data = [(program[2 * index + 1] << 32 | program[2 * index], 0xFF) for index in range(128)]
    assert (await env.axi.write(PROGRAM, data))[0] == OKAY
    model.write_burst(PROGRAM, data, 3, INCR)
    pipe_spad = {}
    errors = []

    async def core_side(cycles):
        held_fetch = held_spad = None
        fetch_pending = spad_pending = None
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            # New requests for this cycle
            fetch = rng.random() < 0.6
            dut.prog_rd_en.value = int(fetch)
            fetch_address = rng.randrange(256)
            dut.prog_rd_addr.value = fetch_address
            spad = rng.random() < 0.5
            spad_write = rng.random() < 0.5
            spad_address = rng.randrange(0x200, 0x240)
            spad_value = rng.getrandbits(32)
            dut.spad_req.value = int(spad)
            dut.spad_we.value = int(spad_write)
            dut.spad_addr.value = spad_address
            dut.spad_wdata.value = spad_value
            await ReadOnly()
            # Data of last cycle's reads, or the held value
            if fetch_pending is not None:
                held_fetch = program[fetch_pending]
            if held_fetch is not None and int(dut.prog_rd_data.value) != held_fetch:
                errors.append(f"fetch data 0x{int(dut.prog_rd_data.value):08x}, expected 0x{held_fetch:08x}")
            if spad_pending is not None:
                held_spad = pipe_spad.get(spad_pending)
            if held_spad is not None and int(dut.spad_rdata.value) != held_spad:
                errors.append(f"pipeline scratchpad data 0x{int(dut.spad_rdata.value):08x}, expected 0x{held_spad:08x}")
            fetch_pending = fetch_address if fetch else None
            spad_pending = spad_address if spad and not spad_write else None
            if spad and spad_write:
                pipe_spad[spad_address] = spad_value
        await RisingEdge(dut.clk)
        dut.prog_rd_en.value = 0
        dut.spad_req.value = 0

    core = cocotb.start_soon(core_side(3000))
    regions = [(SCRATCHPAD, 0x800), (PROGRAM + 0x4000, 0x800)]
    await writer(env, model, random.Random(1), regions, 10)
    await reader(env, model, random.Random(2), regions, 10)
    await core
    assert not errors, errors[:5]

    # Host partial writes race pipeline stores to the same word. Each round
    # stores from the pipeline for a few cycles while one host byte write is
    # under way, then checks that no store was lost to the merge.
    word = 0x300
    stores_seen = 0
    for index in range(80):
        lane = index % 4
        host_byte = rng.getrandbits(8)
        stores = []

        async def pipeline_stores(delay, count):
            await env.cycles(delay)
            for _ in range(count):
                await RisingEdge(dut.clk)
                store = rng.random() < 0.5
                value = rng.getrandbits(32)
                dut.spad_req.value = int(store)
                dut.spad_we.value = 1
                dut.spad_addr.value = word
                dut.spad_wdata.value = value
                if store:
                    stores.append(value)
            await RisingEdge(dut.clk)
            dut.spad_req.value = 0

        task = cocotb.start_soon(pipeline_stores(rng.randrange(8), rng.randrange(1, 8)))
        resp, _ = await env.axi.write(SCRATCHPAD + 4 * word, [(host_byte << 8 * lane, 1 << lane)])
        assert resp == OKAY
        await task
        stores_seen += len(stores)
        read = (await env.axi.read(SCRATCHPAD + 4 * word, 1, size=2))[0][0]
        final = read >> (32 if word & 1 else 0) & 0xFFFFFFFF
        if stores:
            for other in range(4):
                got = final >> 8 * other & 0xFF
                allowed = {stores[-1] >> 8 * other & 0xFF}
                if other == lane:
                    allowed.add(host_byte)
                assert got in allowed, f"round {index} lane {other}: 0x{got:02x}, last store 0x{stores[-1]:08x}"
        else:
            assert final >> 8 * lane & 0xFF == host_byte
    assert stores_seen > 50


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def burst_throughput(dut):
    """Lane memory bursts run one beat a cycle; 64-bit RAM beats take two cycles."""
    env = HostPortEnv(dut)
    await env.reset()
    cases = [
        ("write", TONE_ENV, 256, 1),
        ("read", TONE_ENV, 256, 1),
        ("write", FLUX_ENV, 256, 1),
        ("read", WEIGHTS, 256, 1),
        ("write", SCRATCHPAD, 256, 2),
        ("read", SCRATCHPAD, 256, 2),
        ("write", PROGRAM, 256, 2),
        ("read", PROGRAM, 256, 2),
    ]
    margin = 12
    for kind, address, beats, cycles_per_beat in cases:
        start = env.cycle
        if kind == "write":
            resp, _ = await env.axi.write(address, [(index, 0xFF) for index in range(beats)])
            assert resp == OKAY
        else:
            data = await env.axi.read(address, beats)
            assert all(beat[1] == OKAY for beat in data)
        took = env.cycle - start
        budget = beats * cycles_per_beat + margin
        dut._log.info("%s 0x%05x: %d beats in %d cycles (budget %d)", kind, address, beats, took, budget)
        assert took <= budget, f"{kind} at 0x{address:05x}: {took} cycles for {beats} beats, budget {budget}"


# Writes that meet an event of the block

async def pin_writes(env, writes, events=()):
    """Present single-beat writes on the pins, each channel as fast as the port takes them.

    Each write is (address, data, strb, size). Returns (cycles, B responses),
    where cycles lists the cycle in which the interface specification says
    each write is performed: the latest of the second cycle after its AW beat
    is accepted, the first cycle after its W beat is accepted and the cycle
    after the write before it. Each event (write index, offset, input, value)
    drives the input for the one cycle that is ``offset`` cycles after that
    write's cycle. Everything is driven in the read-write phase after the
    rising edge, once the port's ready outputs for the cycle are settled.
    """
    dut = env.dut
    responses = []
    aw_cycles = []
    w_cycles = []
    cycles = []
    waiting = list(events)
    held = []
    dut.s_axi_bready.value = 1
    for _ in range(200):
        await RisingEdge(dut.clk)
        await ReadWrite()
        cycle = env.cycle
        for name in held:
            getattr(dut, name).value = 0
        held = []
        if int(dut.s_axi_bvalid.value):
            responses.append(int(dut.s_axi_bresp.value))
        if len(aw_cycles) < len(writes):
            address, _, _, size = writes[len(aw_cycles)]
            dut.s_axi_awvalid.value = 1
            dut.s_axi_awaddr.value = address
            dut.s_axi_awid.value = 1
            dut.s_axi_awlen.value = 0
            dut.s_axi_awsize.value = size
            dut.s_axi_awburst.value = 1
            if int(dut.s_axi_awready.value):
                aw_cycles.append(cycle)
        else:
            dut.s_axi_awvalid.value = 0
        if len(w_cycles) < len(writes):
            _, data, strb, _ = writes[len(w_cycles)]
            dut.s_axi_wvalid.value = 1
            dut.s_axi_wdata.value = data & MASK64
            dut.s_axi_wstrb.value = strb
            dut.s_axi_wlast.value = 1
            if int(dut.s_axi_wready.value):
                w_cycles.append(cycle)
        else:
            dut.s_axi_wvalid.value = 0
        while len(cycles) < min(len(aw_cycles), len(w_cycles)):
            index = len(cycles)
            cycles.append(max(aw_cycles[index] + 2, w_cycles[index] + 1, cycles[-1] + 1 if cycles else 0))
        for event in list(waiting):
            index, offset, name, value = event
            if index < len(cycles) and cycles[index] + offset <= cycle:
                assert cycles[index] + offset == cycle, f"{name}: cycle {cycles[index] + offset} already passed"
                getattr(dut, name).value = value
                held.append(name)
                waiting.remove(event)
        if len(responses) == len(writes) and not waiting and not held:
            break
    await RisingEdge(dut.clk)
    dut.s_axi_awvalid.value = 0
    dut.s_axi_wvalid.value = 0
    dut.s_axi_bready.value = 0
    assert len(responses) == len(writes), f"{len(responses)} B responses for {len(writes)} writes"
    return cycles, responses


async def pin_read(env, address):
    _, (resp, data) = await manual_beats(env.dut, read=address)
    assert resp == OKAY, f"read 0x{address:05x}: resp {resp}"
    return data


def csr_write(offset, value):
    return (CSR + offset, value, 0xFF, 3)


class PlayedCore:
    """The bench plays the core: RUNNING from the cycle after run_pulse, until told otherwise."""

    def __init__(self, env):
        self.env = env
        self.run_cycles = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.run_pulse.value):
                self.run_cycles.append((self.env.cycle, int(dut.start_pc.value), int(dut.core_rst_n.value)))
                await RisingEdge(dut.clk)
                dut.core_state.value = RUNNING


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def program_write_behind_run(dut):
    """A program beat right behind a RUN write is refused whole, with SLVERR and BUSY_WRITE."""
    env = HostPortEnv(dut, axi=False)
    await env.reset()
    core = PlayedCore(env)
    old = 0x1111_2222_3333_4444
    faults = []
    for strb, size, offset in ((0xFF, 3, 0), (0xF0, 3, 0), (0x0F, 3, 0), (0xF0, 2, 4), (0x0C, 1, 2)):
        _, responses = await pin_writes(env, [(PROGRAM + 0x80, old, 0xFF, 3), csr_write(ERR, MASK64)])
        assert responses == [OKAY, OKAY]
        cycles, responses = await pin_writes(env, [csr_write(CTRL, RUN), (PROGRAM + 0x80 + offset, ~old, strb, size)])
        label = f"strobe 0x{strb:02x} size {size}"
        if cycles[1] != cycles[0] + 1:
            faults.append(f"{label}: program beat in cycle {cycles[1]}, not right behind the RUN in {cycles[0]}")
        if [cycle for cycle, _, _ in core.run_cycles[-1:]] != [cycles[0] + 1]:
            faults.append(f"{label}: run_pulse in {core.run_cycles[-1:]}, expected cycle {cycles[0] + 1}")
        if responses != [OKAY, SLVERR]:
            faults.append(f"{label}: responses {responses}, expected OKAY then SLVERR")
        if await pin_read(env, CSR + ERR) != 1 << ERR_BUSY_WRITE:
            faults.append(f"{label}: ERR without BUSY_WRITE")
        dut.core_state.value = STOPPED
        await env.cycles(3)
        word = await pin_read(env, PROGRAM + 0x80)
        if word != old:
            faults.append(f"{label}: program word 0x{word:016x} after the refused beat, expected 0x{old:016x}")
    assert not faults, "\n".join(faults)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def control_writes_meet_events(dut):
    """RUN, STOP, START_PC, SYNC_ARM and COMMIT writes in the cycles around the events they meet."""
    env = HostPortEnv(dut, axi=False)
    await env.reset()
    core = PlayedCore(env)
    stops = []

    async def watch_stop():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.stop_pulse.value):
                stops.append(env.cycle)

    cocotb.start_soon(watch_stop())
    faults = []

    # RUN in the write that clears CORE_RESET: the core leaves reset and gets
    # the RUN pulse in the first cycle after the write
    await pin_writes(env, [csr_write(CTRL, CORE_RESET)])
    await env.cycles(4)
    cycles, _ = await pin_writes(env, [csr_write(CTRL, RUN)])
    await env.cycles(3)
    want = (cycles[0] + 1, 0, 1)
    if core.run_cycles[-1:] != [want]:
        faults.append(f"RUN clearing CORE_RESET: run_pulse (cycle, start_pc, core_rst_n) {core.run_cycles[-1:]}, expected {want}")

    # START_PC right behind RUN applies to the next run, and a STOP right
    # behind RUN, or one more write behind, stops it
    for between in ([], [csr_write(START_PC, 0x456)]):
        dut.core_state.value = STOPPED
        await env.cycles(2)
        await pin_writes(env, [csr_write(START_PC, 0x123)])
        cycles, _ = await pin_writes(env, [csr_write(CTRL, RUN)] + between + [csr_write(CTRL, STOP)])
        await env.cycles(3)
        if core.run_cycles[-1][:2] != (cycles[0] + 1, 0x123):
            faults.append(f"START_PC behind RUN: run_pulse (cycle, start_pc) {core.run_cycles[-1][:2]}, "
                          f"expected {(cycles[0] + 1, 0x123)}")
        if cycles[-1] != cycles[0] + len(cycles) - 1 or stops[-1:] != [cycles[-1] + 1]:
            faults.append(f"STOP {len(cycles) - 1} writes behind RUN in cycle {cycles[-1]}: stop_pulse in {stops[-1:]}")
    dut.core_state.value = STOPPED
    await env.cycles(2)

    # SYNC_ARM written around the cycle of sync_done_pulse: a write in that
    # cycle or later stays armed
    for offset, armed in ((-1, 1), (0, 1), (1, 0)):
        await pin_writes(env, [csr_write(CTRL, SYNC_ARM)])
        await pin_writes(env, [csr_write(CTRL, SYNC_ARM)], events=[(0, offset, "sync_done_pulse", 1)])
        await env.cycles(2)
        if int(dut.sync_arm.value) != armed:
            faults.append(f"sync_done_pulse {offset} cycles after a SYNC_ARM write: armed {int(dut.sync_arm.value)}, "
                          f"expected {armed}")
        await pin_writes(env, [csr_write(ERR, MASK64)], events=[(0, 0, "sync_done_pulse", 1)])
        await env.cycles(2)

    # COMMIT in the cycle a copy starts, before COPY_BUSY is set, joins that
    # copy; one cycle later it asks for one more commit
    for busy_from, again in ((1, 0), (0, 1)):
        await pin_writes(env, [csr_write(CTRL, COMMIT)])
        await env.cycles(2)
        copy = [(0, busy_from + step, "copy_busy", 1) for step in range(6)]
        await pin_writes(env, [csr_write(CTRL, COMMIT)], events=copy + [(0, busy_from + 6, "commit_done_pulse", 1)])
        await env.cycles(2)
        if int(dut.commit_pending.value) != again:
            faults.append(f"COMMIT with COPY_BUSY from {busy_from} cycles after it: pending "
                          f"{int(dut.commit_pending.value)} after the copy, expected {again}")
        if again:
            await pin_writes(env, [csr_write(ERR, MASK64)], events=[(0, 0, "commit_done_pulse", 1)])
            await env.cycles(2)
            if int(dut.commit_pending.value):
                faults.append("COMMIT still pending after the second copy")
    assert not faults, "\n".join(faults)
