"""Results statistics test: excited counts, histogram, IQ sums and snapshots."""

import random

import cocotb
from cocotb.triggers import FallingEdge

from rqc_model.stats import LAG_DEPTH, QUBITS, Report, hist_bin
from stats_env import (
    BUSY,
    EXCITED,
    HIST_CFG,
    HISTOGRAM,
    IQ,
    READY,
    SHOT_COUNT,
    SNAP_SHOTS,
    SNAPSHOT,
    SWEEP_CYCLES,
    TAKE,
    StatsBench,
    shot_traffic,
    shots_of_bits,
)


def random_select(rng, count):
    return [rng.randrange(QUBITS) for _ in range(count)]


async def started(dut):
    bench = StatsBench(dut)
    await bench.start()
    # both histogram copies are cleared after rst_n
    await bench.cycles(SWEEP_CYCLES + 8)
    return bench


@cocotb.test()
async def counts_and_histogram(dut):
    """Random shots, then one snapshot: every word against the model."""
    bench = await started(dut)
    rng = random.Random(101)
    select = random_select(rng, 10)
    await bench.configure(select, 10)
    assert await bench.read(HIST_CFG) == (10 << 40 | sum(q << (4 * k) for k, q in enumerate(select)))
    bench.play(shot_traffic(rng, 300))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.end == 300 and expected.counted == 300 and expected.lost == 0
    assert sum(expected.bins.values()) == 300
    assert await bench.read(SHOT_COUNT) == 300

    # a smaller selection, and qubits chosen twice
    select = [5, 12, 5]
    await bench.configure(select, 3)
    bench.play(shot_traffic(rng, 200, window_chance=0.6))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.counted == 200
    assert all(number < 8 and (number & 1) == (number >> 2 & 1) for number in expected.bins)


@cocotb.test()
async def snapshot_while_running(dut):
    """Snapshots taken while shots keep closing cover consecutive shots, none lost or repeated."""
    bench = await started(dut)
    rng = random.Random(202)
    await bench.configure(random_select(rng, 6), 6)
    bench.play(shot_traffic(rng, 1500, spacing=(3, 10)))
    totals = 0
    ends = []
    for n in range(8):
        await bench.cycles(rng.randint(0, 400))
        expected = await bench.snapshot(full=n % 2 == 0, bins=None if n % 3 == 0 else range(64))
        totals += expected.counted + expected.lost
        ends.append(expected.end)
        assert expected.lost == 0
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    totals += expected.counted
    assert ends == sorted(ends)
    assert expected.end == 1500 and totals == 1500, f"snapshots hold {totals} shots up to {expected.end}"


@cocotb.test()
async def same_bin_back_to_back(dut):
    """Shots a cycle apart on one bin, on one bank and alternating, through every bypass."""
    bench = await started(dut)
    rng = random.Random(303)
    await bench.configure([0, 8], 2)
    a, b, c, d = 0b0, 0b1, 1 << 8, 1 << 8 | 1  # bins 0, 1, 2, 3; 0 and 2 share a bank
    patterns = [
        [b] * 16,
        [a, a, a, c, a, c, c, a, a, c],
        [a, b, a, b, a, a, b, b, a],
        [d, d, b, d, b, b, d, c, a, d, d],
        [rng.choice((a, b, c, d)) for _ in range(14)],
    ]
    for pattern in patterns:
        bench.play(shots_of_bits(pattern, gap=1))
        await bench.wait_traffic()
        await bench.cycles(40)
    expected = await bench.snapshot(bins=range(4))
    assert expected.lost == 0
    assert sum(expected.bins.values()) == sum(len(p) for p in patterns)

    # a long run at one shot a cycle on one bin never falls behind
    bench.play(shots_of_bits([d] * 200, gap=1))
    await bench.wait_traffic()
    await bench.cycles(40)
    expected = await bench.snapshot(bins=range(4))
    assert expected.bin(3) == 200 and expected.lost == 0


@cocotb.test()
async def clear(dut):
    """CLEAR discards the shots up to its boundary, the next snapshot starts there."""
    bench = await started(dut)
    rng = random.Random(404)
    await bench.configure(random_select(rng, 4), 4)
    bench.play(shot_traffic(rng, 120))
    await bench.cycles(300)
    await bench.snapshot(clear=True)
    assert await bench.read(SNAPSHOT) & (READY | BUSY) == 0
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.end == 120
    assert 0 < expected.counted < 120

    # a clear when nothing runs takes effect at once, and a TAKE right after
    # holds nothing
    await bench.snapshot(clear=True)
    expected = await bench.snapshot()
    assert expected.counted == 0 and expected.end == 120

    # TAKE and CLEAR together clear, and requests while busy are ignored
    bench.play(shot_traffic(rng, 30))
    cycle = await bench.write(SNAPSHOT, 3)
    await bench.write(SNAPSHOT, TAKE)
    value = await bench.read(SNAPSHOT)
    assert value & (READY | BUSY) == BUSY
    value = await bench.wait_done(cycle, value)
    assert value & READY == 0
    bench.model.snapshot(cycle, value >> 32, discard=True)
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.end == 150


@cocotb.test()
async def core_reset_keeps_statistics(dut):
    """A core reset keeps the statistics and the snapshot, and drops open and one-sided shots."""
    bench = await started(dut)
    rng = random.Random(505)
    select = random_select(rng, 8)
    await bench.configure(select, 8)
    bench.play(shot_traffic(rng, 60))
    await bench.wait_traffic()
    await bench.cycles(10)
    first = await bench.snapshot()

    # feedline 0 two shots ahead with windows open on both, then a core reset
    traffic = list(shot_traffic(rng, 40))
    traffic += [({0: Report(bit=1, i=5, q=-7)}, (0,)), ({1: Report(bit=1, i=9)}, (0,)),
                ({9: Report(bit=1, i=-3, q=4), 2: Report(bit=1)}, ())]
    bench.play(traffic)
    await bench.wait_traffic()
    shots = await bench.read(SHOT_COUNT)
    await bench.core_reset()
    assert await bench.read(SHOT_COUNT) == shots
    assert await bench.read(HIST_CFG) & 0xFFFFFFFF == sum(q << (4 * k) for k, q in enumerate(select)) & 0xFFFFFFFF
    # the last snapshot reads the same after the core reset
    await bench.check(first)

    # the first cycle after the reset already counts
    bench.play(shot_traffic(rng, 50))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.end == shots + 50 and expected.lost == 0

    # a core reset while a snapshot waits for its boundary keeps the request
    bench.play(shot_traffic(rng, 200))
    await bench.cycles(100)
    cycle = await bench.write(SNAPSHOT, TAKE)
    await bench.cycles(200)
    await bench.core_reset(cycles=2)
    value = await bench.wait_done(cycle, await bench.read(SNAPSHOT))
    assert value & READY
    expected = bench.model.snapshot(cycle, value >> 32)
    await bench.check(expected)


@cocotb.test()
async def host_reads_under_traffic(dut):
    """A ready snapshot reads the same while shots keep closing into the live copy."""
    bench = await started(dut)
    rng = random.Random(606)
    await bench.configure([0, 1, 2, 3, 8, 9, 10, 11, 4, 12], 10)
    bench.play(shot_traffic(rng, 150, window_chance=0.5))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot(full=False, bins=range(0))
    bins = sorted(expected.bins)
    # heavy traffic now, every cycle a report on some tone and shots packed
    bench.play(shot_traffic(rng, 400, spacing=(2, 4), jitter=1, window_chance=0.8))
    for _ in range(3):
        await bench.check(expected, full=True, bins=bins + [rng.randrange(1024) for _ in range(16)])
    await bench.wait_traffic()
    await bench.cycles(40)
    later = await bench.snapshot(full=True)
    assert later.end == 550 and later.lost == 0


@cocotb.test()
async def lag_limit(dut):
    """A feedline 20 shots ahead keeps 16 and loses the rest, which LOST counts and the IQ sums leave out."""
    bench = await started(dut)
    await bench.configure([0, 8], 2)
    ahead = 20
    traffic = []
    for _ in range(ahead):
        traffic += [({0: Report(bit=1, i=1)}, ()), ({}, (0,)), ({}, ())]
    for _ in range(ahead):
        traffic += [({8: Report(bit=1, q=2)}, ()), ({}, (1,)), ({}, ()), ({}, ())]
    bench.play(traffic)
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot(bins=range(4))
    assert expected.lost == ahead - LAG_DEPTH and expected.counted == LAG_DEPTH
    assert expected.bin(3) == LAG_DEPTH
    assert expected.windows[0] == LAG_DEPTH and expected.windows[8] == LAG_DEPTH

    # counting goes on normally afterwards
    rng = random.Random(707)
    bench.play(shot_traffic(rng, 50))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.lost == 0 and expected.counted == 50


@cocotb.test()
async def reset_clears(dut):
    """rst_n in mid-traffic zeroes everything; shots right after it wait for the clearing."""
    bench = await started(dut)
    rng = random.Random(808)
    await bench.configure(random_select(rng, 5), 5)
    bench.play(shot_traffic(rng, 100))
    await bench.wait_traffic()
    await bench.snapshot(full=False, bins=range(0))
    bench.play(shot_traffic(rng, 100))
    await bench.cycles(150)
    await bench.reset()
    # the first cycle after reset
    assert await bench.read(SNAPSHOT) == 0
    assert await bench.read(HIST_CFG) == 0
    await bench.check_zero(bins=range(8))
    # ten shots close while the histogram copies are still being cleared
    bench.play(shots_of_bits([rng.getrandbits(16) for _ in range(10)], gap=4))
    await bench.wait_traffic()
    expected = await bench.snapshot()
    assert expected.counted == 10 and expected.bin(0) == 10


@cocotb.test()
async def snapshot_fields(dut):
    """Bins hold what the qubit selection says, and strobes merge HIST_CFG bytes."""
    bench = await started(dut)
    await bench.write(HIST_CFG, 0xFFFF_FFFF_FFFF_FFFF)
    assert await bench.read(HIST_CFG) == (1 << 48) | (1 << 44) - 1
    await bench.write(HIST_CFG, 0x0000_0A00_0000_0821, strobe=0b0010_0011)
    assert await bench.read(HIST_CFG) == (1 << 48) | 0xAFF_FFFF_0821
    # TERNARY sits alone in byte 6, so clearing it leaves SEL and COUNT alone
    await bench.write(HIST_CFG, 0, strobe=0b0100_0000)
    assert await bench.read(HIST_CFG) == 0xAFF_FFFF_0821
    select = [1, 2, 8, 0] + [0xF] * 6
    bench.model.configure(select, 10)
    bits = [1 << 1, 1 << 2, 1 << 8, 1 << 15, 1 << 1 | 1 << 15, 0, 1]
    bench.play(shots_of_bits(bits, gap=3))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot(bins=range(1024))
    assert [hist_bin(b, select, 10) for b in bits] == [1, 2, 4, 0x3F0, 0x3F1, 0, 8]
    assert expected.bins == {1: 1, 2: 1, 4: 1, 0x3F0: 1, 0x3F1: 1, 0: 1, 8: 1}
    assert expected.excited[1] == 2 and expected.excited[15] == 2


@cocotb.test()
async def unused_offsets(dut):
    """Reserved words read zero and writes to read-only words change nothing."""
    bench = await started(dut)
    for addr in (SNAP_SHOTS, EXCITED, IQ + 0x18, HISTOGRAM):
        await bench.write(addr, 0x1234)
        assert await bench.read(addr) == 0
    assert await bench.read(0x04000 + 0x138) == 0
    assert await bench.read(0x04000 + 0x280) == 0
    assert await bench.read(0x04000 + 0x600) == 0
    await FallingEdge(dut.clk)


def marker_cycle_traffic(shots, spacing=6):
    """Shots in which every marker shares its cycle with a window of the closing shot.

    The cycle after each marker has a window of the next shot on another
    tone, so a boundary at any of these markers splits the windows right at
    the marker's cycle. A last pair of markers closes the shot those windows
    open.
    """
    schedule = {}
    for shot in range(shots):
        for line in (0, 1):
            marker = spacing * shot + 2 + (shot + line) % 3
            reports, markers = schedule.setdefault(marker, ({}, set()))
            tone = (shot + 3 * line) % 8
            reports[8 * line + tone] = Report(bit=(shot >> line) & 1, i=1000 * shot + tone, q=-shot - 1)
            markers.add(line)
            after, _ = schedule.setdefault(marker + 1, ({}, set()))
            after[8 * line + (tone + 4) % 8] = Report(bit=1, i=7, q=shot)
    schedule[max(schedule) + 4] = ({}, {0, 1})
    for cycle in range(max(schedule) + 1):
        reports, markers = schedule.get(cycle, ({}, set()))
        yield reports, tuple(sorted(markers))


@cocotb.test()
async def window_in_marker_cycle(dut):
    """A window that reports in its marker's cycle counts in the shot that marker closes, everywhere."""
    bench = await started(dut)
    await bench.configure([0, 8, 4, 12], 4)

    # the last report of a tone before the marker decides the shot bit
    traffic = [
        ({0: Report(bit=1, i=100, q=1), 8: Report(bit=1, i=3)}, ()),
        ({0: Report(bit=0, i=20, q=-3), 4: Report(bit=1, i=-5, q=7)}, (0,)),
        ({}, ()),
        ({8: Report(bit=0, i=9, q=9), 12: Report(bit=1, i=1)}, (1,)),
        ({0: Report(bit=1, i=2), 12: Report(bit=0, i=4)}, ()),
        ({}, (0, 1)),
    ]
    bench.play(traffic)
    await bench.wait_traffic()
    await bench.cycles(10)
    expected = await bench.snapshot(bins=range(16))
    assert expected.end == 2 and expected.bins == {0b1100: 1, 0b0001: 1}
    assert [expected.excited[q] for q in (0, 4, 8, 12)] == [1, 1, 0, 1]
    assert expected.sum_i[0] == 122 and expected.windows[0] == 3

    # boundaries that pass while such shots keep closing
    bench.play(marker_cycle_traffic(400))
    for _ in range(3):
        await bench.cycles(50)
        await bench.snapshot(bins=range(16))
    await bench.wait_traffic()
    await bench.cycles(10)
    expected = await bench.snapshot(bins=range(16))
    assert expected.end == 403


@cocotb.test()
async def drained_snapshot(dut):
    """A stopped, drained block ends a waiting snapshot at the last marker both feedlines passed."""
    bench = await started(dut)
    rng = random.Random(909)
    await bench.configure(random_select(rng, 6), 6)
    open_windows = [({}, ()), ({2: Report(bit=1, i=11, q=-4), 9: Report(bit=1, i=-6, q=8)}, ()),
                    ({5: Report(bit=1, i=3, q=3)}, ())]

    # the program stops with windows after its last marker, while the request waits
    bench.play(list(shot_traffic(rng, 40)) + open_windows)
    await bench.wait_traffic()
    shots = await bench.read(SHOT_COUNT)
    cycle = await bench.write(SNAPSHOT, TAKE)
    await bench.cycles(SWEEP_CYCLES + 40)
    value = await bench.read(SNAPSHOT)
    assert value & BUSY, f"snapshot done before the block drained: {value:#x}"
    bench.drained = True
    value = await bench.wait_done(cycle, value)
    assert value & READY and value >> 32 == shots, f"SNAPSHOT {value:#x} after draining at {shots} shots"
    first = bench.model.snapshot(cycle, shots)
    await bench.check(first)
    assert first.windows[2] == 0 or first.sum_i[2] != 11

    # the next run closes the open shot, whose windows go with it
    bench.drained = False
    bench.play([({}, (0, 1))] + list(shot_traffic(rng, 10)))
    await bench.wait_traffic()
    await bench.cycles(10)
    expected = await bench.snapshot()
    assert expected.end == shots + 11 and expected.excited[5] >= 1

    # a request made while already drained, with windows open, ends at once
    bench.play(list(shot_traffic(rng, 20)) + open_windows)
    await bench.wait_traffic()
    await bench.cycles(4)
    bench.drained = True
    expected = await bench.snapshot()
    assert expected.end == shots + 31

    # and a drained block with nothing open takes the same boundary
    bench.drained = False
    bench.play([({}, (0, 1))])
    await bench.wait_traffic()
    bench.drained = True
    expected = await bench.snapshot()
    assert expected.end == shots + 32 and expected.counted == 1
    bench.drained = False


@cocotb.test()
async def window_ahead_of_marker(dut):
    """A window of the next shot that reports before or with the closing marker counts in its own shot."""
    bench = await started(dut)
    await bench.configure([0, 8, 4, 12], 4)

    # tone 0 of feedline 0 reports for shot 1 before marker 0 passes, and
    # tone 4 for shot 1 in the marker's own cycle; feedline 1 alike
    traffic = [
        ({0: Report(bit=0, i=10, q=1, shot=0), 8: Report(bit=1, i=30, shot=0)}, ()),
        ({0: Report(bit=1, i=1000, q=-5, shot=1)}, ()),
        ({4: Report(bit=1, i=7, q=7, shot=1)}, (0,)),
        ({12: Report(bit=1, i=-2, shot=1)}, ()),
        ({8: Report(bit=0, i=50, shot=0)}, (1,)),
        ({}, ()),
        ({}, (0, 1)),
    ]
    bench.play(traffic)
    await bench.wait_traffic()
    await bench.cycles(10)
    expected = await bench.snapshot(bins=range(16))
    assert expected.end == 2 and expected.bins == {0b0000: 1, 0b1101: 1}
    assert [expected.excited[q] for q in (0, 4, 8, 12)] == [1, 1, 0, 1]
    assert expected.sum_i[0] == 1010 and expected.windows[0] == 2

    # a snapshot whose boundary falls between a shot and the windows of the
    # next that reported ahead of it
    shots = await bench.read(SHOT_COUNT)
    traffic = [
        ({1: Report(bit=1, i=5, shot=shots)}, ()),
        ({2: Report(bit=1, i=6, shot=shots + 1), 9: Report(bit=1, i=8, shot=shots)}, ()),
        ({3: Report(bit=1, i=9, shot=shots + 1)}, (0,)),
        ({10: Report(bit=1, i=11, shot=shots + 1)}, (1,)),
    ]
    bench.play(traffic)
    await bench.wait_traffic()
    bench.drained = True
    expected = await bench.snapshot()
    assert expected.end == shots + 1 and expected.sum_i[1] == 5 and expected.windows[2] == 0
    bench.drained = False
    bench.play([({}, (0, 1))])
    await bench.wait_traffic()
    expected = await bench.snapshot()
    assert expected.end == shots + 2 and expected.sum_i[2] == 6 and expected.excited[10] == 1

    # random shots whose windows often report ahead, with snapshots while
    # they run
    rng = random.Random(1212)
    await bench.configure(random_select(rng, 10), 10)
    shots = await bench.read(SHOT_COUNT)
    bench.play(shot_traffic(rng, 800, spacing=(2, 9), early_chance=0.5, first_shot=shots))
    for n in range(4):
        await bench.cycles(rng.randint(0, 300))
        await bench.snapshot(full=n % 2 == 0, bins=None if n == 0 else range(64))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.end == shots + 800


async def half_closed(bench, rng, shots, lead=1):
    """Feedline 0 closes `lead` more shots than feedline 1, with windows on every shot it passes."""
    traffic = []
    for n in range(lead):
        shot = shots + n
        traffic.append(({3: Report(bit=1, i=rng.randint(1, 999), q=-n - 1, shot=shot),
                         8 + n: Report(bit=1, i=17, shot=shots)}, ()))
        traffic.append(({5: Report(bit=1, i=40 + n, q=3, shot=shot + 1)}, (0,)))
        traffic.append(({}, ()))
    bench.play(traffic)
    await bench.wait_traffic()


@cocotb.test()
async def core_reset_drops_half_closed_shot(dut):
    """A shot that only one feedline closed leaves no trace in any statistic after a core reset."""
    bench = await started(dut)
    rng = random.Random(1313)
    await bench.configure([3, 5, 8], 3)
    bench.play(shot_traffic(rng, 30))
    await bench.wait_traffic()
    await bench.cycles(10)
    await bench.snapshot()

    # no request waiting: the leading feedline's closed shot and both open
    # shots are dropped
    shots = await bench.read(SHOT_COUNT)
    await half_closed(bench, rng, shots)
    await bench.core_reset()
    assert await bench.read(SHOT_COUNT) == shots
    bench.play(shot_traffic(rng, 20, early_chance=0.3, first_shot=shots))
    await bench.wait_traffic()
    await bench.cycles(10)
    expected = await bench.snapshot()
    assert expected.end == shots + 20

    # a request whose boundary is the dropped shot's marker, which the leading
    # feedline has already passed: it captures again when the rerun passes it
    shots = await bench.read(SHOT_COUNT)
    bench.play([({3: Report(bit=1, i=4, shot=shots), 12: Report(bit=1, i=6, shot=shots)}, ())])
    await bench.wait_traffic()
    cycle = await bench.write(SNAPSHOT, TAKE)
    await bench.cycles(SWEEP_CYCLES + 20)
    value = await bench.read(SNAPSHOT)
    assert value & BUSY
    bench.play([({}, (0, 1)), ({}, ())])
    await bench.wait_traffic()
    await half_closed(bench, rng, shots + 1)
    assert int(dut.u_shot_stats.captured_reg.value) == 1
    await bench.core_reset(cycles=2)
    bench.play(shot_traffic(rng, 6, first_shot=shots + 1))
    value = await bench.wait_done(cycle, await bench.read(SNAPSHOT))
    assert value >> 32 == shots + 2
    await bench.check(bench.model.snapshot(cycle, value >> 32))
    await bench.wait_traffic()
    await bench.cycles(10)
    expected = await bench.snapshot()
    assert expected.end == shots + 7

    # a drained block after the reset ends a waiting request at the closed count
    shots = await bench.read(SHOT_COUNT)
    await half_closed(bench, rng, shots)
    await bench.core_reset(cycles=1)
    bench.drained = True
    expected = await bench.snapshot()
    assert expected.end == shots and expected.windows == [0] * QUBITS
    bench.drained = False

    # two shots ahead: both leave every statistic
    bench.play(shot_traffic(rng, 10, first_shot=shots))
    await bench.wait_traffic()
    shots = await bench.read(SHOT_COUNT)
    await half_closed(bench, rng, shots, lead=2)
    await bench.core_reset()
    bench.play(shot_traffic(rng, 10, first_shot=shots))
    await bench.wait_traffic()
    await bench.cycles(10)
    expected = await bench.snapshot()
    assert expected.end == shots + 10


def rerun_shots(count):
    """Shots closing on both feedlines with one window each on qubits 0 and 8."""
    traffic = []
    for n in range(count):
        traffic.append(({0: Report(bit=1, i=10 + n, q=-n), 8: Report(i=3, q=5)}, (0, 1)))
        traffic.append(({}, ()))
    return traffic


def check_rerun_only(expected, count, first=0, extra=()):
    """The snapshot holds the windows of rerun shots first to first + count - 1 and of `extra`, nothing else."""
    windows = [0] * QUBITS
    sum_i = [0] * QUBITS
    sum_q = [0] * QUBITS
    reports = [(0, 10 + n, -n) for n in range(first, first + count)] + [(8, 3, 5)] * count + list(extra)
    for qubit, i, q in reports:
        windows[qubit] += 1
        sum_i[qubit] = (sum_i[qubit] + i) & (2**64 - 1)
        sum_q[qubit] = (sum_q[qubit] + q) & (2**64 - 1)
    assert expected.windows == windows, f"IQ_WINDOWS {expected.windows}, expected {windows}"
    assert expected.sum_i == sum_i and expected.sum_q == sum_q


@cocotb.test()
async def core_reset_drops_every_shot_ahead(dut):
    """With feedline 0 2, 3 or 18 shots ahead, a core reset leaves none of the dropped shots in the IQ sums.

    A lead of 18 is two shots past the 16-shot hold, so the last two are lost
    before the reset drops them all.
    """
    bench = await started(dut)
    rng = random.Random(1515)
    await bench.configure([0, 3, 8], 3)
    for lead in (2, 3, LAG_DEPTH + 2):
        bench.play(shot_traffic(rng, 12, first_shot=bench.model.shot_count))
        await bench.wait_traffic()
        await bench.cycles(10)
        before = await bench.snapshot()

        # feedline 1 holds its marker while feedline 0 closes `lead` shots
        # with a window on every tone, then opens one more
        shots = await bench.read(SHOT_COUNT)
        assert before.end == shots
        traffic = [({8: Report(bit=1, i=-77, q=11), 9: Report(bit=1, i=5, q=5)}, ())]
        for n in range(lead):
            reports = {tone: Report(bit=1, i=rng.randint(1, 1 << 20), q=-n - 1) for tone in range(8)}
            traffic += [(reports, ()), ({}, (0,))]
        traffic.append(({2: Report(bit=1, i=9, q=9)}, ()))
        bench.play(traffic)
        await bench.wait_traffic()
        await bench.core_reset()
        assert await bench.read(SHOT_COUNT) == shots

        bench.play(rerun_shots(4))
        await bench.wait_traffic()
        await bench.cycles(10)
        expected = await bench.snapshot()
        assert (expected.end, expected.counted, expected.lost) == (shots + 4, 4, 0)
        assert expected.excited[0] == 4 and sum(expected.excited) == 4
        check_rerun_only(expected, 4)
        if lead > 3:
            continue

        # a request whose boundary marker only feedline 0 had passed, `lead`
        # shots ahead: the snapshot holds the shot before it and the rerun's
        # shot at the boundary
        shots = await bench.read(SHOT_COUNT)
        bench.play([({3: Report(bit=1, i=4, q=-4, shot=shots)}, ())])
        await bench.wait_traffic()
        cycle = await bench.write(SNAPSHOT, TAKE)
        await bench.cycles(SWEEP_CYCLES + 20)
        assert await bench.read(SNAPSHOT) & BUSY
        bench.play([({}, (0, 1)), ({}, ())])
        await bench.wait_traffic()
        await half_closed(bench, rng, shots + 1, lead=lead)
        assert int(dut.u_shot_stats.captured_reg.value) == 1
        await bench.core_reset(cycles=2)
        bench.play(rerun_shots(3))
        value = await bench.wait_done(cycle, await bench.read(SNAPSHOT))
        assert value >> 32 == shots + 2
        expected = bench.model.snapshot(cycle, shots + 2)
        await bench.check(expected)
        check_rerun_only(expected, 1, extra=[(3, 4, -4)])
        await bench.wait_traffic()
        await bench.cycles(10)
        expected = await bench.snapshot()
        check_rerun_only(expected, 2, first=1)


@cocotb.test()
async def core_resets_under_traffic(dut):
    """Core resets at random points of shots with early windows, with and without a request waiting."""
    bench = await started(dut)
    rng = random.Random(1414)
    await bench.configure(random_select(rng, 10), 10)
    for round_number in range(12):
        shots = bench.model.shot_count
        bench.play(shot_traffic(rng, 40, spacing=(2, 9), early_chance=0.4, first_shot=shots))
        waiting = round_number % 2 == 1
        if waiting:
            cycle = await bench.write(SNAPSHOT, TAKE)
        await bench.cycles(rng.randint(20, 250))
        bench.play(())
        await bench.core_reset(cycles=rng.randint(1, 4))
        shots = bench.model.shot_count
        bench.play(shot_traffic(rng, 8, early_chance=0.4, first_shot=shots))
        if waiting:
            value = await bench.wait_done(cycle, await bench.read(SNAPSHOT))
            await bench.check(bench.model.snapshot(cycle, value >> 32), full=True, bins=range(0))
        await bench.wait_traffic()
        await bench.cycles(10)
        await bench.snapshot(bins=range(64))
