"""Flux unit test: every DAC word and event against the DSP model, gated and free-running."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from rqc_model import dsp

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 200

CHANNELS = 16
SEL_BASE = 64
LANE_LEAD = 8
MIN_GAP = 4
CLOCK_NS = 2.78


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


class Bench:
    """Drives both flux instances cycle by cycle and checks them against one model per channel."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.envelopes = [[self.rng.randint(-32768, 32767) for _ in range(dsp.ENV_SAMPLES)]
                          for _ in range(CHANNELS)]
        self.scale = [self.rng.randint(0, 65535) for _ in range(CHANNELS)]
        self.offset = [self.rng.randint(0, 65535) for _ in range(CHANNELS)]
        self.scale_set = list(self.scale)
        self.models = [dsp.FluxChannel(self.envelopes[c], self.scale[c], 0)
                       for c in range(CHANNELS)]
        self.model_offset = [0] * CHANNELS
        self.errors = 0
        self.checked = 0
        self.cycle = 0
        self.cut_expect = {}
        self.rdata_expect = {}
        self.last_start = [-100] * CHANNELS
        self.compare_gated = True
        self.check_cuts = True
        self.cut_history = {}
        self.cut_cycles_checked = 0
        self.cuts_expected = 0
        self.host_gate = {}
        self.presented = {}

    def error(self, text, *args):
        self.errors += 1
        if self.errors <= 12:
            self.dut._log.error("cycle %d: " + text, self.cycle, *args)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.idle_inputs()
        dut.flux_scale.value = pack(self.scale, 16)
        dut.flux_offset.value = 0
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1

        # Offsets arrive as a commit does, with every gate open
        await self.step(offset=self.offset, gate=(1 << CHANNELS) - 1)
        await self.load_envelopes()

    def idle_inputs(self):
        dut = self.dut
        for name in ["flux_pulse_valid", "flux_pulse_pos", "flux_pulse_start", "flux_pulse_len",
                     "flux_pulse_amp", "flux_pulse_flat", "lmem_req", "lmem_we", "lmem_sel",
                     "lmem_addr", "lmem_wdata", "gate_en"]:
            getattr(dut, name).value = 0

    async def load_envelopes(self):
        for channel in range(CHANNELS):
            for address, word in enumerate(dsp.flux_words(self.envelopes[channel])):
                await self.step(host=("w", SEL_BASE + channel, address, word))

    async def step_with(self, pulses, model_pulses, **kwargs):
        await self.step(pulses=pulses, model_pulses=model_pulses, **kwargs)

    async def step(self, pulses=None, host=None, gate=0, offset=None, core_reset=False,
                   block_reset=False, model_pulses=None):
        """One cycle: present inputs, advance the models, compare the outputs."""
        pulses = pulses or {}
        if model_pulses is None:
            model_pulses = pulses
        await RisingEdge(self.dut.clk)
        self.present(pulses, host, gate, offset, core_reset, block_reset)
        expected, model_cuts = self.model_cycle(model_pulses, core_reset, block_reset)
        await ReadOnly()
        self.check(expected, model_cuts)
        self.cycle += 1

    def present(self, pulses, host, gate, offset, core_reset, block_reset):
        dut = self.dut
        valid = 0
        for channel in pulses:
            valid |= 1 << channel
        values = [pulses.get(c) for c in range(CHANNELS)]
        dut.flux_pulse_valid.value = valid
        dut.flux_pulse_pos.value = pack([e.pos if e else 0 for e in values], 2)
        dut.flux_pulse_start.value = pack([e.start if e else 0 for e in values], 11)
        dut.flux_pulse_len.value = pack([e.length if e else 0 for e in values], 12)
        dut.flux_pulse_amp.value = pack([e.amp if e else 0 for e in values], 16)
        dut.flux_pulse_flat.value = pack([e.flat if e else 0 for e in values], 12)
        # The power manager opens a channel for a host access and two cycles after
        if host:
            for ahead in range(3):
                self.host_gate[self.cycle + ahead] = (self.host_gate.get(self.cycle + ahead, 0)
                                                      | (1 << (host[1] - SEL_BASE)))
        dut.gate_en.value = gate | self.host_gate.pop(self.cycle, 0)
        dut.core_rst_n.value = 0 if (core_reset or block_reset) else 1
        dut.rst_n.value = 0 if block_reset else 1
        if host:
            kind, sel, address, word = host
            dut.lmem_req.value = 1
            dut.lmem_we.value = 1 if kind == "w" else 0
            dut.lmem_sel.value = sel
            dut.lmem_addr.value = address
            dut.lmem_wdata.value = word if kind == "w" else self.rng.getrandbits(128)
            if kind == "r":
                self.rdata_expect[self.cycle + 2] = word
        else:
            dut.lmem_req.value = 0
            dut.lmem_we.value = 0
        self.presented[self.cycle] = dict(pulses)
        if offset is not None:
            self.offset = list(offset)
            dut.flux_offset.value = pack(self.offset, 16)

    def model_cycle(self, model_pulses, core_reset, block_reset):
        """Expected words and cuts of this cycle, one model step per channel."""
        previous_offset = self.model_offset
        self.model_offset = list(self.offset)

        # Models see the offset one cycle late, because the DAC register takes
        # the offset of the cycle before it.
        expected = []
        model_cuts = []
        for channel, model in enumerate(self.models):
            if self.in_reset:
                model.reset()
                held = dsp.signed(previous_offset[channel], 16) if not self.in_block_reset else 0
                expected.append(([held] * 4, pack([held] * 4, 16), False, False))
                continue
            result = model.step(pulse=model_pulses.get(channel), offset=previous_offset[channel])
            expected.append(result)
            if result[3]:
                model_cuts.append(channel)
        self.in_reset = core_reset or block_reset
        self.in_block_reset = block_reset
        return expected, model_cuts

    in_reset = False
    in_block_reset = False
    sat_ports = ("free_sat_pulse",)

    def check(self, expected, model_cuts):
        dut = self.dut
        gated = int(dut.dac_flux_data.value)
        free = int(dut.free_dac_flux_data.value)
        sats = [int(getattr(dut, name).value) for name in self.sat_ports]
        for channel in range(CHANNELS):
            word = expected[channel][1]
            if field(free, channel, 64) != word:
                self.error("channel %d free %016x model %016x", channel, field(free, channel, 64), word)
                self.explain(channel)
            if self.compare_gated and field(gated, channel, 64) != word:
                self.error("channel %d gated %016x model %016x", channel, field(gated, channel, 64), word)
            want = int(expected[channel][2])
            for got in sats:
                if (got >> channel & 1) != want:
                    self.error("channel %d sat %d model %d", channel, got >> channel & 1, want)
        self.checked += 1
        # The unit reports a cut in the cycle after the event; the model knows
        # of it when the new pulse plays, seven cycles later.
        self.cut_history[self.cycle] = [(int(dut.cut_pulse.value), int(dut.cut_channel.value)),
                                        (int(dut.free_cut_pulse.value), int(dut.free_cut_channel.value))]
        past = self.cycle - (LANE_LEAD - 1)
        cuts = sorted(set(model_cuts + self.cut_expect.pop(past, [])))
        if self.check_cuts and past in self.cut_history:
            self.cut_cycles_checked += 1
            self.cuts_expected += int(bool(cuts))
            for got_pulse, got_channel in self.cut_history.pop(past):
                if got_pulse != int(bool(cuts)):
                    self.error("cut_pulse %d at %d expected %d", got_pulse, past, int(bool(cuts)))
                elif cuts and got_channel != cuts[0]:
                    self.error("cut_channel %d at %d expected %d", got_channel, past, cuts[0])
        want = self.rdata_expect.pop(self.cycle, 0)
        for name in ("lmem_rdata", "free_lmem_rdata"):
            got = int(getattr(dut, name).value)
            if got != want:
                self.error("%s %032x expected %032x", name, got, want)

    def explain(self, channel):
        if self.errors <= 4:
            for cycle in range(self.cycle - 40, self.cycle - LANE_LEAD + 1):
                event = self.presented.get(cycle, {}).get(channel)
                if event:
                    self.dut._log.error("  channel %d event in %d: %s", channel, cycle, event)

    def random_pulse(self, channel, short=False):
        length = self.rng.choice([1, 2, 3, 5, 7, 9, 12, 17]) if short else self.rng.randint(1, 120)
        flat = self.rng.choice([0, 0, 0, self.rng.randint(1, 40)])
        return dsp.PulseEvent(self.rng.randint(0, 3), self.rng.randint(0, 2047), length,
                              self.rng.randint(0, 65535), flat)

    def schedule(self, cycles, rate, short=False, gap=MIN_GAP):
        plan = [dict() for _ in range(cycles + 1)]
        last = [-100] * CHANNELS
        for cycle in range(cycles - LANE_LEAD * 4):
            for channel in range(CHANNELS):
                if cycle - last[channel] >= gap and self.rng.random() < rate:
                    plan[cycle][channel] = self.random_pulse(channel, short)
                    last[channel] = cycle
        return plan

    async def play(self, plan, gate_extra=0.0):
        for cycle in range(len(plan) - 1):
            wake = 0
            for channel in list(plan[cycle]) + list(plan[cycle + 1]):
                wake |= 1 << channel
            for channel in range(CHANNELS):
                if self.rng.random() < gate_extra:
                    wake |= 1 << channel
            await self.step(pulses=plan[cycle], gate=wake)

    async def settle(self, cycles=24):
        for _ in range(cycles):
            await self.step()

    def finish(self):
        self.dut._log.info("%d cycles checked, cuts compared in %d cycles (%d with a cut), %d errors",
                           self.checked, self.cut_cycles_checked, self.cuts_expected, self.errors)
        assert self.checked > 0
        assert self.errors == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_pulses(dut):
    """Random pulses and flat tops on every channel, at least three cycles apart."""
    bench = Bench(dut, 1)
    await bench.start()
    await bench.play(bench.schedule(3000, 0.12), gate_extra=0.05)
    await bench.settle()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def dense_short_pulses(dut):
    """Short pulses at the minimum spacing, so most of them cut the one before."""
    bench = Bench(dut, 2)
    await bench.start()
    await bench.play(bench.schedule(3000, 0.6, short=True))
    await bench.settle()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def offset_commit_moves_held_output(dut):
    """A new offset with the gate open moves the held output of an idle channel."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.play(bench.schedule(200, 0.1))
    await bench.settle()
    for _ in range(4):
        offset = [bench.rng.randint(0, 65535) for _ in range(CHANNELS)]
        await bench.step(offset=offset, gate=(1 << CHANNELS) - 1)
        await bench.step(gate=(1 << CHANNELS) - 1)
        await bench.settle(8)
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def close_pulses_are_dropped(dut):
    """A pulse less than MIN_GAP cycles after the previous start on its channel plays nothing and reports a cut."""
    bench = Bench(dut, 4)
    await bench.start()
    for gap in range(1, MIN_GAP):
        for channel in range(CHANNELS):
            first = bench.random_pulse(channel)
            second = bench.random_pulse(channel)
            plan = [dict() for _ in range(gap + 30)]
            plan[0][channel] = first
            plan[gap][channel] = second
            model_plan = [dict(p) for p in plan]
            del model_plan[gap][channel]
            # the dropped pulse is reported in the cycle after it was presented
            bench.cut_expect.setdefault(bench.cycle + gap + 1, []).append(channel)
            for cycle in range(len(plan)):
                wake = 0
                for c in list(plan[cycle]) + list(plan[cycle + 1] if cycle + 1 < len(plan) else {}):
                    wake |= 1 << c
                await bench.step_with(plan[cycle], model_plan[cycle], gate=wake)
    await bench.settle()
    bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def host_access_and_resets(dut):
    """Envelope reads in traffic gaps, core and block resets in mid-pulse, access right after each."""
    bench = Bench(dut, 5)
    await bench.start()
    for _ in range(3):
        await bench.play(bench.schedule(120, 0.3), gate_extra=0.1)
        await bench.step(core_reset=True, gate=0)
        for _ in range(3):
            await bench.step(core_reset=True)
        channel = bench.rng.randrange(CHANNELS)
        address = bench.rng.randrange(256)
        word = dsp.flux_words(bench.envelopes[channel])[address]
        await bench.step(host=("r", SEL_BASE + channel, address, word), core_reset=True,
                         gate=1 << channel)
        await bench.step(gate=1 << channel)
        pulse = bench.random_pulse(channel)
        await bench.step(pulses={channel: pulse}, gate=(1 << channel))
        await bench.step(host=None, gate=0)
        await bench.settle()
        for _ in range(20):
            channel = bench.rng.randrange(CHANNELS)
            address = bench.rng.randrange(256)
            word = dsp.flux_words(bench.envelopes[channel])[address]
            await bench.step(host=("r", SEL_BASE + channel, address, word), gate=1 << channel)
            await bench.step(gate=1 << channel)
            await bench.step(gate=1 << channel)
    await bench.play(bench.schedule(120, 0.3))
    await bench.step(block_reset=True, offset=[0] * CHANNELS)
    await bench.step(block_reset=True)
    for model in bench.models:
        model.reset()
    channel = bench.rng.randrange(CHANNELS)
    address = bench.rng.randrange(256)
    word = dsp.flux_words(bench.envelopes[channel])[address]
    await bench.step(host=("r", SEL_BASE + channel, address, word), gate=1 << channel)
    await bench.step(gate=1 << channel)
    await bench.step(gate=1 << channel)
    await bench.settle()
    assert bench.cuts_expected > 0, "no pulse was cut, so the cut check saw nothing"
    bench.finish()
