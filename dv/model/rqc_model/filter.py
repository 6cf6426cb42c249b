"""Bit-exact model of the flux predistortion filter, its double reference and the line model."""

import math

import numpy as np
from scipy import signal

from .dsp import SAMPLES, saturate, signed

TAPS = 8
SECTIONS = 4
PMAX = (1 << 24) - (1 << 9)
SETTLE_LIMIT = 1 << 14
SAMPLES_PER_NS = 1.44
DAC_W = 16


def derive(pole, gain):
    """Return the bank's (A_1..A_8, B_1..B_4) for a section's pole and gain registers."""
    pe = min(pole & 0xFFFFFF, PMAX)
    a = [pe << 8]
    for _ in range(2, 9):
        a.append((a[-1] * pe + (1 << 23)) >> 24)
    g = signed(gain, 16)
    b = [(g * a[m] + (1 << 22)) >> 23 for m in range(4)]
    return a, b


def settle_cycles(a8):
    """N of the settle bound: two-cycle steps that take a full state below the threshold."""
    if a8 == 0:
        return 0
    return math.ceil(18 * math.log(2) / math.log(2**32 / a8))


class FluxFilter:
    """One channel's filter, stepped one DAC cycle (four samples) at a time."""

    def __init__(self, taps, sections, enable=True):
        a_list, b_list, on_list = [], [], []
        for pole, gain in sections:
            a, b = derive(pole, gain)
            a_list.append(a)
            b_list.append(b)
            on_list.append(signed(gain, 16) != 0)
        self._setup(taps, a_list, b_list, on_list, enable)

    @classmethod
    def from_coefficients(cls, taps, a_list, b_list, on_list, enable=True):
        self = cls.__new__(cls)
        self._setup(taps, a_list, b_list, on_list, enable)
        return self

    def _setup(self, taps, a_list, b_list, on_list, enable):
        assert len(taps) == TAPS
        self.taps = [signed(h, 16) for h in taps]
        self.a = [list(a) for a in a_list]
        self.b = [list(b) for b in b_list]
        self.on = [bool(on) for on in on_list]
        self.enable = enable
        self.load(0)

    @property
    def tap_sum(self):
        return sum(self.taps)

    def settled_value(self, x):
        return saturate((self.tap_sum * signed(x, 16) + (1 << 13)) >> 14, DAC_W)[0]

    def load(self, x):
        """Input history takes x and every section clears."""
        x = signed(x, 16)
        self.history = [x] * (3 * SAMPLES)
        self.previous_differences = [0] * SAMPLES
        self.chains = [[0, 0] for _ in self.a]

    @property
    def state(self):
        """Per section [L[c-1], L[c]] after the last step."""
        return [list(chain) for chain in self.chains]

    @property
    def settled(self):
        if not self.enable:
            return True
        constant = all(x == self.history[-1] for x in self.history)
        return constant and all(chain == [0, 0] for chain in self.chains)

    def settle_bound(self):
        """2N + 12 cycles of the settle rule, N over the sections that are on."""
        n = max([settle_cycles(a[7]) for a, on in zip(self.a, self.on) if on], default=0)
        return 2 * n + 12

    def step(self, words):
        """Take the four samples of one DAC cycle; return (four output samples, clamped)."""
        x = [signed(v, 16) for v in words]
        past = self.history[-(TAPS - 1):]
        window = past + x
        differences = [window[TAPS - 1 + p] - window[TAPS - 2 + p] for p in range(SAMPLES)]
        self.history = self.history[SAMPLES:] + x
        if not self.enable:
            self.previous_differences = differences
            return x, False

        d0, d1, d2, d3 = differences
        e0, e1, e2, e3 = self.previous_differences
        quiet = not (d0 or d1 or d2 or d3 or e0 or e1 or e2 or e3)
        terms = [0, 0, 0, 0]
        for index, (a, b, on) in enumerate(zip(self.a, self.b, self.on)):
            if not on:
                self.chains[index] = [0, 0]
                continue
            older, last = self.chains[index]

            # Section state, two cycles per step
            v = a[7] * older + ((1 << 32) - 1 if older < 0 else 0)
            feed = (a[7] * e0 + a[6] * e1 + a[5] * e2 + a[4] * e3
                    + a[3] * d0 + a[2] * d1 + a[1] * d2 + a[0] * d3)
            new = (v + (feed << 16)) >> 32
            if quiet and -SETTLE_LIMIT < new < SETTLE_LIMIT:
                new = 0

            # Section terms from the previous state
            scaled = last >> 10
            b1, b2, b3, b4 = b
            terms[0] += (b1 * scaled + ((b1 * d0) << 6) + (1 << 15)) >> 16
            terms[1] += (b2 * scaled + ((b2 * d0 + b1 * d1) << 6) + (1 << 15)) >> 16
            terms[2] += (b3 * scaled + ((b3 * d0 + b2 * d1 + b1 * d2) << 6) + (1 << 15)) >> 16
            terms[3] += (b4 * scaled + ((b4 * d0 + b3 * d1 + b2 * d2 + b1 * d3) << 6)
                         + (1 << 15)) >> 16
            self.chains[index] = [last, new]
        self.previous_differences = differences

        out = []
        clamped = False
        taps = self.taps
        for p in range(SAMPLES):
            fir = 0
            for j in range(TAPS):
                fir += taps[j] * window[TAPS - 1 + p - j]
            value, flag = saturate((fir + terms[p] + (1 << 13)) >> 14, DAC_W)
            out.append(value)
            clamped = clamped or flag
        return out, clamped

    def run(self, samples):
        """Step over a flat sample stream whose length is a multiple of four."""
        out = []
        clamped = []
        for start in range(0, len(samples), SAMPLES):
            y, flag = self.step(samples[start:start + SAMPLES])
            out.extend(y)
            clamped.append(flag)
        return out, clamped


# Double-precision reference

def real_coefficients(taps, sections):
    h = np.array([signed(v, 16) for v in taps], dtype=float) / 2**14
    poles = [min(pole & 0xFFFFFF, PMAX) / 2**24 for pole, _ in sections]
    gains = [signed(gain, 16) / 2**15 for _, gain in sections]
    return h, poles, gains


def reference(taps, sections, x, x_before):
    """The filter in double precision, started settled at x_before."""
    h, poles, gains = real_coefficients(taps, sections)
    x = np.asarray(x, dtype=float)
    padded = np.concatenate([np.full(TAPS - 1, float(x_before)), x])
    y = np.convolve(padded, h)[TAPS - 1:TAPS - 1 + len(x)]
    differences = np.diff(np.concatenate([[float(x_before)], x]))
    for r, g in zip(poles, gains):
        if g != 0:
            y = y + g * signal.lfilter([r], [1.0, -r], differences)
    return y


# Line model and coefficient routine

def _alpha(tau_ns):
    return math.exp(-1.0 / (tau_ns * SAMPLES_PER_NS))


def line_response(u, stages):
    """Cascade of first-order line stages, each 1 + a exp(-t / tau), started at rest at u[0]."""
    v = np.asarray(u, dtype=float)
    for amplitude, tau_ns in stages:
        alpha = _alpha(tau_ns)
        differences = np.diff(np.concatenate([[v[0]], v]))
        z = signal.lfilter([1.0], [1.0, -alpha], differences)
        v = v + amplitude * z
    return v


def _fir_inverse(response):
    """Eight-tap inverse of a short response, its taps summing to one."""
    f = np.asarray(response, dtype=float)
    f = f / f.sum()
    q = np.zeros(TAPS)
    q[0] = 1.0 / f[0]
    for n in range(1, TAPS):
        q[n] = -sum(f[k] * q[n - k] for k in range(1, min(n, len(f) - 1) + 1)) / f[0]
    q[0] = 1.0 - q[1:].sum()
    return q


def coefficients_from_line(stages, fir=None):
    """Registers (taps, [(pole, gain)] * 4) that invert a line of up to four stages."""
    if len(stages) > SECTIONS:
        raise ValueError("at most four stages")
    alphas = [_alpha(tau) for _, tau in stages]
    amplitudes = [a for a, _ in stages]
    betas = [(alpha + a) / (1 + a) for alpha, a in zip(alphas, amplitudes)]
    if len(set(betas)) != len(betas):
        raise ValueError("stages need distinct poles")

    # Residues of prod (1 - alpha z^-1) / ((1 + a) (1 - beta z^-1))
    sections = []
    gains = []
    for i, beta in enumerate(betas):
        residue = 1.0
        for j, (alpha, a) in enumerate(zip(alphas, amplitudes)):
            residue *= (1 - alpha / beta) / (1 + a)
            if j != i:
                residue /= 1 - betas[j] / beta
        gain = -residue / (1 - beta)
        pole = min(int(round(2**24 * beta)), (1 << 24) - 1)
        register = int(round(2**15 * gain))
        if not 0 <= beta < 1 or not -32768 <= register <= 32767:
            raise ValueError(f"stage {i} is outside the filter's range")
        sections.append((pole, register & 0xFFFF))
        gains.append(gain)
    sections += [(0, 0)] * (SECTIONS - len(sections))

    h = _fir_inverse(fir) if fir is not None else np.eye(1, TAPS)[0]
    taps = [int(round(2**14 * value)) & 0xFFFF for value in h]
    return taps, sections
