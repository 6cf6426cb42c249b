"""Random calibration versions and the per-pulse and per-window version checks of the commit test."""

import cmath
import math
from dataclasses import dataclass, field

from rqc_model import dsp
from rqc_model.asm import OpEntry

PULSE_OP = 0x50
MEASURE_OP = 0x51
READOUT_QUBITS = (0, 8)
WINDOW_LENGTH = 64
WINDOW_DELAY = 40
MEASURE_WAIT = 40
READOUT_FREQ = {0: 0.071, 8: 0.137}
ENVELOPE_STARTS = (0, 32)
ENVELOPE_LENGTH = 24

# Identification tolerances: the DAC rounds each quadrature once, and the
# sine table is exact to a few LSB of its 17-bit scale.
MAGNITUDE_TOLERANCE = 2.5
PHASE_TOLERANCE = 0.08


@dataclass
class Version:
    """One calibration version: what the host wrote to the shadow copy before the copy."""

    number: int
    tone_freq: list = field(default_factory=lambda: [0] * 16)
    tone_amp: list = field(default_factory=lambda: [0] * 16)
    pulse: OpEntry = None
    measure: OpEntry = None
    disc: dict = field(default_factory=dict)

    def register_words(self):
        """{offset in the calibration window: value} of the registers this test varies."""
        words = {}
        for tone in range(16):
            words[8 * tone] = self.tone_freq[tone] | self.tone_amp[tone] << 32
        for qubit, (cos, sin, threshold) in self.disc.items():
            words[0x180 + 8 * qubit] = (cos & 0xFFFF) | (sin & 0xFFFF) << 16 | (threshold & 0xFFFFFFFF) << 32
        return words


def frequency_word(cycles_per_sample):
    return int(round(cycles_per_sample * 2**32)) & 0xFFFFFFFF


def random_version(rng, number, previous=None):
    """Values far enough from the previous version's that a pulse tells them apart."""
    version = Version(number)
    for tone in range(16):
        while True:
            freq = rng.uniform(0.02, 0.45)
            amp = rng.randint(0x3000, 0x7000)
            if previous is None:
                break
            old_freq = previous.tone_freq[tone] / 2**32
            if abs(freq - old_freq) >= 0.02 and abs(amp / previous.tone_amp[tone] - 1) >= 0.15:
                break
        version.tone_freq[tone] = frequency_word(freq)
        version.tone_amp[tone] = amp
    version.pulse = OpEntry(
        xy_pulse_en=1,
        xy_start=rng.choice(ENVELOPE_STARTS),
        xy_len=rng.randint(16, ENVELOPE_LENGTH),
        xy_amp=rng.randint(0x6000, 0xFFFF),
        xy_flat=rng.randint(0, 20),
    )
    version.measure = OpEntry(
        ro_en=1, ro_len=32, ro_amp=rng.randint(0x8000, 0xFFFF), ro_flat=64,
        acq_en=1, acq_len=WINDOW_LENGTH - 1, acq_delay=WINDOW_DELAY,
    )
    for qubit in READOUT_QUBITS:
        angle = rng.uniform(0, 2 * math.pi)
        version.disc[qubit] = (
            int(round(32767 * math.cos(angle))),
            int(round(32767 * math.sin(angle))),
            rng.randint(-(1 << 12), 1 << 12),
        )
    return version


def expected_magnitudes(version, tone, envelope):
    """|DAC sample| of each pulse sample of ``tone`` under ``version``, and the envelope angle."""
    entry = version.pulse
    gain = dsp.tone_gain(version.tone_amp[tone], entry.xy_amp)
    magnitudes = []
    angles = []
    for n in range(entry.xy_len + entry.xy_flat):
        m = dsp.envelope_offset(n, entry.xy_len, entry.xy_flat)
        v_i, v_q = envelope[(entry.xy_start + m) % dsp.ENV_SAMPLES]
        u = complex(dsp.scale_envelope(v_i, gain), dsp.scale_envelope(v_q, gain))
        magnitudes.append(abs(u) * dsp.TRIG_K / 2**21)
        angles.append(cmath.phase(u) if u else 0.0)
    return magnitudes, angles


def matches(version, tone, envelope, samples):
    """The pulse samples (complex DAC values) fit ``version``: length, magnitude and frequency."""
    magnitudes, angles = expected_magnitudes(version, tone, envelope)
    if len(samples) != len(magnitudes):
        return False
    if any(abs(abs(seen) - want) > MAGNITUDE_TOLERANCE for seen, want in zip(samples, magnitudes)):
        return False
    step = 2 * math.pi * version.tone_freq[tone] / 2**32
    reference = None
    for n, (seen, angle) in enumerate(zip(samples, angles)):
        if abs(seen) < 200:
            continue
        residual = cmath.phase(seen) - angle - step * n
        if reference is None:
            reference = residual
        offset = (residual - reference + math.pi) % (2 * math.pi) - math.pi
        if abs(offset) > PHASE_TOLERANCE:
            return False
    return reference is not None


def window_bits(adc_words, bench_cycle, sync_cycle, time, qubit, weights, versions):
    """Result bit of one window under each version's discriminator, from the ADC words the bench drove.

    The readout tones keep their frequency in every version, so their
    accumulators are known from the SYNC on.
    """
    line, tone = divmod(qubit, 8)
    freq = frequency_word(READOUT_FREQ[qubit])
    acc_i = 0
    acc_q = 0
    first_cycle = time >> 2
    last_cycle = (time + WINDOW_LENGTH - 1) >> 2
    for cycle in range(first_cycle, last_cycle + 1):
        word = adc_words.get(bench_cycle(cycle))
        if word is None:
            return None
        samples = dsp.unpack_complex_word(word[line], 12)
        acc = (4 * freq * (cycle - sync_cycle)) & 0xFFFFFFFF
        sum_i = 0
        sum_q = 0
        for k in range(4):
            n = 4 * cycle + k - time
            if not 0 <= n < WINDOW_LENGTH:
                continue
            weight_i, weight_q = weights[min(n, dsp.WEIGHT_SAMPLES - 1)]
            sin, cos = dsp.sincos(acc + k * freq)
            k_i, k_q = dsp.kernel(weight_i, weight_q, sin, cos)
            x_i, x_q = samples[k]
            sum_i += x_i * k_i - x_q * k_q
            sum_q += x_i * k_q + x_q * k_i
        acc_i = dsp.signed(acc_i + (sum_i >> 9), dsp.ACC_W)
        acc_q = dsp.signed(acc_q + (sum_q >> 9), dsp.ACC_W)
    bits = {}
    for number, version in versions.items():
        cos, sin, threshold = version.disc[qubit]
        bits[number] = dsp.discriminate(acc_i, acc_q, cos, sin, threshold)[1]
    return bits
