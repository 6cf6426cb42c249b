"""Double-precision references for the DSP model."""

import numpy as np
from scipy import signal, special, stats

from . import dsp

FFT_POINTS = 8192


def ideal_line(samples, envelopes, freq, cal_amp, pulses, phase_updates, acc0=None,
               gain=dsp.TRIG_K):
    """Double-precision output of one line over samples 0 to samples - 1.

    pulses are (tone, time, start, length, amp, flat) and phase_updates are
    (tone, time, increment), with times in samples from sample 0, whose
    accumulators are acc0. Every playing tone contributes v g / 2^12 times
    gain times e^(j 2 pi p / 2^32), scaled by 2^-21, with exact products and
    no rounding. The envelope sample v, effective amplitude g and phase p are
    the specified integers, so what remains to compare is the sine table and
    the datapath's rounding. Returns a complex array.
    """
    tones = len(envelopes)
    acc0 = acc0 if acc0 is not None else [0] * tones
    t = np.arange(samples, dtype=np.int64)
    out = np.zeros(samples, dtype=complex)
    for tone in range(tones):
        frame = np.zeros(samples, dtype=np.int64)
        for update_tone, time, increment in phase_updates:
            if update_tone == tone and time < samples:
                frame[max(time, 0):] += increment
        phase = (acc0[tone] + (t >> 2) * 4 * freq[tone] + (t & 3) * freq[tone]
                 + ((frame & 0xFFFF) << 16)) % (1 << 32)
        env = np.array(envelopes[tone], dtype=np.int64)
        envelope = np.zeros(samples, dtype=complex)
        gains = np.zeros(samples)
        for pulse_tone, time, start, length, amp, flat in sorted(
                (p for p in pulses if p[0] == tone), key=lambda p: p[1]):
            if length == 0:
                continue
            n = np.arange(length + flat)
            half = length >> 1
            m = np.where(n < half, n, np.where(n < half + flat, half, n - flat))
            index = (start + m) % dsp.ENV_SAMPLES
            span = slice(time, min(time + length + flat, samples))
            count = span.stop - span.start
            envelope[span] = env[index[:count], 0] + 1j * env[index[:count], 1]
            gains[span] = (cal_amp[tone] * amp) >> 16
            envelope[span.stop:] = 0
            gains[span.stop:] = 0
        angle = 2.0 * np.pi * phase / 2.0**32
        out += envelope * gains / 2.0**12 * gain * np.exp(1j * angle) / 2.0**21
    return out


def line_samples(outputs):
    """Complex samples of a list of ToneLine outputs."""
    return np.array([complex(i, q) for out in outputs for (i, q) in out.samples])


def sfdr_dbc(samples, window=None, carrier_halfwidth=0):
    """Spurious-free dynamic range of a complex single tone, in dBc.

    With window None the tone must sit on an FFT bin. Otherwise a Kaiser
    window of beta 20 is applied and bins within carrier_halfwidth of the peak
    count as carrier.
    """
    x = np.asarray(samples, dtype=complex)
    if window == "kaiser":
        x = x * signal.windows.kaiser(len(x), 20.0)
    power = np.abs(np.fft.fft(x)) ** 2
    peak = int(np.argmax(power))
    carrier = np.zeros(len(x), dtype=bool)
    for offset in range(-carrier_halfwidth, carrier_halfwidth + 1):
        carrier[(peak + offset) % len(x)] = True
    carrier_power = power[carrier].sum()
    spur_power = power[~carrier].max()
    return 10.0 * np.log10(carrier_power / spur_power), peak


def assignment_error(mean, threshold, sigma, excited):
    """erfc probability that a Gaussian decision variable lands on the wrong side."""
    distance = (mean - threshold) if excited else (threshold - mean)
    return 0.5 * special.erfc(distance / (sigma * np.sqrt(2.0)))


def binomial_bounds(shots, probability, confidence=0.999):
    low, high = stats.binom.interval(confidence, shots, probability)
    return int(low), int(high)


def window_statistics(kernels, response, noise_sigma, rot_cos, rot_sin, cycles):
    """Mean and standard deviation of the discriminator value R for one window.

    kernels are the window's fixed-point kernel values (k_I, k_Q) per sample,
    response the complex noise-free ADC sample per sample, noise_sigma the
    Gaussian noise per ADC component. The floors of the per-cycle shift and
    of R are counted as a bias of half an LSB and a uniform variance, and the
    ADC rounding as a uniform variance of 1/12.
    """
    k = np.array([complex(ki, kq) for ki, kq in kernels])
    x = np.asarray(response, dtype=complex)
    rotation = complex(rot_cos, rot_sin)
    acc = (x * k).sum() / 2.0**9 - 0.5 * (1 + 1j) * cycles
    mean = (acc * rotation).real / 2.0**15 - 0.5
    variance_acc = (noise_sigma**2 + 1.0 / 12) * (np.abs(k) ** 2).sum() / 2.0**18 + cycles / 12.0
    variance = variance_acc * abs(rotation) ** 2 / 2.0**30 + 1.0 / 12
    return mean, float(np.sqrt(variance))
