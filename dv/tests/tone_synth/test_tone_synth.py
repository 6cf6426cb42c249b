"""Tone-synthesis line against the fixed-point model and the double-precision references."""

import os
import pickle

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from rqc_model import dsp, reference

# Simulated-time watchdog per test, well above the longest passing run
WATCHDOG_US = 300

CLOCK_PS = 2780
LMEM_READ_DELAY = 2
RESET_CYCLES = 4
SAT_WINDOW = (-1, 2)
CUT_WINDOW = (-dsp.LANE_LEAD - 1, 4)
MAX_REPORTED = 12
SFDR_TARGET_DBC = 84.0
TWO_LSB = 2.0

PULSE_FIELDS = (
    ("tone_pulse_pos", 2, "pos"),
    ("tone_pulse_start", 11, "start"),
    ("tone_pulse_len", 12, "length"),
    ("tone_pulse_amp", 16, "amp"),
    ("tone_pulse_flat", 12, "flat"),
)


def pack(values, width):
    word = 0
    for n, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * n)
    return word


def unpack(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (width * n)) & mask for n in range(count)]


def dac_text(word):
    return " ".join(f"({i},{q})" for i, q in dsp.unpack_complex_word(word))


class ToneBench:
    """Drives both lines of the wrapper and checks them against one model every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.tones = len(dut.tone_pulse_valid)
        self.base = int(dut.TONE_BASE.value)
        self.rng = np.random.default_rng(seed)
        self.failures = []
        self.clear_announced = False
        self.model = None
        self.cycle = 0
        self.freq = [0] * self.tones
        self.amp = [0] * self.tones
        self.envelopes = [[(0, 0)] * dsp.ENV_SAMPLES for _ in range(self.tones)]
        self.random_gate = False
        self.gate_probability = 0.3
        self.gated_cycles = 0
        self.model_sat = []
        self.model_cuts = []
        self.seen = {"": {"sat": [], "cut": []}, "free_": {"sat": [], "cut": []}}
        self.lmem_expect = {}
        self.last_event_cycle = -100
        self.last_active_cycle = -100
        self.written = {}
        self.gate_needed = set()
        self.gate_off = False
        self.presented = []
        self.model_freq = None
        self.reload_freq = False

    def fail(self, text):
        self.failures.append(text)

    # Reset and memories

    async def start(self, freq, amp, envelopes):
        dut = self.dut
        self.freq = list(freq)
        self.amp = list(amp)
        self.envelopes = [list(e) for e in envelopes]
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        dut.sync_clear_next.value = 0
        dut.gate_en.value = 1
        self.idle_inputs()
        dut.tone_freq.value = pack(self.freq, 32)
        dut.tone_freq_load.value = 0
        dut.tone_amp.value = pack(self.amp, 16)
        dut.lmem_req.value = 0
        dut.lmem_we.value = 0
        dut.lmem_sel.value = 0
        dut.lmem_addr.value = 0
        dut.lmem_wdata.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for _ in range(RESET_CYCLES):
            await FallingEdge(dut.clk)
        # The line's frequency copy resets to zero, so the frequencies are
        # loaded as a commit would load them, in the last cycle of the core
        # reset. The accumulators then start from zero with them in cycle 0.
        dut.rst_n.value = 1
        dut.tone_freq_load.value = 1
        self.model = dsp.ToneLine(self.tones, self.envelopes, freq=self.freq, amp=self.amp)
        self.cycle = 0
        await self.load_envelopes()

    def idle_inputs(self):
        dut = self.dut
        dut.tone_pulse_valid.value = 0
        dut.tone_phase_valid.value = 0
        for name, width, _ in PULSE_FIELDS:
            getattr(dut, name).value = pack(self.rng.integers(0, 1 << width, self.tones), width)
        dut.tone_phase_inc.value = pack(self.rng.integers(0, 1 << 16, 4 * self.tones), 16)

    async def load_envelopes(self):
        """Write every envelope word of the line, then read a sample of them back."""
        ops = []
        for tone in range(self.tones):
            for word, value in enumerate(dsp.envelope_words(self.envelopes[tone])):
                sel = 2 * (self.base + tone) + (word & 1)
                ops.append((True, sel, word >> 1, value))
                self.written[(sel, word >> 1)] = value
        picks = self.rng.choice(len(ops), size=min(24, len(ops)), replace=False)
        for n in picks:
            _, sel, addr, _ = ops[n]
            ops.append((False, sel, addr, 0))
        foreign = 2 * ((self.base + self.tones) % 32) + 1
        ops.append((False, foreign, 7, 0))
        ops.append((False, 64, 5, 0))
        for op in ops:
            await self.step(lmem=op)
        await self.run({}, LMEM_READ_DELAY + 2)

    # One cycle

    async def step(self, pulses=None, phases=None, lmem=None, sync_clear=False, reset=False,
                   core_reset=False, clear_next=False):
        """Present the inputs of the current cycle and check its outputs.

        A block reset clears the line's frequency copy, and the model runs at
        zero frequency until the bench loads the frequencies again. As a
        commit would, the load waits for a cycle with nothing presented and
        nothing in the lane, because the phase path reads the frequency in
        the event cycle.
        """
        dut = self.dut
        await FallingEdge(dut.clk)
        pulses = pulses or {}
        phases = phases or {}
        freq_load = (self.reload_freq and not reset and not pulses and not phases
                     and self.cycle > self.last_event_cycle + dsp.LANE_LEAD + 1
                     and not self.model.playing_any)
        dut.rst_n.value = int(not reset)
        dut.core_rst_n.value = int(not (reset or core_reset))
        # The timeline shows the SYNC clear a cycle ahead, so a clear needs
        # clear_next in the step before it
        if sync_clear != self.clear_announced:
            self.fail(f"cycle {self.cycle}: SYNC clear without clear_next in the step before")
        self.clear_announced = clear_next
        dut.sync_clear_next.value = int(clear_next)
        dut.tone_freq_load.value = int(freq_load)
        self.drive_events(pulses, phases)
        self.drive_lmem(lmem)
        self.drive_gate()
        await ReadOnly()

        out = self.model.step(pulses=pulses, phases=phases, freq=self.model_freq,
                              sync_clear=sync_clear, reset=reset, core_reset=core_reset)
        self.model_freq = None
        if reset:
            self.model_freq = [0] * self.tones
            self.reload_freq = True
        elif freq_load:
            self.model_freq = list(self.freq)
            self.reload_freq = False
        self.presented.append((self.cycle, pulses, phases, sync_clear, int(dut.dac_data.value)))
        self.check_cycle(out)
        if pulses or phases:
            self.last_event_cycle = self.cycle
        if out.active:
            self.last_active_cycle = self.cycle
        if out.sat:
            self.model_sat.append(self.cycle)
        for tone in out.cuts:
            self.model_cuts.append((self.cycle, self.base + tone))
        self.cycle += 1

    def drive_events(self, pulses, phases):
        dut = self.dut
        if not pulses and not phases:
            dut.tone_pulse_valid.value = 0
            dut.tone_phase_valid.value = 0
            return
        valid = 0
        for name, width, attribute in PULSE_FIELDS:
            values = self.rng.integers(0, 1 << width, self.tones)
            for tone, event in pulses.items():
                values[tone] = getattr(event, attribute)
            getattr(dut, name).value = pack(values, width)
        for tone in pulses:
            valid |= 1 << tone
        dut.tone_pulse_valid.value = valid
        increments = self.rng.integers(0, 1 << 16, 4 * self.tones)
        phase_valid = 0
        for tone, values in phases.items():
            increments[4 * tone:4 * tone + 4] = values
            phase_valid |= 1 << tone
        dut.tone_phase_inc.value = pack(increments, 16)
        dut.tone_phase_valid.value = phase_valid

    def drive_lmem(self, op):
        dut = self.dut
        if op is None:
            dut.lmem_req.value = 0
            return
        write, sel, addr, value = op
        dut.lmem_req.value = 1
        dut.lmem_we.value = int(write)
        dut.lmem_sel.value = sel
        dut.lmem_addr.value = addr
        dut.lmem_wdata.value = value if write else int(self.rng.integers(0, 1 << 62))
        self.gate_needed.update(range(self.cycle, self.cycle + LMEM_READ_DELAY + 1))
        if not write:
            self.lmem_expect[self.cycle + LMEM_READ_DELAY] = self.written.get((sel, addr), 0)

    def drive_gate(self):
        """Random lane enable that keeps the wake rule: on in the cycle before an event and in its cycle."""
        on = (not self.random_gate or self.cycle in self.gate_needed
              or self.rng.random() < self.gate_probability)
        self.dut.gate_en.value = int(on)
        self.gate_off = not on

    # Checks

    def check_cycle(self, out):
        dut = self.dut
        for prefix in ("", "free_"):
            dac = int(getattr(dut, prefix + "dac_data").value)
            if dac != out.word:
                self.fail(f"cycle {self.cycle} {prefix or 'gated '}dac_data expected "
                          f"{dac_text(out.word)} seen {dac_text(dac)}")
            acc = unpack(int(getattr(dut, prefix + "acc_out").value), 32, self.tones)
            if acc != self.model.acc:
                self.fail(f"cycle {self.cycle} {prefix or 'gated '}acc_out expected "
                          f"{[hex(a) for a in self.model.acc]} seen {[hex(a) for a in acc]}")
            rdata = int(getattr(dut, prefix + "lmem_rdata").value)
            expected = self.lmem_expect.get(self.cycle, 0)
            if rdata != expected:
                self.fail(f"cycle {self.cycle} {prefix or 'gated '}lmem_rdata expected "
                          f"{expected:#x} seen {rdata:#x}")
            seen = self.seen[prefix]
            if int(getattr(dut, prefix + "sat_pulse").value):
                seen["sat"].append(self.cycle)
            if int(getattr(dut, prefix + "cut_pulse").value):
                seen["cut"].append((self.cycle, int(getattr(dut, prefix + "cut_tone").value)))
            busy = int(getattr(dut, prefix + "busy").value)
            if prefix == "" and self.gate_off and not busy:
                self.gated_cycles += 1
            if busy and self.cycle >= self.last_event_cycle + dsp.LANE_LEAD + 2 and \
                    self.cycle >= self.last_active_cycle + 2:
                self.fail(f"cycle {self.cycle} {prefix or 'gated '}busy still high, last event "
                          f"presented in {self.last_event_cycle}, last sample in {self.last_active_cycle}")

    def check_flags(self):
        for prefix, seen in self.seen.items():
            name = prefix or "gated "
            sat_seen = list(seen["sat"])
            for cycle in self.model_sat:
                match = [c for c in sat_seen if SAT_WINDOW[0] <= c - cycle <= SAT_WINDOW[1]]
                if match:
                    sat_seen.remove(match[0])
                else:
                    self.fail(f"{name}sat_pulse missing for the saturated DAC cycle {cycle}")
            for cycle in sat_seen:
                self.fail(f"{name}sat_pulse in cycle {cycle} without a saturated sample")
            # One cut_pulse names one tone, so cuts on several tones in one cycle expect one report.
            cut_seen = list(seen["cut"])
            cut_cycles = {}
            for cycle, tone in self.model_cuts:
                cut_cycles.setdefault(cycle, set()).add(tone)
            for cycle, tones in sorted(cut_cycles.items()):
                match = [c for c in cut_seen
                         if CUT_WINDOW[0] <= c[0] - cycle <= CUT_WINDOW[1] and c[1] in tones]
                if match:
                    cut_seen.remove(match[0])
                else:
                    self.fail(f"{name}cut_pulse missing for tones {sorted(tones)} cut at DAC cycle {cycle}")
            for cycle, tone in cut_seen:
                self.fail(f"{name}cut_pulse in cycle {cycle} (tone {tone}) without a cut")

    def finish(self, what):
        self.check_flags()
        if self.failures:
            self.dump(what)
            shown = "\n  ".join(self.failures[:MAX_REPORTED])
            more = len(self.failures) - MAX_REPORTED
            tail = f"\n  ... and {more} more" if more > 0 else ""
            raise AssertionError(f"{what}: {len(self.failures)} mismatches\n  {shown}{tail}")

    def dump(self, what):
        """Keep the stimulus and the seen DAC words of a failed test for replay on the model."""
        results = os.environ.get("COCOTB_RESULTS_FILE")
        if not results:
            return
        name = os.path.join(os.path.dirname(results), what.replace(" ", "_").replace("-", "_") + ".pkl")
        with open(name, "wb") as handle:
            pickle.dump({"tones": self.tones, "base": self.base, "freq": self.freq, "amp": self.amp,
                         "envelopes": self.envelopes, "presented": self.presented,
                         "model_cuts": self.model_cuts, "seen": self.seen}, handle)

    # Stimulus

    async def run(self, schedule, cycles):
        """schedule maps a cycle offset to (pulses, phases)."""
        start = self.cycle
        for offset in schedule:
            self.gate_needed.update((start + offset - 1, start + offset))
        for offset in range(cycles):
            pulses, phases = schedule.get(offset, ({}, {}))
            await self.step(pulses, phases)

    async def drain(self):
        """Step with no events until every pulse has ended and the pipeline is empty."""
        while self.model.playing_any or self.cycle < self.last_event_cycle + dsp.LANE_LEAD + 2:
            await self.step()

    def samples(self, first_cycle, count):
        """Samples seen at the gated line's DAC port from a cycle on."""
        words = [seen for _, _, _, _, seen in self.presented[first_cycle:]]
        flat = [s for word in words for s in dsp.unpack_complex_word(word)]
        return np.array([complex(i, q) for i, q in flat[:count]])

    def random_envelope(self, scale=32767):
        values = self.rng.integers(-scale, scale + 1, size=(dsp.ENV_SAMPLES, 2))
        return [(int(i), int(q)) for i, q in values]

    def random_pulse(self, amp_limit=65535, long_pulses=True):
        rng = self.rng
        roll = rng.random()
        if roll < 0.6:
            length = int(rng.integers(1, 40))
        elif roll < 0.9 or not long_pulses:
            length = int(rng.integers(40, 300))
        else:
            length = int(rng.choice([2047, 2048]))
        flat = 0
        if rng.random() < 0.3:
            flat = int(rng.integers(1, 60))
        elif long_pulses and rng.random() < 0.03:
            flat = int(rng.integers(1000, 4096))
        return dsp.PulseEvent(int(rng.integers(4)), int(rng.integers(dsp.ENV_SAMPLES)), length,
                              int(rng.integers(1, amp_limit + 1)), flat)

    def random_schedule(self, cycles, pulse_rate, phase_rate, amp_limit=65535, long_pulses=True,
                        spacing=1):
        """Random pulses and frame updates; spacing is the least number of cycles between pulses on a tone."""
        schedule = {}
        last_pulse = [-spacing] * self.tones
        for offset in range(cycles):
            pulses = {}
            phases = {}
            for tone in range(self.tones):
                if offset - last_pulse[tone] >= spacing and self.rng.random() < pulse_rate:
                    last_pulse[tone] = offset
                    pulses[tone] = self.random_pulse(amp_limit, long_pulses)
                    if self.rng.random() < 0.3:
                        increments = [0, 0, 0, 0]
                        increments[pulses[tone].pos] = int(self.rng.integers(1, 1 << 16))
                        phases[tone] = increments
                if self.rng.random() < phase_rate:
                    increments = phases.get(tone, [0, 0, 0, 0])
                    for k in self.rng.choice(4, size=int(self.rng.integers(1, 5)), replace=False):
                        increments[k] = int(self.rng.integers(0, 1 << 16))
                    phases[tone] = increments
            if pulses or phases:
                schedule[offset] = (pulses, phases)
        return schedule


def schedule_in_samples(schedule, first_cycle):
    """Pulses and phase updates of a schedule, in DAC samples from the DAC cycle first_cycle."""
    pulses = []
    updates = []
    for offset, (pulse_map, phase_map) in schedule.items():
        base = 4 * (offset + dsp.LANE_LEAD - first_cycle)
        for tone, p in pulse_map.items():
            pulses.append((tone, base + p.pos, p.start, p.length, p.amp, p.flat))
        for tone, increments in phase_map.items():
            updates += [(tone, base + k, inc) for k, inc in enumerate(increments) if inc]
    return pulses, updates


async def started_bench(dut, seed, amp_floor=1 << 15, envelope_scale=32767, tone_setup=None):
    bench = ToneBench(dut, seed)
    rng = bench.rng
    freq = [int(f) for f in rng.integers(0, 1 << 32, bench.tones)]
    amp = [int(a) for a in rng.integers(amp_floor, 1 << 16, bench.tones)]
    envelopes = [bench.random_envelope(envelope_scale) for _ in range(bench.tones)]
    if tone_setup:
        tone_setup(freq, amp, envelopes)
    await bench.start(freq, amp, envelopes)
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_pulses(dut):
    """Random pulses, frame updates and flat tops on every tone, bit-exact every cycle."""
    bench = await started_bench(dut, 11)
    schedule = bench.random_schedule(2500, pulse_rate=0.03, phase_rate=0.02)
    await bench.run(schedule, 2500 + 40)
    bench.finish("random pulses")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def frame_on_first_sample(dut):
    """A frame update at exactly the first sample of a pulse turns that sample."""
    bench = await started_bench(dut, 12)
    schedule = {}
    offset = 0
    for tone in range(bench.tones):
        for pos in range(4):
            pulse = dsp.PulseEvent(pos, int(bench.rng.integers(2048)), 9, 65535, 0)
            increments = [0, 0, 0, 0]
            increments[pos] = 0x4000 + 0x1111 * pos
            schedule[offset] = ({tone: pulse}, {tone: increments})
            after = [0, 0, 0, 0]
            after[(pos + 2) % 4] = 0x2000
            schedule[offset + 1] = ({}, {tone: after})
            offset += 6
    await bench.run(schedule, offset + 20)
    bench.finish("frame on first sample")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def back_to_back_trains(dut):
    """Trains of pulses whose lengths are not multiples of four, from every start offset."""
    bench = await started_bench(dut, 13)
    rng = bench.rng
    schedule = {}
    starts = {}
    horizon = 0
    for tone in range(bench.tones):
        time = 4 * 10 + tone % 4
        for first_pos in range(4):
            time = (time & ~3) + 4 * 3 + first_pos
            for _ in range(12):
                # Eight samples or more, the shortest back-to-back pulse the
                # pulse-spacing rule lets start in the cycle after another
                length = int(rng.choice([n for n in range(9, 48) if n % 4]))
                flat = int(rng.integers(1, 9)) if rng.random() < 0.25 else 0
                cycle = time // 4 - dsp.LANE_LEAD
                if starts.get((tone, cycle)):
                    time += 4
                    cycle = time // 4 - dsp.LANE_LEAD
                starts[(tone, cycle)] = True
                pulse = dsp.PulseEvent(time % 4, int(rng.integers(2048)), length,
                                       int(rng.integers(1 << 14, 1 << 16)), flat)
                schedule.setdefault(cycle, ({}, {}))[0][tone] = pulse
                time += length + flat
            horizon = max(horizon, time // 4)
    dr2 = horizon + 20
    schedule[dr2 - dsp.LANE_LEAD] = ({0: dsp.PulseEvent(1, 100, 29, 65535, 0)}, {})
    schedule[dr2 + 7 - dsp.LANE_LEAD] = ({0: dsp.PulseEvent(2, 300, 29, 65535, 0)}, {})
    await bench.run(schedule, dr2 + 40)
    if bench.model_cuts:
        bench.fail(f"the trains must not cut, the model cut {bench.model_cuts[:4]}")
    bench.finish("back-to-back trains")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cut_pulses(dut):
    """A new pulse cuts a playing one at its first sample and reports the tone."""
    bench = await started_bench(dut, 14)
    schedule = {}
    offset = 0
    for tone in range(bench.tones):
        for pos in range(4):
            schedule[offset] = ({tone: dsp.PulseEvent(1, 0, 100, 60000, 0)}, {})
            cut_at = offset + 3 + pos
            schedule[cut_at] = ({tone: dsp.PulseEvent(pos, 700, 13, 50000, 3)}, {})
            offset = cut_at + 12
    schedule[offset] = ({0: dsp.PulseEvent(0, 0, 10, 40000, 0)}, {})
    schedule[offset + 2] = ({0: dsp.PulseEvent(1, 0, 10, 40000, 0)}, {})
    await bench.run(schedule, offset + 30)
    expected_cuts = 4 * bench.tones + 1
    if len(bench.model_cuts) != expected_cuts:
        bench.fail(f"the model reports {len(bench.model_cuts)} cuts, the stimulus makes {expected_cuts}")
    bench.finish("cut pulses")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def pulses_in_consecutive_cycles(dut):
    """Pulses on one tone presented in consecutive cycles, back to back and cutting."""
    bench = await started_bench(dut, 18)
    schedule = {}
    offset = 0
    for tone in range(bench.tones):
        schedule[offset] = ({tone: dsp.PulseEvent(2, 0, 2, 65535, 0)}, {})
        schedule[offset + 1] = ({tone: dsp.PulseEvent(0, 100, 8, 65535, 0)}, {})
        schedule[offset + 8] = ({tone: dsp.PulseEvent(0, 200, 40, 65535, 0)}, {})
        schedule[offset + 9] = ({tone: dsp.PulseEvent(2, 300, 7, 65535, 0)}, {})
        offset += 20
    await bench.run(schedule, offset + 20)
    bench.finish("pulses in consecutive cycles")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def two_lsb_of_double(dut):
    """Every sample with all tones playing is within 2 LSB of the double-precision sum."""
    bench = await started_bench(dut, 15, envelope_scale=23170)
    cycles = 1500
    # Two cycles between pulses on a tone, so no pulse is dropped by the
    # spacing rule and the double sum plays the same pulses
    schedule = bench.random_schedule(cycles, pulse_rate=0.08, phase_rate=0.05,
                                     amp_limit=65535 // bench.tones, long_pulses=False, spacing=2)
    first = bench.cycle
    await bench.run(schedule, cycles + 40)
    got = bench.samples(first, 4 * (cycles + 40))
    pulses, updates = schedule_in_samples(schedule, 0)
    acc0 = [(4 * f * first) & dsp.MASK32 for f in bench.freq]
    ideal = reference.ideal_line(len(got), bench.envelopes, bench.freq, bench.amp, pulses, updates,
                                 acc0=acc0)
    error = np.maximum(np.abs(got.real - ideal.real), np.abs(got.imag - ideal.imag))
    worst = int(np.argmax(error))
    dut._log.info("%d tones: worst error %.3f LSB at sample %d, %d samples playing",
                  bench.tones, error[worst], worst, np.count_nonzero(np.abs(ideal) > 0))
    if bench.model_sat:
        bench.fail(f"the stimulus saturated in cycles {bench.model_sat[:4]}")
    if np.count_nonzero(np.abs(ideal) > 0) < len(got) // 2:
        bench.fail("fewer than half of the samples play")
    if error[worst] > TWO_LSB:
        bench.fail(f"sample {worst} (cycle {first + worst // 4}) expected {ideal[worst]:.3f} "
                   f"seen {got[worst]} error {error[worst]:.3f} LSB")
    bench.finish("2 LSB of the double sum")


async def check_sfdr(dut, seed, frequency, window):
    tone = seed % len(dut.tone_pulse_valid)

    def setup(freq, amp, envelopes):
        freq[tone] = frequency
        amp[tone] = 65535
        envelopes[tone][0:4] = [(32767, 0)] * 4

    bench = await started_bench(dut, seed, tone_setup=setup)
    pulse_a = dsp.PulseEvent(0, 0, 2, 65535, 4094)
    pulse_b = dsp.PulseEvent(0, 2, 2, 65535, 4094)
    schedule = {0: ({tone: pulse_a}, {tone: [0x1235, 0, 0, 0]}), 1024: ({tone: pulse_b}, {})}
    first = bench.cycle + dsp.LANE_LEAD
    await bench.run(schedule, 2048 + 20)
    samples = bench.samples(first, reference.FFT_POINTS)
    sfdr, peak = reference.sfdr_dbc(samples, window=window, carrier_halfwidth=20 if window else 0)
    dut._log.info("tone %d at %#x: SFDR %.1f dBc, peak bin %d", tone, frequency, sfdr, peak)
    if sfdr < SFDR_TARGET_DBC:
        bench.fail(f"tone {tone} at {frequency:#x}: SFDR {sfdr:.1f} dBc below {SFDR_TARGET_DBC}")
    bench.finish("SFDR")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sfdr_on_bin(dut):
    """A full-scale tone on FFT bin 1001 has at least 84 dBc SFDR over 8,192 samples."""
    await check_sfdr(dut, 16, 1001 << 19, None)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def sfdr_between_bins(dut):
    """A full-scale tone between bins, Kaiser-windowed, has at least 84 dBc SFDR."""
    await check_sfdr(dut, 19, 0x2DEF_D3F5, "kaiser")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def gated_clock(dut):
    """A randomly gated lane gives the same samples, frames and accumulators as a free one."""
    bench = await started_bench(dut, 17)
    bench.random_gate = True
    cycles = 3000
    schedule = bench.random_schedule(cycles, pulse_rate=0.004, phase_rate=0.004, long_pulses=False)
    await bench.run(schedule, cycles)
    await bench.drain()
    await bench.step(clear_next=True)
    await bench.step(sync_clear=True)
    schedule = bench.random_schedule(400, pulse_rate=0.01, phase_rate=0.01, long_pulses=False)
    await bench.run(schedule, 440)
    if bench.gated_cycles < cycles // 5:
        bench.fail(f"the lane clock was off in only {bench.gated_cycles} cycles")
    dut._log.info("lane clock off in %d of %d cycles", bench.gated_cycles, bench.cycle)
    bench.finish("gated clock")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def resets_mid_traffic(dut):
    """Core and block resets while pulses play, then an event in the first cycle after each."""
    bench = await started_bench(dut, 20)
    for kind in ("core_reset", "reset", "core_reset"):
        # Pulses in consecutive cycles on one tone have tests of their own, so they are kept apart here.
        schedule = bench.random_schedule(200, pulse_rate=0.05, phase_rate=0.03, long_pulses=False,
                                         spacing=2)
        for offset in (184, 186):
            schedule.get(offset, ({}, {}))[0].pop(2, None)
        schedule.setdefault(185, ({}, {}))[0][2] = dsp.PulseEvent(0, 0, 400, 50000, 0)
        await bench.run(schedule, 200)
        if not bench.model.playing_any:
            bench.fail(f"nothing was playing when the {kind} started")
        for _ in range(5):
            pulses = {0: bench.random_pulse(long_pulses=False)}
            await bench.step(pulses, {1: [0x1000, 0, 0, 0]}, **{kind: True})
        after = bench.random_schedule(150, pulse_rate=0.03, phase_rate=0.03, long_pulses=False,
                                      spacing=2)
        after.pop(1, None)
        after[0] = ({0: dsp.PulseEvent(1, 5, 30, 60000, 0)}, {0: [0, 0x2000, 0, 0]})
        await bench.run(after, 200)
    bench.finish("resets mid-traffic")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cut_cancelled_by_core_reset(dut):
    """A cut is reported when the cutting pulse reaches the lane, even if a core reset then cancels it."""
    bench = await started_bench(dut, 27)
    schedule = {0: ({0: dsp.PulseEvent(0, 0, 200, 50000, 0)}, {}),
                20: ({0: dsp.PulseEvent(2, 400, 50, 50000, 0)}, {})}
    await bench.run(schedule, 23)
    for _ in range(3):
        await bench.step(core_reset=True)
    schedule = {0: ({0: dsp.PulseEvent(0, 0, 200, 50000, 0)}, {}),
                5: ({0: dsp.PulseEvent(3, 400, 50, 50000, 0)}, {})}
    await bench.run(schedule, 80)
    if len(bench.model_cuts) != 2:
        bench.fail(f"the model reports {len(bench.model_cuts)} cuts, the stimulus makes two")
    bench.finish("cut cancelled by core reset")
