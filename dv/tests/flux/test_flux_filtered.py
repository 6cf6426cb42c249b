"""Flux unit tests with the predistortion filter on some channels: bus words, loading, resets and settling."""

import math
from collections import deque

import cocotb

from rqc_model import dsp
from rqc_model import filter as flux_filter
from test_flux import CHANNELS, LANE_LEAD, MIN_GAP, SEL_BASE, Bench, field, pack

WATCHDOG_US = 300
TAPS = 8
SECTIONS = 4
IDENTITY = (0x4000,) + (0,) * 7
ALL_CHANNELS = (1 << CHANNELS) - 1
DISABLED = (0, IDENTITY, ((0, 0),) * SECTIONS)
# Offset of the word x of DAC cycle C: the one active in C - 1 with the filter
# disabled and in C - 5 with it enabled.
DISABLED_OFFSET_AGE = 1
ENABLED_OFFSET_AGE = 5
# filter_settling is the filter's flag for the DAC word of the cycle before.
SETTLING_LAG = 1


def pole_for(tau_samples):
    return min(round(math.exp(-1.0 / tau_samples) * (1 << 24)), (1 << 24) - 1)


def settled_output(flux, x):
    """sat16((D x + 2^13) >>> 14) and whether it clamps."""
    value, clamped = dsp.saturate((flux.tap_sum * x + (1 << 13)) >> 14, dsp.DAC_W)
    assert value == flux.settled_value(x)
    return value, clamped


class FilteredBench(Bench):
    """The release 1.0 flux bench with the filter settings, the filter model and the settling checks."""

    sat_ports = ("free_sat_pulse", "sat_pulse")

    def __init__(self, dut, seed, scale=None):
        super().__init__(dut, seed)
        if scale is not None:
            self.scale = [scale] * CHANNELS
            for model in self.models:
                model.scale = scale
        self.settings = [DISABLED] * CHANNELS
        self.filters = [None] * CHANNELS
        self.bus_enabled = [False] * CHANNELS
        self.load_now = 0
        self.load_next = 0
        self.cycle_load = 0
        self.cycle_drive = False
        self.settled_now = [True] * CHANNELS
        self.offset_log = deque([[0] * CHANNELS] * (ENABLED_OFFSET_AGE + 1), maxlen=ENABLED_OFFSET_AGE + 1)
        self.last_x = [None] * CHANNELS
        self.last_change = [0] * CHANNELS
        self.settled_log = deque([[True] * CHANNELS] * (SETTLING_LAG + 1), maxlen=SETTLING_LAG + 1)
        self.settling_free_from = 0
        self.bounds_checked = 0
        self.settling_cycles = 0
        self.words_filtered = 0
        self.error_kinds = {}
        self.settled_words = {}
        self.expect_idle = False
        self.accesses = 0
        self.accesses_settling = 0
        self.written_words = []

    def random_setting(self, max_tau=300.0, strong=False):
        rng = self.rng
        if rng.random() < 0.3:
            stages = [(rng.uniform(-0.05, 0.05), rng.uniform(5.0, max_tau / 1.44))
                      for _ in range(rng.randint(1, 3))]
            try:
                taps, sections = flux_filter.coefficients_from_line(stages)
                return (1, tuple(taps), tuple(sections))
            except ValueError:
                pass
        taps = [0x4000 + rng.randint(-0x800, 0x800)] + [rng.choice([0, rng.randint(-0x600, 0x600)])
                                                         for _ in range(TAPS - 1)]
        sections = []
        for _ in range(SECTIONS):
            pole = pole_for(rng.uniform(1.5, max_tau))
            if rng.random() < 0.25:
                sections.append((pole, 0))
            else:
                limit = 20000 if strong else 3000
                sections.append((pole, rng.randint(-limit, limit) & 0xFFFF))
        return (1, tuple(tap & 0xFFFF for tap in taps), tuple(sections))

    def idle_inputs(self):
        super().idle_inputs()
        self.drive_settings()
        self.dut.filter_load.value = 0

    def error(self, text, *args):
        kind = text.split()[0] if not text.startswith("channel") else text.split()[2]
        self.error_kinds[kind] = self.error_kinds.get(kind, 0) + 1
        self.errors += 1
        if self.error_kinds[kind] <= 6:
            self.dut._log.error("cycle %d: " + text, self.cycle, *args)

    def drive_settings(self):
        enable = taps = on = coef_a = coef_b = 0
        for channel, (enabled, channel_taps, sections) in enumerate(self.settings):
            enable |= (enabled & 1) << channel
            for index, tap in enumerate(channel_taps):
                taps |= (tap & 0xFFFF) << ((channel * TAPS + index) * 16)
            for section, (pole, gain) in enumerate(sections):
                a, b = flux_filter.derive(pole, gain)
                slot = channel * SECTIONS + section
                on |= int(dsp.signed(gain, 16) != 0) << slot
                for m in range(8):
                    coef_a |= a[m] << ((slot * 8 + m) * 32)
                for m in range(4):
                    coef_b |= (b[m] & ((1 << 25) - 1)) << ((slot * 4 + m) * 25)
        dut = self.dut
        dut.filter_enable.value = enable
        dut.filter_taps.value = taps
        dut.filter_on.value = on
        dut.filter_coef_a.value = coef_a
        dut.filter_coef_b.value = coef_b

    async def commit_filters(self, settings, offset=None, gate_cycles=8):
        """Settings and offset as a commit makes them active in S + 2, with filter_load for the changed channels."""
        load = 0
        for channel, setting in settings.items():
            self.settings[channel] = setting
            load |= 1 << channel
        await self.step(offset=offset, gate=ALL_CHANNELS, load=load, drive=True)
        for _ in range(gate_cycles):
            await self.step(gate=ALL_CHANNELS)

    async def step(self, *args, load=0, drive=False, **kwargs):
        """One cycle, with filter_load for the channels in load and new settings on the bus with drive."""
        self.cycle_load = load
        self.cycle_drive = drive
        await super().step(*args, **kwargs)

    def present(self, *args):
        super().present(*args)
        self.dut.filter_load.value = self.cycle_load
        if self.cycle_drive:
            self.drive_settings()

    def model_cycle(self, model_pulses, core_reset, block_reset):
        """Bus of this cycle from the inputs of the cycles before."""
        expected = []
        model_cuts = []
        for channel, model in enumerate(self.models):
            enabled = self.bus_enabled[channel]
            if self.in_reset:
                model.reset()
                if not (core_reset or block_reset):
                    # The first cycle out of reset already takes an event
                    model.step(pulse=model_pulses.get(channel), offset=self.offset_log[-1][channel])
                self.filters[channel] = None
                held = 0 if self.in_block_reset else dsp.signed(self.offset_log[-1][channel], 16)
                clamped = False
                if enabled and not self.in_block_reset:
                    flux = self.make_filter(channel, held)
                    held, clamped = settled_output(flux, held)
                    self.count_clamp("reset", clamped, held)
                expected.append(([held] * 4, pack([held] * 4, 16), clamped, False))
                self.last_x[channel] = None
                continue
            age = ENABLED_OFFSET_AGE if enabled else DISABLED_OFFSET_AGE
            samples, word, sat, cut = model.step(pulse=model_pulses.get(channel),
                                                 offset=self.offset_log[-age][channel])
            if samples != self.last_x[channel]:
                self.last_change[channel] = self.cycle
            self.last_x[channel] = samples
            if enabled:
                loaded = bool(self.load_now >> channel & 1)
                if loaded or self.filters[channel] is None:
                    self.make_filter(channel, samples[0])
                outputs, clamped = self.filters[channel].step(samples)
                if loaded:
                    self.count_clamp("load", clamped, outputs[0])
                elif self.filters[channel].settled:
                    self.count_clamp("steady", clamped, outputs[0])
                word = pack(outputs, 16)
                sat = sat or clamped
                samples = outputs
                self.words_filtered += 1
            else:
                self.filters[channel] = None
            expected.append((samples, word, sat, cut))
            if cut:
                model_cuts.append(channel)
        self.settled_now = [flux is None or flux.settled for flux in self.filters]
        if self.in_reset:
            self.settling_free_from = self.cycle + SETTLING_LAG + 1

        # Inputs of this cycle for the next one
        self.in_reset = core_reset or block_reset
        self.in_block_reset = block_reset
        self.offset_log.append(list(self.offset))
        self.bus_enabled = [bool(setting[0]) for setting in self.settings]
        self.load_now = self.cycle_load
        return expected, model_cuts

    def check(self, expected, model_cuts):
        super().check(expected, model_cuts)
        self.check_settling(self.settled_now)
        if self.expect_idle:
            for name in ("busy", "free_busy"):
                value = int(getattr(self.dut, name).value)
                if value:
                    self.error("busy %s %04x with no pulse in the path", name, value)

    def envelope_word(self, channel, address):
        return pack(self.envelopes[channel][8 * address:8 * address + 8], 16)

    def count_access(self, channel):
        self.accesses += 1
        if not self.settled_now[channel]:
            self.accesses_settling += 1

    async def host_write(self, channel, address, samples, **kwargs):
        """Write one RAM word of eight samples, the model's envelope with it."""
        self.count_access(channel)
        self.written_words.append((channel, address))
        for index, value in enumerate(samples):
            self.envelopes[channel][8 * address + index] = value
            self.models[channel].envelope[8 * address + index] = value
        await self.step(host=("w", SEL_BASE + channel, address, self.envelope_word(channel, address)), **kwargs)

    async def host_read(self, channel, address, **kwargs):
        """Read one RAM word, expected two cycles on as the envelope holds it now."""
        self.count_access(channel)
        await self.step(host=("r", SEL_BASE + channel, address, self.envelope_word(channel, address)), **kwargs)

    async def write_sample(self, channel, index, value):
        """Change one envelope sample and write its RAM word."""
        self.envelopes[channel][index] = value
        self.models[channel].envelope[index] = value
        address = index // 8
        word = dsp.flux_words(self.envelopes[channel])[address]
        await self.step(host=("w", SEL_BASE + channel, address, word))

    def count_clamp(self, phase, clamped, value):
        """Count a settled word of the model by phase and by the rail it clamps to, or as not clamped."""
        rail = "none"
        if clamped:
            rail = "high" if value > 0 else "low"
        elif value in (-32768, 32767):
            rail = "edge"
        key = (phase, rail)
        self.settled_words[key] = self.settled_words.get(key, 0) + 1

    def make_filter(self, channel, x):
        _, taps, sections = self.settings[channel]
        flux = flux_filter.FluxFilter(list(taps), list(sections))
        flux.load(x)
        self.filters[channel] = flux
        return flux

    def check_settling(self, settled):
        """filter_settling against the model, the settle bound and busy."""
        dut = self.dut
        self.settled_log.append(settled)
        lagged = self.settled_log[-1 - SETTLING_LAG]
        ports = (("free", int(dut.free_filter_settling.value)), ("gated", int(dut.filter_settling.value)))
        for name, settling in ports:
            if self.cycle < self.settling_free_from:
                continue
            for channel in range(CHANNELS):
                got = settling >> channel & 1
                if got != int(not lagged[channel]):
                    self.error("%s filter_settling[%d] %d, model settled %s in DAC cycle %d",
                               name, channel, got, lagged[channel], self.cycle - SETTLING_LAG)
                flux = self.filters[channel]
                if got and flux is not None:
                    self.settling_cycles += 1
                    limit = self.last_change[channel] + flux.settle_bound() + SETTLING_LAG
                    self.bounds_checked += 1
                    if self.cycle > limit:
                        self.error("channel %d still settling %d cycles after its last change, bound %d",
                                   channel, self.cycle - self.last_change[channel], flux.settle_bound())

    async def settle_all(self, limit=20000):
        """Step until the model has every channel settled, then a few cycles more."""
        await self.settle(LANE_LEAD + 2)
        for _ in range(limit):
            await self.step()
            if all(flux is None or flux.settled for flux in self.filters):
                break
        else:
            raise AssertionError("model never settled")
        await self.settle(8)

    def finish(self):
        self.dut._log.info("%d cycles checked, %d filtered words, %d settling cycles, errors %s",
                           self.checked, self.words_filtered, self.settling_cycles, self.error_kinds)
        assert self.words_filtered > 0
        super().finish()


async def start_filtered(dut, seed, channels, max_tau=300.0, strong=False):
    bench = FilteredBench(dut, seed)
    await bench.start()
    settings = {channel: bench.random_setting(max_tau, strong) for channel in channels}
    await bench.commit_filters(settings)
    await bench.settle_all()
    return bench


def half_channels(bench):
    return [channel for channel in range(CHANNELS) if bench.rng.random() < 0.5] or [0]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def filtered_random_pulses(dut):
    """Random pulses and flat tops, about half the channels filtered, every word and settling flag checked."""
    bench = FilteredBench(dut, 21)
    await bench.start()
    enabled = half_channels(bench)
    await bench.commit_filters({channel: bench.random_setting() for channel in enabled})
    await bench.play(bench.schedule(2500, 0.1), gate_extra=0.05)
    await bench.settle_all()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def filtered_back_to_back(dut):
    """Short pulses at the four-cycle spacing and strong sections that clamp the output."""
    bench = FilteredBench(dut, 22)
    await bench.start()
    enabled = half_channels(bench)
    await bench.commit_filters({channel: bench.random_setting(strong=True) for channel in enabled})
    await bench.play(bench.schedule(2000, 0.6, short=True, gap=MIN_GAP))
    await bench.settle_all()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_filtered_sample_on_time(dut):
    """A pulse on a filtered channel first moves the bus at its own DAC cycle and position."""
    bench = FilteredBench(dut, 23, scale=0x7FFF)
    await bench.start()
    offset = [bench.rng.randint(-4000, 4000) & 0xFFFF for _ in range(CHANNELS)]
    await bench.step(offset=offset, gate=ALL_CHANNELS)
    await bench.settle(8)
    await bench.commit_filters({channel: bench.random_setting() for channel in range(CHANNELS)})
    await bench.settle_all()
    for position in range(4):
        pulses = {}
        for channel in range(CHANNELS):
            start = bench.rng.randrange(dsp.ENV_SAMPLES)
            await bench.write_sample(channel, start, bench.rng.choice([-30000, 30000]))
            pulses[channel] = dsp.PulseEvent(position, start, bench.rng.randint(1, 40), 0x7FFF, 0)
        await bench.settle(4)
        before = [bench.filters[channel].settled_value(bench.last_x[channel][0]) for channel in range(CHANNELS)]
        await bench.step(pulses=pulses, gate=ALL_CHANNELS)
        for _ in range(LANE_LEAD - 1):
            await bench.step(gate=ALL_CHANNELS)
            words = int(dut.free_dac_flux_data.value)
            for channel in range(CHANNELS):
                assert field(words, channel, 64) == pack([before[channel]] * 4, 16), \
                    f"channel {channel} moved before its pulse"
        await bench.step(gate=ALL_CHANNELS)
        words = int(dut.free_dac_flux_data.value)
        for channel in range(CHANNELS):
            samples = [dsp.signed(field(words, channel, 64) >> 16 * k, 16) for k in range(4)]
            assert samples[:position] == [before[channel]] * position, f"channel {channel} early at {position}"
            assert samples[position] != before[channel], f"channel {channel} missed position {position}"
        await bench.settle_all()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def offset_reaches_filter_five_cycles_on(dut):
    """Offset changes: x of DAC cycle C takes the offset of C - 5 through a filter and of C - 1 without one."""
    bench = FilteredBench(dut, 24)
    await bench.start()
    enabled = half_channels(bench)
    await bench.commit_filters({channel: bench.random_setting() for channel in enabled})
    await bench.settle_all()
    for _ in range(4):
        offset = [bench.rng.randint(-12000, 12000) & 0xFFFF for _ in range(CHANNELS)]
        await bench.step(offset=offset, gate=ALL_CHANNELS)
        for _ in range(8):
            await bench.step(gate=ALL_CHANNELS)
        await bench.play(bench.schedule(100, 0.1))
        await bench.settle_all()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def commits_load_filters(dut):
    """Commits that enable, change and disable filters load the settled value from the next cycle, offsets moving too."""
    bench = FilteredBench(dut, 25)
    await bench.start()
    offset = [bench.rng.randint(-10000, 10000) & 0xFFFF for _ in range(CHANNELS)]
    await bench.step(offset=offset, gate=ALL_CHANNELS)
    await bench.settle(8)
    for round_index in range(6):
        changes = {}
        for channel in bench.rng.sample(range(CHANNELS), 8):
            changes[channel] = DISABLED if bench.rng.random() < 0.3 else bench.random_setting()
        new_offset = None
        if round_index % 2:
            # Offsets move in the same commit, on loaded channels too
            new_offset = [bench.rng.randint(-10000, 10000) & 0xFFFF for _ in range(CHANNELS)]
        await bench.commit_filters(changes, offset=new_offset)
        await bench.play(bench.schedule(200, 0.1))
        await bench.settle_all()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def resets_in_mid_tail(dut):
    """Core reset while tails run shows the settled value of the offset; rst_n clears every filter."""
    bench = FilteredBench(dut, 26)
    await bench.start()
    offset = [bench.rng.randint(-10000, 10000) & 0xFFFF for _ in range(CHANNELS)]
    await bench.step(offset=offset, gate=ALL_CHANNELS)
    await bench.settle(8)
    await bench.commit_filters({channel: bench.random_setting(max_tau=600.0) for channel in half_channels(bench)})
    for _ in range(2):
        await bench.play(bench.schedule(150, 0.3))
        await bench.step(core_reset=True)
        for _ in range(4):
            await bench.step(core_reset=True)
        channel = bench.rng.randrange(CHANNELS)
        pulse = bench.random_pulse(channel)
        await bench.step(pulses={channel: pulse}, gate=1 << channel)
        await bench.play(bench.schedule(60, 0.2))
        await bench.settle_all()
    await bench.play(bench.schedule(120, 0.3))
    bench.settings = [DISABLED] * CHANNELS
    await bench.step(block_reset=True, offset=[0] * CHANNELS, drive=True)
    await bench.step(block_reset=True)
    for model in bench.models:
        model.reset()
    await bench.settle(16)
    assert bench.cuts_expected > 0, "no pulse was cut, so the cut check saw nothing"
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def long_tail_settles_in_bound(dut):
    """A 2 us section after a full-scale step settles within 2N + 12 cycles of its last change."""
    bench = FilteredBench(dut, 27, scale=0x7FFF)
    await bench.start()
    settings = {}
    for channel in range(4):
        taps = (0x4000,) + (0,) * 7
        sections = ((pole_for(2880.0), (-1500 - 1000 * channel) & 0xFFFF),) + ((0, 0),) * 3
        settings[channel] = (1, taps, sections)
    await bench.step(offset=[0] * CHANNELS, gate=ALL_CHANNELS)
    await bench.settle(8)
    await bench.commit_filters(settings)
    for channel in range(4):
        for index in range(64 * channel, 64 * channel + 8):
            await bench.write_sample(channel, index, 32767)
    pulses = {channel: dsp.PulseEvent(channel, 64 * channel, 8, 0xFFFF, 400 * (channel + 1)) for channel in range(4)}
    await bench.step(pulses=pulses, gate=0xF)
    await bench.settle_all(limit=12000)
    assert bench.bounds_checked > 4000, "the tails settled too soon to test the bound"
    bench.finish()


def tail_setting(rng):
    """Identity taps and one section of a few hundred samples, so a step leaves a tail of about a thousand cycles."""
    gain = rng.choice([-1, 1]) * rng.randint(2000, 6000)
    sections = ((pole_for(rng.uniform(300.0, 500.0)), gain & 0xFFFF),) + ((0, 0),) * (SECTIONS - 1)
    return (1, IDENTITY, sections)


async def envelope_traffic(bench, channels, count):
    """Writes and reads on the lane memory bus, never two writes in a row, as the host port sends them."""
    rng = bench.rng
    for _ in range(count):
        channel = rng.choice(channels) if rng.random() < 0.8 else rng.randrange(CHANNELS)
        address = rng.randrange(dsp.ENV_SAMPLES // 8)
        samples = [rng.randint(-32768, 32767) for _ in range(8)]
        kind = rng.randrange(4)
        if kind == 0:
            await bench.host_write(channel, address, samples)
            await bench.host_read(channel, address)
        elif kind == 1:
            # The read in the cycle before a write to its word returns the old word
            await bench.host_read(channel, address)
            await bench.host_write(channel, address, samples)
            await bench.step()
        elif kind == 2:
            for _ in range(rng.randint(2, 4)):
                await bench.host_read(rng.choice(channels), rng.randrange(dsp.ENV_SAMPLES // 8))
        else:
            await bench.host_write(channel, address, samples)
            await bench.step()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def envelope_access_while_settling(dut):
    """Envelope writes and reads while tails settle and no pulse is in the path, then pulses on the words written."""
    bench = FilteredBench(dut, 28, scale=0x7FFF)
    await bench.start()
    rng = bench.rng
    filtered = sorted(rng.sample(range(CHANNELS), 10))
    await bench.commit_filters({channel: tail_setting(rng) for channel in filtered})
    for round_index in range(3):
        # A short pulse on every filtered channel leaves a step for its tail
        plan = [dict() for _ in range(48)]
        for channel in filtered:
            plan[1][channel] = dsp.PulseEvent(rng.randrange(4), rng.randrange(dsp.ENV_SAMPLES),
                                              rng.randint(4, 24), 0xFFFF, 0)
        await bench.play(plan)
        bench.expect_idle = True
        await envelope_traffic(bench, filtered, 50)
        if round_index == 1:
            # Writes during a core reset, and reads in the first cycles after it
            channel = rng.choice(filtered)
            address = rng.randrange(dsp.ENV_SAMPLES // 8)
            await bench.step(core_reset=True)
            await bench.host_write(channel, address, [rng.randint(-32768, 32767) for _ in range(8)],
                                   core_reset=True)
            await bench.step(core_reset=True)
            await bench.host_write(filtered[0], 0, [rng.randint(-32768, 32767) for _ in range(8)],
                                   core_reset=True)
            await bench.host_read(channel, address)
            await bench.host_read(filtered[0], 0)
            await bench.settle(4)
        bench.expect_idle = False
    accessed = bench.accesses
    settling = bench.accesses_settling

    # Pulses that play words written above, through the filters where they are enabled
    written = sorted(set(bench.written_words))
    plan = [dict() for _ in range(MIN_GAP * len(written) + 48)]
    for index, (channel, address) in enumerate(written):
        plan[MIN_GAP * index][channel] = dsp.PulseEvent(rng.randrange(4), 8 * address, 8, 0xFFFF, 0)
    await bench.play(plan)
    await bench.settle_all()
    dut._log.info("%d envelope accesses, %d of them to a channel whose filter was settling", accessed, settling)
    assert settling >= 100, "too few accesses met a settling filter"
    bench.finish()


# Cycles that copy_busy keeps the flux lanes open after a commit
COMMIT_OPEN = 256
# Taps whose sum D is close to 3 and to -3, and one just over one
CLAMP_TAPS = ((0x7FFF, 0x4000) + (0,) * 6, ((-0x7FFF) & 0xFFFF, (-0x4000) & 0xFFFF) + (0,) * 6)
EDGE_TAPS = (0x4001,) + (0,) * 7


def settled_raw(tap_sum, x):
    return (tap_sum * x + (1 << 13)) >> 14


def rail_edge(tap_sum, high):
    """(x whose settled value is the rail without a clamp, the next x on, which clamps)."""
    rail = 32767 if high else -32768
    step = 1 if (tap_sum > 0) == high else -1
    edge = max((x for x in range(-32768, 32768) if settled_raw(tap_sum, x) == rail), key=lambda x: step * x)
    assert settled_raw(tap_sum, edge + step) != rail
    return edge, edge + step


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def settled_value_clamps(dut):
    """Settled values that clamp or sit on a rail: bus and SAT at an enabling commit, steady and in a core reset."""
    bench = FilteredBench(dut, 29)
    await bench.start()
    rng = bench.rng
    offset = [0] * CHANNELS
    settings = {}
    for channel in range(CHANNELS):
        sections = ((pole_for(rng.uniform(20.0, 200.0)), rng.randint(-3000, 3000) & 0xFFFF),) + ((0, 0),) * 3
        if channel < 12:
            taps = CLAMP_TAPS[channel % 2]
            offset[channel] = (1 if channel % 4 < 2 else -1) * rng.randint(11500, 20000)
        else:
            taps = EDGE_TAPS
            edge, beyond = rail_edge(sum(dsp.signed(tap, 16) for tap in taps), channel % 2 == 0)
            offset[channel] = beyond if channel >= 14 else edge
        settings[channel] = (1, taps, sections)
    # Offsets change only at commits, which keep every flux lane open for 256 cycles
    await bench.commit_filters({}, offset=[value & 0xFFFF for value in offset], gate_cycles=COMMIT_OPEN)
    await bench.commit_filters(settings, gate_cycles=COMMIT_OPEN)

    # Core reset in the tail of an offset step
    offset = [-value if channel < 12 else value for channel, value in enumerate(offset)]
    await bench.commit_filters({}, offset=[value & 0xFFFF for value in offset], gate_cycles=20)
    for _ in range(6):
        await bench.step(core_reset=True)
    await bench.settle(16)

    await bench.play(bench.schedule(200, 0.1))
    await bench.settle_all()

    # A commit that changes the taps of loaded channels
    await bench.commit_filters({channel: (1, CLAMP_TAPS[1 - channel % 2], settings[channel][2])
                                for channel in range(12)}, gate_cycles=COMMIT_OPEN)
    dut._log.info("settled words by phase and rail: %s", sorted(bench.settled_words.items()))
    for phase in ("load", "steady", "reset"):
        for rail in ("high", "low"):
            assert bench.settled_words.get((phase, rail), 0) > 0, f"no settled word clamped {rail} at {phase}"
    assert bench.settled_words.get(("load", "edge"), 0) > 0, "no settled word on the rail without a clamp"
    bench.finish()
