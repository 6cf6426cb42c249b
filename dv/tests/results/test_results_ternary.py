"""Results statistics test of three-state shots: leaked counts, shot states and the ternary histogram."""

import random
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from rqc_model.stats import HIST_BINS, LAG_DEPTH, QUBITS, TERNARY_BINS, Report, hist_cfg_word
from stats_env import HIST_CFG, READY, SNAPSHOT, SWEEP_CYCLES, StatsBench, shot_traffic

LEAKED = 0x04000 + 0x300
TERNARY_BIT = 48
# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 2000


class TernaryBench(StatsBench):
    """The statistics bench with the leaked input, HIST_CFG.TERNARY and the LEAKED words."""

    def _idle(self):
        super()._idle()
        self.dut.res_leaked.value = 0

    def _drive(self, reports, markers):
        super()._drive(reports, markers)
        self.dut.res_leaked.value = sum(report.leaked << qubit for qubit, report in reports.items())

    async def configure(self, select, count, ternary=False):
        await self.write(HIST_CFG, hist_cfg_word(select, count, ternary))
        self.model.configure(select, count, ternary)

    async def check(self, expected, full=True, bins=None):
        await super().check(expected, full, bins)
        for qubit in range(QUBITS):
            count = await self.read(LEAKED + 8 * qubit)
            assert count == expected.leaked[qubit], f"LEAKED[{qubit}] {count}, expected {expected.leaked[qubit]}"

    async def check_zero(self, bins=(0, 1, 2, 3)):
        await super().check_zero(bins)
        for qubit in range(QUBITS):
            assert await self.read(LEAKED + 8 * qubit) == 0, f"LEAKED[{qubit}] not zero while READY is clear"

    async def histogram(self):
        bins = []
        for word in range(HIST_BINS // 2):
            value = await self.read(0x06000 + 8 * word)
            bins += [value & 0xFFFFFFFF, value >> 32]
        return bins

    def closed_by(self, cycle):
        """Shots closed at the end of ``cycle``."""
        return min(self.model.state_at(cycle).counts)


async def started(dut):
    bench = TernaryBench(dut)
    await bench.start()
    await bench.cycles(SWEEP_CYCLES + 8)
    return bench


def with_states(traffic, rng, leak_chance=0.35):
    """Shot traffic whose running windows report state 2 at random instead of their bit."""
    for reports, markers in traffic:
        converted = {}
        for qubit, report in reports.items():
            if not (report.late or report.gap) and rng.random() < leak_chance:
                report = replace(report, bit=0, leaked=1)
            converted[qubit] = report
        yield converted, markers


def shots_of_states(state_list, gap=1):
    """Shots whose 16 states are given, every window in its marker's cycle, one shot every ``gap`` cycles."""
    for states in state_list:
        reports = {qubit: Report(bit=int(state == 1), leaked=int(state == 2), i=qubit, q=-state)
                   for qubit, state in enumerate(states) if state}
        yield reports, (0, 1)
        for _ in range(gap - 1):
            yield {}, ()


def random_states(rng, count):
    return [[rng.randrange(3) for _ in range(QUBITS)] for _ in range(count)]


def only(states_by_qubit):
    states = [0] * QUBITS
    for qubit, state in states_by_qubit.items():
        states[qubit] = state
    return states


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def leaked_counts_in_binary_mode(dut):
    """Shot states with leaked qubits: excited and leaked counts, and binary bins where a leaked qubit is bit 0."""
    bench = await started(dut)
    rng = random.Random(1601)
    select = rng.sample(range(QUBITS), 10)
    await bench.configure(select, 10)
    assert await bench.read(HIST_CFG) == hist_cfg_word(select, 10)

    # directed shots: every selected qubit leaked, then one excited among leaked ones
    directed = [[2] * QUBITS, only({q: 2 for q in select[1:]} | {select[0]: 1}), only({select[9]: 1})]
    bench.play(shots_of_states(directed, gap=3))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot(bins=range(HIST_BINS))
    assert expected.bins == {0: 1, 1: 1, 512: 1}
    assert expected.leaked[select[1]] == 2 and expected.excited[select[0]] == 1

    # random shots on both feedlines with windows in all three states
    bench.play(with_states(shot_traffic(rng, 300, window_chance=0.5), rng))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot()
    assert expected.counted == 300 and sum(expected.leaked) > 100 and sum(expected.excited) > 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ternary_count_above_six(dut):
    """Ternary bins with COUNT = 7 and COUNT = 10 act as six qubits: every selected qubit leaked is bin 728."""
    bench = await started(dut)
    rng = random.Random(1602)
    for count in (7, 10):
        select = rng.sample(range(QUBITS), 10)
        await bench.configure(select, count, ternary=True)
        assert await bench.read(HIST_CFG) == hist_cfg_word(select, count) | 1 << TERNARY_BIT
        everything = [2] * QUBITS
        selected = only({qubit: 2 for qubit in select})
        # the folded bins of a count of 7 or 10 read as three real outcomes
        folded = [only({select[9]: 1}), only({select[6]: 2}), only({select[7]: 1, select[0]: 2})]
        states = [everything] * 5 + [selected] * 3 + folded + random_states(rng, 120)
        bench.play(shots_of_states(states, gap=2))
        await bench.wait_traffic()
        await bench.cycles(20)
        expected = await bench.snapshot(bins=range(HIST_BINS))
        assert max(expected.bins) <= TERNARY_BINS - 1
        assert expected.bin(TERNARY_BINS - 1) >= 8 and expected.bin(2) >= 1
        assert expected.counted == len(states) and expected.lost == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def binary_to_ternary_while_shots_close(dut):
    """HIST_CFG writes from binary to ternary and back while a shot closes every cycle: no shot mixes two settings.

    The bins must equal the model's with the new setting from one shot k on.
    The write reaches results in the cycle after its write cycle, and a shot
    that closes from then on starts to be counted after the write cycle, so
    k is at most the number of shots closed before that cycle. A feedline
    holds at most 16 closed shots that are not counted yet, so k is at least
    16 less than that number.
    """
    bench = await started(dut)
    rng = random.Random(1603)
    old = rng.sample(range(QUBITS), 10)
    new = rng.sample(range(QUBITS), 10)
    await bench.configure(old, 10)
    burst = 24
    pause = 40

    for round_number, offset in enumerate((3, 12, 20)):
        first = bench.model.shot_count
        traffic = []
        for _ in range(3):
            traffic += list(shots_of_states(random_states(rng, burst), gap=1)) + [({}, ())] * pause
        bench.play(traffic)
        start = bench.cycle
        # the write lands inside the second burst
        while bench.cycle < start + burst + pause + offset:
            await FallingEdge(dut.clk)
        ternary = round_number % 2 == 0
        setting = (new, 7, True) if ternary else (old, 10, False)
        request = await bench.write(HIST_CFG, hist_cfg_word(*setting))
        await bench.wait_traffic()
        await bench.cycles(20)
        assert bench.closed_by(request + 1) - bench.closed_by(request - 3) == 4, "the write missed the burst"

        cycle, value = await bench.request()
        end = value >> 32
        assert value & READY and end == first + 3 * burst
        seen = await bench.histogram()
        low = max(first, bench.closed_by(request - 1) - LAG_DEPTH)
        high = bench.closed_by(request - 1)
        before = list(bench.model.configs)
        splits = []
        for split in range(low, high + 1):
            bench.model.configs = list(before)
            bench.model.configure(*setting, first_shot=split)
            expected = bench.model.histogram(bench.model.last_end, end)
            if seen == [expected.get(number, 0) for number in range(HIST_BINS)]:
                splits.append(split)
        assert splits, f"no switch shot from {low} to {high} gives the histogram read"
        bench.model.configs = list(before)
        bench.model.configure(*setting, first_shot=splits[0])
        expected = bench.model.snapshot(cycle, end)
        await bench.check(expected, full=False)
        dut._log.info(f"switch {round_number}: write in cycle {request}, new setting from shot {splits} "
                      f"(allowed {low} to {high})")

    # after the switches every shot counts whole under the last setting
    bench.play(shots_of_states(random_states(rng, 40), gap=1))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot(bins=range(HIST_BINS))
    assert max(expected.bins) <= TERNARY_BINS - 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def ternary_bit_and_clearing(dut):
    """TERNARY reads back, rst_n clears it, and LEAKED reads zero while READY is clear."""
    bench = await started(dut)
    await bench.write(HIST_CFG, 0xFFFF_FFFF_FFFF_FFFF)
    assert await bench.read(HIST_CFG) == (1 << 44) - 1 | 1 << TERNARY_BIT
    await bench.write(HIST_CFG, 0, strobe=0b0100_0000)
    assert await bench.read(HIST_CFG) == (1 << 44) - 1
    await bench.configure([0, 1, 2], 3, ternary=True)
    rng = random.Random(1604)
    bench.play(shots_of_states(random_states(rng, 30), gap=2))
    await bench.wait_traffic()
    await bench.cycles(20)
    expected = await bench.snapshot(bins=range(32))
    assert sum(expected.leaked) > 0
    await bench.snapshot(clear=True)
    assert await bench.read(SNAPSHOT) & READY == 0
    bench.play(shots_of_states(random_states(rng, 10), gap=2))
    await bench.cycles(10)
    await bench.reset()
    assert await bench.read(HIST_CFG) == 0
    await bench.check_zero(bins=range(8))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def states_ahead_and_core_resets(dut):
    """States of windows that report ahead, and core resets that drop shots, in the ternary and leaked counts."""
    bench = await started(dut)
    rng = random.Random(1605)
    await bench.configure(rng.sample(range(QUBITS), 6), 6, ternary=True)
    for round_number in range(6):
        shots = bench.model.shot_count
        bench.play(with_states(shot_traffic(rng, 40, spacing=(2, 9), early_chance=0.4, first_shot=shots), rng))
        await bench.cycles(rng.randint(20, 250))
        bench.play(())
        await bench.core_reset(cycles=rng.randint(1, 4))
        shots = bench.model.shot_count
        bench.play(with_states(shot_traffic(rng, 8, early_chance=0.4, first_shot=shots), rng))
        await bench.wait_traffic()
        await bench.cycles(10)
        await bench.snapshot(full=round_number % 3 == 0, bins=range(HIST_BINS) if round_number == 5 else range(64))
