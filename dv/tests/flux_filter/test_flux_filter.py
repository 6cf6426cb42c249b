"""Flux predistortion filter unit test: every word against the filter model, and SciPy where it can."""

import math
import random
from collections import deque
from contextlib import asynccontextmanager

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from rqc_model import filter as flt
from rqc_model.dsp import saturate, signed

CLOCK_NS = 2.78
LEAD = 5
TAPS = 8
SECTIONS = 4
LONGEST = 0xFFFE00
IDENTITY = [0x4000] + [0] * 7

# Words of the random test, for the run with test_mode high
RANDOM_WORDS = {}


def watchdog(cycles):
    """Simulated-time limit of a test, from its cycle count."""
    return dict(timeout_time=int(cycles * CLOCK_NS / 1000) + 20, timeout_unit="us")


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [signed(word >> (index * width), width) for index in range(count)]


def pole_for(tau_samples):
    return min(int(round(2**24 * math.exp(-1.0 / tau_samples))), flt.PMAX)


class Config:
    """One set of coefficient port values and the model that goes with it."""

    def __init__(self, taps, sections=None, raw=None):
        self.taps = [t & 0xFFFF for t in taps]
        self.sections = sections
        if sections is not None:
            derived = [flt.derive(pole, gain) for pole, gain in sections]
            self.a = [a for a, _ in derived]
            self.b = [b for _, b in derived]
            self.on = [signed(gain, 16) != 0 for _, gain in sections]
        else:
            self.a, self.b, self.on = raw

    def model(self):
        if self.sections is not None:
            return flt.FluxFilter(self.taps, self.sections)
        return flt.FluxFilter.from_coefficients(self.taps, self.a, self.b, self.on)

    def ports(self):
        coef_a = pack([a for section in self.a for a in section], 32)
        coef_b = pack([b for section in self.b for b in section], 25)
        on = sum(1 << k for k, value in enumerate(self.on) if value)
        return pack(self.taps, 16), on, coef_a, coef_b


class Inputs:
    __slots__ = ("offset", "enable", "load", "config", "core", "block", "x", "x_sat", "x_clamped", "w")


class Bench:
    """Drives rqc_flux_filter as the flux channel does and checks every output word."""

    def __init__(self, dut, seed, test_mode=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.test_mode = test_mode
        self.cycle = 0
        self.errors = 0
        self.checked = 0
        self.compared = 0
        self.worst = 0.0
        self.inputs = {}
        self.upcoming = deque()
        self.level = 0
        self.offset = 0
        self.enable = 0
        self.config = Config(IDENTITY, [(0, 0)] * SECTIONS)
        self.load_now = False
        self.core = False
        self.block = False
        self.model = None
        self.hold = None
        self.segment = None
        self.settled_rises = []
        self.last_x_change = None
        self.written = {}
        self.words = []
        self.settled_words = {}
        self.rail_samples = {}
        self.x_sat_only = 0
        self.held_x_sat = 0

    def error(self, text, *args):
        self.errors += 1
        if self.errors <= 12:
            self.dut._log.error("cycle %d: " + text, self.cycle, *args)

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.lane_clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.block = True
        for _ in range(4):
            await self.step()
        self.block = False

    # Stimulus

    def queue_levels(self, cycles, amplitude, base=0, runs=(1, 40)):
        """Flat levels of w changing at any sample, from one-sample spikes to flat tops."""
        samples = []
        level = self.level
        while len(samples) < 4 * cycles:
            samples += [level] * self.rng.randint(*runs)
            if self.rng.random() < 0.35:
                level = base
            else:
                level = self.rng.randint(-amplitude, amplitude)
        samples = samples[:4 * cycles]
        for start in range(0, len(samples), 4):
            self.upcoming.append(samples[start:start + 4])
        self.level = samples[-1]

    def queue_flat(self, cycles, level):
        for _ in range(cycles):
            self.upcoming.append([level] * 4)
        self.level = level

    def set_config(self, config, enable=1, load=True):
        """Coefficients change only with a load or while disabled, as at a commit."""
        self.config = config
        self.enable = enable
        self.load_now = load

    # One cycle

    async def step(self):
        dut = self.dut
        await RisingEdge(dut.lane_clk)
        t = self.cycle
        now = Inputs()
        now.offset = self.offset
        now.enable = self.enable
        now.load = self.load_now
        now.config = self.config
        now.core = self.core or self.block
        now.block = self.block
        self.load_now = False

        # Channel words for DAC cycle t + LEAD
        before = self.inputs.get(t - 1)
        if before is not None and before.core:
            w = [0] * 4
            self.upcoming.clear()
            self.level = 0
        else:
            w = self.upcoming.popleft() if self.upcoming else [self.level] * 4
        x = []
        x_clamped = []
        for value in w:
            clipped, flag = saturate(signed(now.offset, 16) + value, 16)
            x.append(clipped)
            x_clamped.append(flag)
        x_sat = any(x_clamped)
        now.x, now.x_sat, now.x_clamped, now.w = x, x_sat, x_clamped, w
        self.inputs[t] = now
        self.inputs.pop(t - 16, None)

        taps, on, coef_a, coef_b = now.config.ports()
        self.write("rst_n", 0 if now.block else 1)
        self.write("core_rst_n", 0 if now.core else 1)
        self.write("test_mode", self.test_mode)
        self.write("enable", now.enable)
        self.write("taps", taps)
        self.write("tap_sum", sum((tap ^ 0x8000) - 0x8000 for tap in now.config.taps) & 0x7FFFF)
        self.write("section_on", on)
        self.write("coef_a", coef_a)
        self.write("coef_b", coef_b)
        self.write("offset", now.offset & 0xFFFF)
        self.write("load", int(now.load))
        self.write("x_next", pack(x, 16))
        self.write("x_sat_next", int(x_sat))
        self.write("w_next", pack(w, 17))

        await ReadOnly()
        self.check(t)
        self.cycle += 1

    def word_of(self, cycle):
        """x, x_sat and w of DAC cycle `cycle`, as presented LEAD cycles before."""
        presented = self.inputs.get(cycle - LEAD)
        if presented is None:
            return [0] * 4, False, [0] * 4
        return presented.x, presented.x_sat, presented.w

    def reload(self, config, value):
        self.close_segment()
        self.model = config.model()
        self.model.load(value)
        self.segment = (config, value, [], [])

    def close_segment(self):
        if self.segment is None:
            return
        config, before, xs, ys = self.segment
        self.segment = None
        if config.sections is None or not xs:
            return
        want = flt.reference(config.taps, config.sections, xs, before)
        got = np.array(ys)
        usable = (np.abs(got) < 32767) & (np.abs(want) < 32767)
        if usable.any():
            difference = float(np.max(np.abs(got[usable] - want[usable])))
            self.worst = max(self.worst, difference)
            self.compared += int(usable.sum())
            if difference > 2.0:
                self.error("%.2f LSB from SciPy over %d samples", difference, len(xs))

    def check(self, t):
        dut = self.dut
        prev = self.inputs.get(t - 1)
        if prev is None:
            return
        x, x_sat, w = self.word_of(t)
        got = int(dut.dac_data.value)
        got_sat = int(dut.sat_pulse.value)
        got_settled = int(dut.settled.value)
        check_settled = not prev.core and prev.enable == self.inputs[t].enable

        if prev.block:
            self.reload(prev.config, 0)
            self.hold = None
            want, want_sat = [0] * 4, False
            want_settled = 1
        elif prev.core:
            # x is the offset, which never saturates, so only a clamped settled value sets SAT
            offset = signed(prev.offset, 16)
            self.reload(prev.config, offset)
            self.hold = None
            if prev.enable:
                value, want_sat = self.settled_output(offset)
                self.count_settled("reset", value, want_sat)
            else:
                value, want_sat = offset, False
            want = [value] * 4
            want_settled = 1
        elif prev.load and prev.enable:
            # The history takes the word in flight, flat here as on a drained channel
            loaded = x[0]
            self.reload(prev.config, loaded)
            value, clamped = self.settled_output(loaded)
            self.hold = (t + 3, [value] * 4, clamped)
            want = self.hold[1]
            want_sat = clamped or x_sat
            self.count_settled("load", value, clamped)
            self.held_x_sat += int(x_sat)
            want_settled = int(self.model.settled)
        elif self.hold is not None and t <= self.hold[0]:
            want = self.hold[1]
            want_sat = self.hold[2] or x_sat
            self.held_x_sat += int(x_sat)
            want_settled = int(self.model.settled)
        elif not prev.enable:
            self.close_segment()
            self.model = None
            out = [saturate(signed(prev.offset, 16) + value, 16) for value in w]
            want = [value for value, _ in out]
            want_sat = any(flag for _, flag in out)
            want_settled = 1
        elif self.model is None:
            self.error("bench fault: enabled without a load")
            return
        else:
            self.hold = None
            want, clamped = self.model.step(x)
            want_sat = clamped or x_sat
            want_settled = int(self.model.settled)
            self.count_rails(t, want, clamped, x_sat)
            if want_settled:
                self.count_settled("steady", want[0], clamped)
            if self.segment is not None:
                self.segment[2].extend(x)
                self.segment[3].extend(want)
            for value in self.model.state:
                if max(abs(value[0]), abs(value[1])) >= 2**32:
                    self.error("model state %s leaves the specified range; the case is invalid", value)

        word = pack(want, 16)
        self.words.append(got)
        if got != word:
            self.error("dac_data %s, model %s (x %s)", unpack(got, 16, 4), want, x)
        if got_sat != int(want_sat):
            self.error("sat_pulse %d, model %d", got_sat, int(want_sat))
        if check_settled and not prev.block:
            if got_settled != want_settled:
                self.error("settled %d, model %d", got_settled, want_settled)
        if prev.enable and not prev.core:
            previous = self.word_of(t - 1)[0]
            if x != previous:
                self.last_x_change = t
            if got_settled and not self.last_settled:
                self.settled_rises.append((self.last_x_change, t))
        self.last_settled = got_settled
        self.checked += 1

    last_settled = 0

    def settled_output(self, x):
        """sat16((D x + 2^13) >>> 14) under the model's taps, and whether it clamps."""
        value, clamped = saturate((self.model.tap_sum * x + (1 << 13)) >> 14, 16)
        if value != self.model.settled_value(x):
            self.error("bench fault: settled value %d, model %d", value, self.model.settled_value(x))
        return value, clamped

    def count_settled(self, phase, value, clamped):
        """Settled words by phase: clamped high or low, on a rail without a clamp, or inside."""
        rail = "none"
        if clamped:
            rail = "high" if value > 0 else "low"
        elif value in (-32768, 32767):
            rail = "edge"
        self.settled_words[(phase, rail)] = self.settled_words.get((phase, rail), 0) + 1

    def count_rails(self, t, want, clamped, x_sat):
        """Clamped input samples by position and rail, with where the output went at that position."""
        presented = self.inputs.get(t - LEAD)
        if presented is None:
            return
        flags = presented.x_clamped
        x = presented.x
        for position in range(4):
            if flags[position]:
                out = "inside"
                if clamped and want[position] == 32767:
                    out = "high"
                elif clamped and want[position] == -32768:
                    out = "low"
                key = (position, "high" if x[position] > 0 else "low", out)
                self.rail_samples[key] = self.rail_samples.get(key, 0) + 1
        if x_sat and not clamped:
            self.x_sat_only += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def play_levels(self, config, cycles, amplitude):
        """Load config, then random levels for cycles and the words still in flight."""
        self.set_config(config)
        await self.run(1)
        self.queue_levels(cycles, amplitude)
        await self.run(cycles + LEAD)

    async def run_until_settled(self, limit):
        """Step until the model is settled with nothing more queued, or limit cycles."""
        await self.run(LEAD + 1)
        for _ in range(limit):
            await self.step()
            if self.model is None or (self.model.settled and not self.upcoming and self.hold is None):
                return True
        return False

    def finish(self):
        self.close_segment()
        self.dut._log.info("%d cycles checked, %d samples against SciPy (worst %.2f LSB), %d errors",
                           self.checked, self.compared, self.worst, self.errors)
        assert self.checked > 0
        assert self.errors == 0


@asynccontextmanager
async def started(dut, seed, test_mode=0):
    """A bench out of reset, finished when the case returns."""
    bench = Bench(dut, seed, test_mode)
    await bench.start()
    yield bench
    bench.finish()


# Coefficients across the supported ranges

def random_sections(rng, longest=False):
    sections = []
    for _ in range(SECTIONS):
        kind = rng.randrange(5)
        if kind == 0:
            pole = rng.randrange(1 << 24)
        elif kind == 1:
            pole = rng.randrange(flt.PMAX - 4096, 1 << 24)
        else:
            pole = pole_for(math.exp(rng.uniform(0, math.log(3000))))
        if longest:
            pole = LONGEST
        gain = rng.randint(-32768, 32767)
        if rng.random() < 0.2:
            gain = rng.randint(-2000, 2000)
        sections.append((pole, gain & 0xFFFF))
    return sections


def random_taps(rng, wide=False):
    if wide:
        return [rng.randint(-32768, 32767) for _ in range(TAPS)]
    taps = [rng.randint(-1500, 1500) for _ in range(TAPS)]
    taps[0] = 16384 - sum(taps[1:]) + rng.randint(-800, 800)
    return taps


def short_sections(rng):
    return [(pole_for(rng.uniform(2, 300)), rng.randint(-20000, 20000) & 0xFFFF) for _ in range(SECTIONS)]


def raw_config(rng, sections_on=None):
    """Coefficients that no single pole gives, kept inside the state bound for x within 1,500."""
    a_sets, b_sets = [], []
    for _ in range(SECTIONS):
        a = [rng.randrange(1 << 32) for _ in range(7)] + [rng.randrange(1 << 31)]
        a_sets.append(a)
        b_sets.append([rng.randint(-(1 << 20), 1 << 20) for _ in range(4)])
    on = sections_on or [rng.random() < 0.8 for _ in range(SECTIONS)]
    return Config(random_taps(rng), raw=(a_sets, b_sets, on))


# Tests

async def random_body(bench, configs=6, cycles=1400):
    rng = bench.rng
    for index in range(configs):
        config = Config(random_taps(rng, wide=index == configs - 1), random_sections(rng))
        bench.offset = rng.randint(-3000, 3000)
        bench.queue_flat(3, bench.level)
        await bench.run(LEAD + 2)
        bench.set_config(config)
        await bench.run(1)
        bench.queue_levels(cycles // 2, 12000)
        bench.queue_levels(cycles // 4, 9000, runs=(1, 6))
        bench.queue_levels(cycles // 4, 9000, runs=(30, 200))
        await bench.run(cycles + LEAD)


@cocotb.test(**watchdog(12000))
async def random_coefficients_and_pulses(dut):
    """Random taps, poles and gains, random pulse streams with steps at every position."""
    async with started(dut, 1) as bench:
        await random_body(bench)
        RANDOM_WORDS["gated"] = bench.words


@cocotb.test(**watchdog(106000))
async def longest_time_constant_settles(dut):
    """One section at the pole limit after a full-scale step settles within 2N + 12 cycles."""
    async with started(dut, 2) as bench:
        bench.offset = 0
        bench.queue_flat(8, -32768)
        await bench.run(8)
        config = Config(IDENTITY, [(LONGEST, (-600) & 0xFFFF), (0, 0), (0, 0), (0, 0)])
        bench.set_config(config)
        await bench.run(LEAD + 4)
        bench.queue_flat(2, -32768)
        bench.upcoming.append([-32768, 32767, 32767, 32767])
        bench.queue_flat(1, 32767)
        bound = config.model().settle_bound()
        settled = await bench.run_until_settled(bound + 40)
        await bench.run(20)
        assert settled, "the model did not settle"
        rises = [rise for rise in bench.settled_rises if rise[0] is not None]
        assert rises, "settled never rose after the step"
        last_change, rise = rises[-1]
        dut._log.info("settled %d cycles after the last changed word, bound %d", rise - last_change, bound)
        if rise - last_change > bound:
            bench.error("settle took %d cycles, bound %d", rise - last_change, bound)


@cocotb.test(**watchdog(9000))
async def each_section_off(dut):
    """Each section off alone, from its gain and with raw B left nonzero."""
    async with started(dut, 3) as bench:
        rng = bench.rng
        for k in range(SECTIONS):
            sections = random_sections(rng)
            sections[k] = (sections[k][0], 0)
            await bench.play_levels(Config(random_taps(rng), sections), 400, 10000)
            on = [True] * SECTIONS
            on[k] = False
            await bench.play_levels(raw_config(rng, on), 400, 1500)


@cocotb.test(**watchdog(6000))
async def output_saturation(dut):
    """Wide taps and large gains clamp the output, and a clamped x sets SAT on its own."""
    async with started(dut, 4) as bench:
        rng = bench.rng
        for index in range(4):
            taps = random_taps(rng, wide=True) if index % 2 else [0x7FFF] + [0] * 7
            sections = [(pole_for(rng.uniform(2, 200)), rng.choice([0x7FFF, 0x8000])) for _ in range(SECTIONS)]
            bench.offset = rng.choice([-20000, 0, 20000])
            await bench.run(LEAD + 1)
            await bench.play_levels(Config(taps, sections), 700, 32768)


@cocotb.test(**watchdog(8000))
async def raw_coefficients(dut):
    """A and B that no single pole gives, every section on."""
    async with started(dut, 5) as bench:
        for _ in range(5):
            await bench.play_levels(raw_config(bench.rng, [True] * SECTIONS), 1200, 1500)


@cocotb.test(**watchdog(8000))
async def disabled_path(dut):
    """Disabled, the word is the live offset plus w, and disabling in a tail drops the filter at once."""
    async with started(dut, 6) as bench:
        rng = bench.rng
        for _ in range(300):
            bench.offset = rng.randint(-32768, 32767) if rng.random() < 0.3 else bench.offset
            bench.queue_levels(4, 32768)
            await bench.run(4)
        bench.offset = 0
        bench.queue_flat(LEAD + 1, 0)
        await bench.run(LEAD + 1)
        for _ in range(4):
            await bench.play_levels(Config(random_taps(rng), random_sections(rng)), 150, 12000)
            bench.enable = 0
            for _ in range(100):
                bench.offset = rng.randint(-20000, 20000) if rng.random() < 0.1 else bench.offset
                await bench.run(1)

            # Words in flight at a load are equal, as on a drained channel
            await bench.run(LEAD + 1)


@cocotb.test(**watchdog(8000))
async def load_mid_stream_and_at_rest(dut):
    """Loads with new settings inside a tail, at rest, and with a moved offset."""
    async with started(dut, 7) as bench:
        rng = bench.rng
        bench.set_config(Config(random_taps(rng), short_sections(rng)))
        await bench.run(1)
        for index in range(10):
            bench.queue_levels(200, 12000)
            await bench.run(200 + LEAD)
            if index % 3 == 2:
                assert await bench.run_until_settled(3000), "the model did not settle"
                await bench.run(3)
            # An offset moved ahead of the load is filtered as a step, and one moved with
            # the load reaches x five cycles later.
            if index % 4 == 1:
                bench.offset = rng.randint(-4000, 4000)
            bench.queue_flat(LEAD + 2, bench.level)
            await bench.run(LEAD + 1)
            if index % 4 == 3:
                bench.offset = rng.randint(-4000, 4000)
            sections = short_sections(rng) if index % 3 == 1 else bench.config.sections
            bench.set_config(Config(random_taps(rng), sections))
            await bench.run(12)


async def reset_in_tail(bench, block):
    rng = bench.rng
    config = Config(random_taps(rng), [(pole_for(rng.uniform(300, 3000)), rng.randint(-8000, 8000) & 0xFFFF)
                                        for _ in range(SECTIONS)])
    bench.offset = rng.randint(-5000, 5000)
    await bench.run(LEAD + 1)
    bench.set_config(config)
    await bench.run(1)
    for _ in range(4):
        bench.queue_levels(60, 12000)
        await bench.run(60)
        if block:
            bench.block = True
        else:
            bench.core = True
        await bench.run(1)
        bench.offset = 0 if block else rng.randint(-12000, 12000)
        await bench.run(rng.randint(1, 4))
        if not block:
            bench.offset = rng.randint(-12000, 12000)
        await bench.run(LEAD + 1 + rng.randint(0, 4))
        bench.block = False
        bench.core = False
        for _ in range(12):
            await bench.run(1)
        bench.queue_levels(60, 12000)
        await bench.run(60 + LEAD)


@cocotb.test(**watchdog(4000))
async def core_reset_in_tail(dut):
    """Core reset in a tail with the offset moving, and the words of the first cycles after it."""
    async with started(dut, 8) as bench:
        await reset_in_tail(bench, block=False)
        bench.enable = 0
        await reset_in_tail(bench, block=False)


@cocotb.test(**watchdog(4000))
async def block_reset_in_tail(dut):
    """Block reset in a tail clears the sections, so the bus leaves the reset at zero."""
    async with started(dut, 9) as bench:
        await reset_in_tail(bench, block=True)


@cocotb.test(**watchdog(12000))
async def test_mode_open(dut):
    """With test_mode high every gate is open and the words are those of the gated run."""
    async with started(dut, 1, test_mode=1) as bench:
        await random_body(bench)
        gated = RANDOM_WORDS.get("gated")
        if gated is None:
            dut._log.warning("random_coefficients_and_pulses did not run first, so the words are not compared "
                             "with a run with test_mode low")
        elif gated != bench.words:
            bench.error("words differ from the run with test_mode low")


# Input clamps at both rails

RAIL_OFFSET = 16000
NO_SECTIONS = [(0, 0)] * SECTIONS


def rail_configs(rng):
    """Taps and sections that carry a clamped x past either rail, or keep it inside."""
    fast = [pole_for(rng.uniform(4, 12)) for _ in range(SECTIONS)]
    return [
        Config([0x6000] + [0] * 7, NO_SECTIONS),
        Config([-0x6000] + [0] * 7, NO_SECTIONS),
        Config([0x7FFF, -0x3FFF] + [0] * 6, NO_SECTIONS),
        Config(IDENTITY, [(fast[0], 0x7FFF)] + NO_SECTIONS[1:]),
        Config(IDENTITY, [(pole, 0x8000) for pole in fast]),
        Config([0x2000] + [0] * 7, NO_SECTIONS),
        Config(random_taps(rng, wide=True), [(pole, rng.choice([0x7FFF, 0x8000])) for pole in fast]),
    ]


async def rail_bursts(bench):
    """For each rail and position, a step from well inside to past the rail and back, at that position."""
    rng = bench.rng
    for position in range(4):
        for rail in (1, -1):
            bench.offset = rail * RAIL_OFFSET
            inside = -rail * rng.randint(18000, 32000)
            beyond = rail * rng.randint(17000, 32000)
            bench.queue_flat(2, inside)
            bench.upcoming.append([inside] * position + [beyond] * (4 - position))
            bench.queue_flat(rng.randint(1, 4), beyond)
            bench.upcoming.append([beyond] * position + [inside] * (4 - position))
            bench.queue_flat(2, inside)
            await bench.run(len(bench.upcoming))


@cocotb.test(**watchdog(6000))
async def input_saturation_at_rails(dut):
    """x clamped at both rails at every position, with taps and sections that carry the sum past either rail."""
    async with started(dut, 10) as bench:
        rng = bench.rng
        for config in rail_configs(rng):
            bench.offset = RAIL_OFFSET
            bench.queue_flat(LEAD + 2, 0)
            await bench.run(LEAD + 2)
            bench.set_config(config)
            await bench.run(1)
            await rail_bursts(bench)

            # A load with a clamped x in flight
            bench.offset = RAIL_OFFSET
            bench.queue_flat(LEAD + 2, 32000)
            await bench.run(LEAD + 2)
            bench.set_config(config)
            await bench.run(LEAD + 2)
            bench.queue_levels(100, 32768)
            await bench.run(100 + LEAD)
        dut._log.info("clamped x by position, rail and output: %s", sorted(bench.rail_samples.items()))
        for position in range(4):
            for rail in ("high", "low"):
                for out in ("high", "low", "inside"):
                    assert bench.rail_samples.get((position, rail, out), 0) > 0, \
                        f"no x clamped {rail} at position {position} with the output {out}"
        assert bench.x_sat_only > 0, "SAT never came from a clamped x alone"
        assert bench.held_x_sat > 0, "no load held a clamped x"


# Settled values that clamp

def settled_raw(tap_sum, x):
    return (tap_sum * x + (1 << 13)) >> 14


def rail_edge(tap_sum, high):
    """(x whose settled value is the rail without a clamp, the next x on, which clamps)."""
    rail = 32767 if high else -32768
    step = 1 if (tap_sum > 0) == high else -1
    edge = max((x for x in range(-32768, 32768) if settled_raw(tap_sum, x) == rail), key=lambda x: step * x)
    assert settled_raw(tap_sum, edge + step) != rail
    return edge, edge + step


@cocotb.test(**watchdog(10000))
async def settled_value_clamps(dut):
    """sat16(round(D x)) clamped or on a rail, at an enabling load, in steady state and in a core reset."""
    async with started(dut, 11) as bench:
        rng = bench.rng
        cases = []
        for taps in ([0x7FFF, 0x4000] + [0] * 6, [-0x7FFF, -0x4000] + [0] * 6):
            for sign in (1, -1):
                cases.append((taps, sign * rng.randint(11500, 20000)))
        for high in (True, False):
            edge, beyond = rail_edge(0x4001, high)
            cases += [([0x4001] + [0] * 7, edge), ([0x4001] + [0] * 7, beyond)]
        for index, (taps, x) in enumerate(cases):
            config = Config(taps, [(pole_for(rng.uniform(10, 60)), rng.randint(-3000, 3000) & 0xFFFF)
                                   for _ in range(2)] + NO_SECTIONS[2:])

            # Disabled, then a load that enables the filter with x = O in flight
            bench.enable = 0
            bench.offset = x
            bench.queue_flat(LEAD + 2, 0)
            await bench.run(LEAD + 2)
            bench.set_config(config)
            await bench.run(16)

            # A core reset in a tail, with the offset moving inside it
            bench.queue_levels(30, 12000)
            await bench.run(30)
            bench.core = True
            await bench.run(3)
            bench.offset = -x if index % 2 else x
            await bench.run(LEAD + 2)
            bench.core = False
            await bench.run(16)
            bench.offset = x
            assert await bench.run_until_settled(2000), "the model did not settle"
            await bench.run(8)
        dut._log.info("settled words by phase and rail: %s", sorted(bench.settled_words.items()))
        for phase in ("load", "steady", "reset"):
            for rail in ("high", "low", "edge"):
                assert bench.settled_words.get((phase, rail), 0) > 0, f"no settled word {rail} at {phase}"
