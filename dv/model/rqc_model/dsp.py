"""Bit-exact fixed-point model of tone synthesis, flux and readout."""

from collections import deque
from dataclasses import dataclass
import math

import numpy as np

SAMPLES = 4
LANE_LEAD = 8
RESULT_DELAY = 9
ENV_SAMPLES = 2048
WEIGHT_SAMPLES = 1024
MASK16 = (1 << 16) - 1
MASK32 = (1 << 32) - 1
TRIG_K = 131071
TRIG_W = 18
DAC_W = 16
ADC_W = 12
ACC_W = 32


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


# Sine and cosine

def _table_round(x):
    return int(math.floor(x + 0.5))


SIN_TABLE = [_table_round(TRIG_K * math.sin(math.pi * n / 2048)) for n in range(1025)]
SLOPE_TABLE = [_table_round(16 * TRIG_K * (math.pi / 2048) * math.sin(math.pi * n / 2048))
               for n in range(1025)]


def sincos(phase):
    """Return (sin, cos) of a 32-bit phase as 18-bit signed integers."""
    phase &= MASK32
    quadrant = phase >> 30
    index = (phase >> 20) & 0x3FF
    frac = (phase >> 4) & 0xFFFF
    s = SIN_TABLE[index] + ((SLOPE_TABLE[1024 - index] * frac + (1 << 19)) >> 20)
    c = SIN_TABLE[1024 - index] - ((SLOPE_TABLE[index] * frac + (1 << 19)) >> 20)
    if quadrant == 0:
        return s, c
    if quadrant == 1:
        return c, -s
    if quadrant == 2:
        return -s, -c
    return -c, s


def sincos_array(phases):
    """Vectorized sincos() over an integer array of phases."""
    phases = np.asarray(phases, dtype=np.int64) & MASK32
    sin_table = np.array(SIN_TABLE, dtype=np.int64)
    slope_table = np.array(SLOPE_TABLE, dtype=np.int64)
    quadrant = phases >> 30
    index = (phases >> 20) & 0x3FF
    frac = (phases >> 4) & 0xFFFF
    s = sin_table[index] + ((slope_table[1024 - index] * frac + (1 << 19)) >> 20)
    c = sin_table[1024 - index] - ((slope_table[index] * frac + (1 << 19)) >> 20)
    sin = np.choose(quadrant, [s, c, -s, -c])
    cos = np.choose(quadrant, [c, -s, -c, s])
    return sin, cos


# Pulse arithmetic shared by tones and flux

def envelope_offset(n, length, flat):
    """Envelope offset m of pulse sample n under the flat-top rule."""
    half = length >> 1
    if n < half:
        return n
    if n < half + flat:
        return half
    return n - flat


def tone_gain(cal_amp, pulse_amp):
    return ((cal_amp & MASK16) * (pulse_amp & MASK16)) >> 16


def scale_envelope(v, gain):
    return (v * gain + (1 << 11)) >> 12


def tone_products(u_i, u_q, sin, cos):
    return u_i * cos - u_q * sin, u_i * sin + u_q * cos


def round_line(total):
    return saturate((total + (1 << 20)) >> 21, DAC_W)


def flux_gain(scale, pulse_amp):
    return (signed(scale, 16) * (pulse_amp & MASK16)) >> 16


def flux_scaled(v, gain):
    return (v * gain + (1 << 14)) >> 15


@dataclass
class PulseEvent:
    """One pulse as presented to a lane: position, envelope start, length, amplitude, flat top."""
    pos: int
    start: int
    length: int
    amp: int
    flat: int = 0


@dataclass
class _Playing:
    start: int
    length: int
    amp: int
    flat: int
    n: int = 0

    @property
    def total(self):
        return self.length + self.flat

    def next_offset(self):
        m = envelope_offset(self.n, self.length, self.flat)
        self.n += 1
        return (self.start + m) % ENV_SAMPLES


@dataclass
class LineOutput:
    samples: list
    word: int
    sat: bool
    cuts: list
    playing: bool
    active: bool


def pack_complex_word(samples):
    word = 0
    for k, (i, q) in enumerate(samples):
        word |= ((q & MASK16) << 16 | (i & MASK16)) << (32 * k)
    return word


def unpack_complex_word(word, width=16):
    mask = (1 << width) - 1
    out = []
    for k in range(SAMPLES):
        lane = word >> (2 * width * k)
        out.append((signed(lane & mask, width), signed((lane >> width) & mask, width)))
    return out


class ToneLine:
    """One tone-synthesis line, stepped once per cycle.

    step() takes the line's lane inputs of the current cycle E and returns the
    DAC word of the current cycle, so an event presented in E plays from
    E + 8. Every tone's accumulator runs on the ungated clock and reads zero
    in the first step after reset() or a step with sync_clear set.
    """

    def __init__(self, tones, envelopes=None, freq=None, amp=None):
        self.tones = tones
        self.envelopes = envelopes or [[(0, 0)] * ENV_SAMPLES for _ in range(tones)]
        self.freq = list(freq) if freq is not None else [0] * tones
        self.amp = list(amp) if amp is not None else [0] * tones
        self.acc = [0] * tones
        self._acc_next = [0] * tones
        self.frame = [0] * tones
        self.playing = [None] * tones
        self._pending = deque([None] * LANE_LEAD, maxlen=LANE_LEAD)
        self._last_start = [None] * tones
        self._last_end = [0] * tones
        self.cycle = 0

    def reset(self):
        """Reset of the whole block: accumulators, frames and pulses cleared."""
        self._acc_next = [0] * self.tones
        self.core_reset()

    def core_reset(self):
        """Core reset: frames, pulses and events in flight cleared, accumulators kept."""
        self.frame = [0] * self.tones
        self.playing = [None] * self.tones
        self._pending = deque([None] * LANE_LEAD, maxlen=LANE_LEAD)
        self._last_start = [None] * self.tones
        self._last_end = [0] * self.tones

    def _space(self, pulses):
        """Apply the pulse-spacing rule to the pulses presented this cycle.

        A pulse presented in the cycle right after the last accepted pulse of
        its tone is dropped and reported as a cut (interface specification,
        Tone synthesis). An accepted pulse whose first sample comes before the
        end of the last accepted pulse cuts it, and the cut is reported now,
        when the pulse reaches the lane. Returns the accepted pulses and the
        tones reported as cut.
        """
        accepted = {}
        reported = []
        for tone, event in (pulses or {}).items():
            if event is None or event.length <= 0:
                continue
            if self._last_start[tone] == self.cycle - 1:
                reported.append(tone)
                continue
            first = 4 * (self.cycle + LANE_LEAD) + event.pos
            if first < self._last_end[tone]:
                reported.append(tone)
            self._last_start[tone] = self.cycle
            self._last_end[tone] = first + event.length + event.flat
            accepted[tone] = event
        return accepted, reported

    @property
    def playing_any(self):
        return any(p is not None for p in self.playing)

    def set_envelope(self, tone, samples):
        self.envelopes[tone] = list(samples)

    def step(self, pulses=None, phases=None, freq=None, amp=None, sync_clear=False, reset=False,
             core_reset=False):
        """Advance one cycle.

        pulses maps a tone of the line (0 to tones - 1) to a pulse event
        (anything with pos, start, length, amp and flat, such as the
        timeline's PulseInput), phases maps a tone to its four frame
        increments, one per position. Both are the inputs presented this
        cycle. freq and amp replace the active calibration from this cycle on.
        reset and core_reset are the resets asserted in this cycle: the
        cycle's own output is still the one computed before it, then the
        state clears at its end and the cycle's inputs are dropped.
        """
        if reset or core_reset:
            pulses = None
            phases = None
        if freq is not None:
            self.freq = list(freq)
        if amp is not None:
            self.amp = list(amp)
        if sync_clear:
            self._acc_next = [0] * self.tones
        self.acc = self._acc_next
        self._acc_next = [(a + 4 * f) & MASK32 for a, f in zip(self.acc, self.freq)]

        accepted, reported = self._space(pulses)
        due = self._pending[0]
        self._pending.append((accepted, dict(phases or {})))
        due_pulses, due_phases = due if due is not None else ({}, {})

        samples = []
        sat = False
        cuts = list(reported)
        active = bool(due_phases)
        for k in range(SAMPLES):
            total_i = 0
            total_q = 0
            for tone in range(self.tones):
                incs = due_phases.get(tone)
                if incs is not None:
                    self.frame[tone] = (self.frame[tone] + incs[k]) & MASK16
                event = due_pulses.get(tone)
                if event is not None and event.pos == k and event.length > 0:
                    self.playing[tone] = _Playing(event.start & 0x7FF, event.length,
                                                  event.amp & MASK16, event.flat)
                pulse = self.playing[tone]
                if pulse is None:
                    continue
                active = True
                env_i, env_q = self.envelopes[tone][pulse.next_offset()]
                if pulse.n >= pulse.total:
                    self.playing[tone] = None
                gain = tone_gain(self.amp[tone], pulse.amp)
                phase = (self.acc[tone] + k * self.freq[tone] + (self.frame[tone] << 16)) & MASK32
                sin, cos = sincos(phase)
                y_i, y_q = tone_products(scale_envelope(env_i, gain),
                                         scale_envelope(env_q, gain), sin, cos)
                total_i += y_i
                total_q += y_q
            out_i, sat_i = round_line(total_i)
            out_q, sat_q = round_line(total_q)
            sat = sat or sat_i or sat_q
            samples.append((out_i, out_q))
        self.cycle += 1
        playing = any(p is not None for p in self.playing)
        if reset:
            self.reset()
        elif core_reset:
            self.core_reset()
        return LineOutput(samples, pack_complex_word(samples), sat, cuts, playing, active)


# Flux

def pack_real_word(samples):
    word = 0
    for k, v in enumerate(samples):
        word |= (v & MASK16) << (16 * k)
    return word


FLUX_SPACING = 4


class FluxChannel:
    """One flux channel, stepped once per cycle like ToneLine."""

    def __init__(self, envelope=None, scale=0, offset=0):
        self.envelope = list(envelope) if envelope is not None else [0] * ENV_SAMPLES
        self.scale = scale
        self.offset = offset
        self.held = 0
        self.playing = None
        self._pending = deque([None] * LANE_LEAD, maxlen=LANE_LEAD)
        self._last_start = None
        self.cycle = 0

    def reset(self):
        self.held = 0
        self.playing = None
        self._pending = deque([None] * LANE_LEAD, maxlen=LANE_LEAD)
        self._last_start = None

    def step(self, pulse=None, scale=None, offset=None):
        """Return (four samples, packed word, saturated, cut) of the current cycle."""
        if scale is not None:
            self.scale = scale
        if offset is not None:
            self.offset = offset
        # Spacing rule: fewer than four cycles after the last accepted pulse
        dropped = False
        if pulse is not None and pulse.length > 0:
            if self._last_start is not None and self.cycle - self._last_start < FLUX_SPACING:
                pulse = None
                dropped = True
            else:
                self._last_start = self.cycle
        self.dropped = dropped
        self.cycle += 1
        event = self._pending[0]
        self._pending.append(pulse)
        samples = []
        sat = False
        cut = dropped
        for k in range(SAMPLES):
            if event is not None and event.pos == k and event.length > 0:
                if self.playing is not None and self.playing.n < self.playing.total:
                    cut = True
                self.playing = _Playing(event.start & 0x7FF, event.length,
                                        event.amp & MASK16, event.flat)
            pulse = self.playing
            if pulse is not None:
                v = signed(self.envelope[pulse.next_offset()], 16)
                if pulse.n >= pulse.total:
                    self.playing = None
                self.held = flux_scaled(v, flux_gain(self.scale, pulse.amp))
            value, flag = saturate(signed(self.offset, 16) + self.held, DAC_W)
            sat = sat or flag
            samples.append(value)
        return samples, pack_real_word(samples), sat, cut


# Readout

def kernel(weight_i, weight_q, sin, cos):
    k_i = (weight_i * cos + weight_q * sin + (1 << 16)) >> 17
    k_q = (weight_q * cos - weight_i * sin + (1 << 16)) >> 17
    return k_i, k_q


def kernel_array(weight_i, weight_q, sin, cos):
    """Vectorized kernel() over integer arrays."""
    k_i = (weight_i * cos + weight_q * sin + (1 << 16)) >> 17
    k_q = (weight_q * cos - weight_i * sin + (1 << 16)) >> 17
    return k_i, k_q


def discriminate(acc_i, acc_q, rot_cos, rot_sin, threshold):
    r = (acc_i * signed(rot_cos, 16) - acc_q * signed(rot_sin, 16)) >> 15
    return r, int(r > signed(threshold, 32))


# Three-state discrimination

DISC_SHIFT = 15


def line_value(acc_i, acc_q, rot_cos, rot_sin, threshold):
    """E = ((I cos - Q sin) >>> 15) - thr of one line, from the register fields as stored."""
    product = signed(acc_i, ACC_W) * signed(rot_cos, 16) - signed(acc_q, ACC_W) * signed(rot_sin, 16)
    return (product >> DISC_SHIFT) - signed(threshold, 32)


def classify(acc_i, acc_q, line1, line2=(0, 0, 0), three_state=False):
    """Return (state, E1, E2, E3) of one window; each line is (cos, sin, thr).

    Python integers carry every product and sum in full width, so the two
    shifts are the only steps that drop bits. E3 is the sum of the lines
    after each line's own shift. In two-state mode the second line is left
    out and E2 and E3 read zero.
    """
    e1 = line_value(acc_i, acc_q, *line1)
    if not three_state:
        return int(e1 > 0), e1, 0, 0
    e2 = line_value(acc_i, acc_q, *line2)
    e3 = e1 + e2
    if e1 > 0 and e2 <= 0:
        state = 1
    elif e2 > 0 and e3 > 0:
        state = 2
    else:
        state = 0
    return state, e1, e2, e3


def classify_array(acc_i, acc_q, line1, line2=(0, 0, 0), three_state=False):
    """Vectorized classify() over arrays of accumulators; returns the state array.

    The 48-bit products and 35-bit line values fit 64-bit integers, and
    NumPy's right shift of a signed integer floors as the arithmetic shift does.
    """
    acc_i = np.asarray(acc_i, dtype=np.int64)
    acc_q = np.asarray(acc_q, dtype=np.int64)
    e1, e2 = (((acc_i * signed(rot_cos, 16) - acc_q * signed(rot_sin, 16)) >> DISC_SHIFT) - signed(threshold, 32)
              for rot_cos, rot_sin, threshold in (line1, line2))
    if not three_state:
        return (e1 > 0).astype(np.int64)
    e3 = e1 + e2
    return np.where((e1 > 0) & (e2 <= 0), 1, np.where((e2 > 0) & (e3 > 0), 2, 0)).astype(np.int64)


@dataclass
class WindowEvent:
    """One tone's window as presented by the timeline.

    ``time`` is the queued time (None: the window is on time, so it is taken
    from the timebase), ``delay`` the cycles after C - 8 at which the window
    reaches the lane, and ``shot`` its shot parity. ``record`` and
    ``record_gap`` are worked out by ``record_fields`` when left at None.
    """
    pos: int
    len_m1: int
    wstart: int
    late: bool = False
    gap: bool = False
    first: bool = True
    mask: int = 1
    credit: bool = True
    time: int = None
    delay: int = 0
    shot: int = 0
    record: bool = None
    record_gap: bool = None

    @property
    def length(self):
        return max(self.len_m1, 31) + 1

    @property
    def muted(self):
        return bool(self.late or self.gap)


@dataclass
class Result:
    tone: int
    bit: int
    late: bool
    gap: bool
    acc_i: int
    acc_q: int
    time: int
    first: bool
    mask: int
    credit: bool
    r: int = 0
    shot: int = 0
    record: bool = False
    record_gap: bool = False
    state: int = 0

    @property
    def leaked(self):
        return int(self.state == 2)


def record_fields(windows, tones=8):
    """Record tone and record gap flag of each tone of one cycle's windows of a feedline.

    windows maps a tone to its window event. A window's record is built by
    its lowest running tone, or by its lowest tone when it runs on none, and
    its gap flag is set when any of its tones is muted by the gap. The tones
    of a window are those of its mask that are presented in the same cycle.
    """
    fields = {}
    for tone, event in windows.items():
        members = [other for other in windows if other < tones and event.mask >> other & 1]
        running = [other for other in members if not (windows[other].late or windows[other].gap)]
        if event.late or event.gap:
            record = bool(event.first) and not running
        else:
            record = not any(other < tone for other in running)
        fields[tone] = (record, any(windows[other].gap for other in members))
    return fields


@dataclass
class _Window:
    event: WindowEvent
    time: int
    start_cycle: int
    record: bool = False
    record_gap: bool = False
    n: int = 0
    acc_i: int = 0
    acc_q: int = 0


@dataclass
class Marker:
    """A shot marker: presented in one cycle, due no earlier than the last result of the windows before it."""
    presented: int
    not_before: int
    shot: int = 0


class Feedline:
    """One acquisition feedline of eight tones, stepped once per cycle.

    step() takes the ADC samples, readout-drive accumulators and frequencies
    and timebase of the current cycle, plus the window and marker inputs
    presented this cycle, and returns the results due in the current cycle.
    A running window presented in E starts in ADC cycle E + 8 and reports in
    W + 9. A muted window takes no samples and reports in the latest of its
    own W + 9 (W from its queued time), the second cycle after it is
    presented, and the cycle after the previous window of its tone reports.
    A tone whose three_state flag is set classifies with both of its lines
    (classify), and a muted window reports state 0 in either mode.
    """

    def __init__(self, tones=8, weights=None, rot_cos=None, rot_sin=None, threshold=None,
                 three_state=None, rot2_cos=None, rot2_sin=None, threshold2=None):
        self.tones = tones
        self.weights = weights or [[(0, 0)] * WEIGHT_SAMPLES for _ in range(tones)]
        self.rot_cos = list(rot_cos) if rot_cos is not None else [0] * tones
        self.rot_sin = list(rot_sin) if rot_sin is not None else [0] * tones
        self.threshold = list(threshold) if threshold is not None else [0] * tones
        self.three_state = [bool(m) for m in three_state] if three_state is not None else [False] * tones
        self.rot2_cos = list(rot2_cos) if rot2_cos is not None else [0] * tones
        self.rot2_sin = list(rot2_sin) if rot2_sin is not None else [0] * tones
        self.threshold2 = list(threshold2) if threshold2 is not None else [0] * tones
        self.reset()

    def reset(self):
        self.cycle = 0
        self._pending = deque([None] * LANE_LEAD, maxlen=LANE_LEAD)
        self.active = [[] for _ in range(self.tones)]
        self._results = {}
        self.markers = []
        self._last_result_cycle = -1
        self._last_report = [-1] * self.tones
        self._shot = 0
        self.order_faults = []

    def step(self, adc, acc, freq, timebase, windows=None, marker=False, core_reset=False):
        """adc is four (I, Q) pairs; windows maps a tone of the feedline to a window event.

        A window event is anything with pos, len_m1, wstart, late, gap, first,
        mask, credit, length, time, delay and shot, such as WindowEvent or the
        timeline's WindowInput. acc and freq are the readout-drive
        accumulators and frequency words of the feedline's tones in this
        cycle. With core_reset the results due in this cycle still leave,
        then every window in flight is dropped without a result.
        """
        if core_reset:
            windows = None
            marker = False
        cycle = self.cycle
        running = {}
        records = record_fields(windows or {}, self.tones)
        for tone, event in sorted((windows or {}).items()):
            record, record_gap = records[tone]
            if getattr(event, "record", None) is not None:
                record, record_gap = event.record, event.record_gap
            queued = event.time
            if queued is None:
                queued = (timebase & ~3) + 4 * (LANE_LEAD - event.delay) + event.pos
            own = cycle + LANE_LEAD - event.delay + ((event.pos + event.length - 1) >> 2) + RESULT_DELAY
            if event.late or event.gap:
                report = max(own, cycle + 2, self._last_report[tone] + 1)
                self._results.setdefault(report, []).append(
                    Result(tone, 0, bool(event.late), bool(event.gap), 0, 0, queued, bool(event.first),
                           event.mask, bool(event.credit), 0, event.shot, record, record_gap))
            else:
                report = own
                if report <= self._last_report[tone]:
                    self.order_faults.append((cycle, tone))
                running[tone] = (event, record, record_gap)
            self._last_report[tone] = report
            self._last_result_cycle = max(self._last_result_cycle, report)
        markers = (int(marker), max(self._last_result_cycle, cycle + 1), cycle)

        due = self._pending[0]
        self._pending.append((running, markers))
        if due is not None:
            due_windows, (count, not_before, presented) = due
            for tone, (event, record, record_gap) in sorted(due_windows.items()):
                self.active[tone].append(_Window(event, (timebase & ~3) + event.pos, cycle, record, record_gap))
            for _ in range(count):
                self.markers.append(Marker(presented, not_before, self._shot))
                self._shot ^= 1

        for tone in range(self.tones):
            for window in self.active[tone]:
                sum_i = 0
                sum_q = 0
                for k in range(SAMPLES):
                    n = (cycle - window.start_cycle) * SAMPLES + k - window.event.pos
                    if n < 0 or n >= window.event.length:
                        continue
                    m = min(window.event.wstart + n, WEIGHT_SAMPLES - 1)
                    weight_i, weight_q = self.weights[tone][m]
                    sin, cos = sincos(acc[tone] + k * freq[tone])
                    k_i, k_q = kernel(weight_i, weight_q, sin, cos)
                    x_i, x_q = adc[k]
                    sum_i += x_i * k_i - x_q * k_q
                    sum_q += x_i * k_q + x_q * k_i
                    window.n = n + 1
                window.acc_i = signed(window.acc_i + (sum_i >> 9), ACC_W)
                window.acc_q = signed(window.acc_q + (sum_q >> 9), ACC_W)
            for window in [w for w in self.active[tone] if w.n >= w.event.length]:
                self.active[tone].remove(window)
                self._results.setdefault(cycle + RESULT_DELAY, []).append(
                    self._finish(tone, window))

        self.cycle += 1
        results = sorted(self._results.pop(cycle, []), key=lambda r: r.tone)
        if core_reset:
            self._pending = deque([None] * LANE_LEAD, maxlen=LANE_LEAD)
            self.active = [[] for _ in range(self.tones)]
            self._results = {}
            self._last_report = [-1] * self.tones
            self._shot = 0
        return results

    def _finish(self, tone, window):
        event = window.event
        r, _ = discriminate(window.acc_i, window.acc_q, self.rot_cos[tone],
                            self.rot_sin[tone], self.threshold[tone])
        state, _, _, _ = classify(window.acc_i, window.acc_q,
                                  (self.rot_cos[tone], self.rot_sin[tone], self.threshold[tone]),
                                  (self.rot2_cos[tone], self.rot2_sin[tone], self.threshold2[tone]),
                                  self.three_state[tone])
        return Result(tone, int(state == 1), False, False, window.acc_i, window.acc_q, window.time,
                      event.first, event.mask, event.credit, r, event.shot, window.record,
                      window.record_gap, state)

    @property
    def busy(self):
        return any(self.active) or bool(self._results) or any(
            p is not None and (p[0] or p[1][0]) for p in self._pending)


# Memory images

def envelope_words(samples):
    """Pack 2,048 complex samples into 512 words of four; word w goes to bank w & 1, address w >> 1."""
    return [pack_complex_word(samples[4 * w:4 * w + 4]) for w in range(len(samples) // 4)]


def flux_words(samples):
    words = []
    for w in range(len(samples) // 8):
        word = 0
        for k, v in enumerate(samples[8 * w:8 * w + 8]):
            word |= (v & MASK16) << (16 * k)
        words.append(word)
    return words


def weight_words(weights):
    """Pack 1,024 complex weights into 256 words of four."""
    return [pack_complex_word(weights[4 * w:4 * w + 4]) for w in range(len(weights) // 4)]
