"""Three-state discrimination: lines from state centroids, window statistics and the assignment matrix."""

import numpy as np
from scipy import stats

from . import device, dsp

WEIGHT_MAX = (1 << 15) - 1
THRESHOLD_MIN = -(1 << 31)
THRESHOLD_MAX = (1 << 31) - 1
UNIT = 2.0**dsp.DISC_SHIFT
CDF_SEED = 0


def lines_from_centroids(centroids, sigma=None, priors=None):
    """DISC and DISC2 of one tone from the mean accumulators I + jQ of its states 0, 1 and 2.

    We take the nearest-centroid rule, which is the optimal linear classifier
    when the three states have the same isotropic noise. Score k is
    Re(conj(mu_k) x) - |mu_k|^2 / 2, line 1 is score 1 less score 0 and line
    2 is score 2 less score 1. With priors, each score also gains
    sigma^2 ln(prior_k), where sigma^2 is the pooled variance of the
    accumulated I and Q (sigma is one value or one per state). With equal
    priors the noise does not move the lines, so sigma may be left out.

    Both lines share one scale, chosen so that the largest weight of either
    line is 32,767. The discriminator reads E3 = E1 + E2 as score 2 less
    score 0, and that holds only while E1 and E2 count score differences in
    the same unit. Scaled apart, say line 1 by two, the boundary between
    states 0 and 2 would move to 2 (s1 - s0) + (s2 - s1) = 0, which is no
    longer the bisector of the two centroids.

    Each line's boundary passes through the midpoint of its two centroids
    for the rounded weights. E > 0 holds from (I cos - Q sin) / 2^15 >=
    thr + 1 on, so the threshold held is the rounded offset less one.
    Returns ((cos1, sin1, thr1), (cos2, sin2, thr2)) as signed integers.
    """
    mu = np.asarray(centroids, dtype=complex)
    if mu.shape != (3,):
        raise ValueError("three centroids are needed")
    variance = 0.0
    if priors is not None:
        if sigma is None:
            raise ValueError("priors need the noise")
        variance = float(np.mean(np.square(np.broadcast_to(np.asarray(sigma, dtype=float), (3,)))))
        log_prior = np.log(np.asarray(priors, dtype=float))
    else:
        log_prior = np.zeros(3)
    steps = (mu[1] - mu[0], mu[2] - mu[1])
    largest = max(max(abs(d.real), abs(d.imag)) for d in steps)
    if largest == 0.0:
        raise ValueError("the centroids coincide")
    scale = WEIGHT_MAX / largest
    lines = []
    for low, high in ((0, 1), (1, 2)):
        step = mu[high] - mu[low]
        middle = (mu[high] + mu[low]) / 2
        rot_cos = int(np.floor(scale * step.real + 0.5))
        rot_sin = int(np.floor(-scale * step.imag + 0.5))
        offset = (rot_cos * middle.real - rot_sin * middle.imag) / UNIT
        offset -= scale * variance * (log_prior[high] - log_prior[low]) / UNIT
        threshold = int(np.floor(offset + 0.5)) - 1
        if not THRESHOLD_MIN <= threshold <= THRESHOLD_MAX:
            raise ValueError(f"threshold {threshold} does not fit the 32-bit register")
        lines.append((rot_cos, rot_sin, threshold))
    return tuple(lines)


def _weights(line):
    rot_cos, rot_sin, threshold = line
    return dsp.signed(rot_cos, 16), dsp.signed(rot_sin, 16), dsp.signed(threshold, 32)


def line_moments(lines, means, sigma):
    """Means (..., 2) and covariance (2, 2) of the unshifted line values E1' and E2'.

    E' = (I cos - Q sin) / 2^15 - thr, so that E = floor(E'). I and Q carry
    independent Gaussian noise of deviation sigma around their means.
    """
    means = np.asarray(means, dtype=complex)
    rows = [_weights(line) for line in lines]
    values = np.stack([(c * means.real - s * means.imag) / UNIT - t for c, s, t in rows], axis=-1)
    vectors = np.array([[c, -s] for c, s, _ in rows], dtype=float) / UNIT
    return values, sigma**2 * vectors @ vectors.T


def _below(mean, cov, upper, strict, rng):
    """P(Y1 <= u1, Y2 <= u2) for Y normal with means (n, 2) and one covariance.

    A component without variance is compared as it is, strictly where strict
    says so, because it is an integer that the bounds must treat exactly.
    """
    mean = np.atleast_2d(mean)
    upper = np.asarray(upper, dtype=float)
    spread = np.sqrt(np.diag(cov))

    def fixed(k):
        return (mean[:, k] < upper[k]) if strict[k] else (mean[:, k] <= upper[k])

    def normal(k):
        return stats.norm.cdf((upper[k] - mean[:, k]) / spread[k])

    if spread[0] == 0.0 and spread[1] == 0.0:
        return (fixed(0) & fixed(1)).astype(float)
    if spread[0] == 0.0:
        return fixed(0) * normal(1)
    if spread[1] == 0.0:
        return fixed(1) * normal(0)
    rho = cov[0, 1] / (spread[0] * spread[1])
    if abs(rho) > 1.0 - 1e-12:
        z = (upper - mean) / spread
        if rho > 0:
            return stats.norm.cdf(np.minimum(z[:, 0], z[:, 1]))
        return np.maximum(0.0, stats.norm.cdf(z[:, 0]) - stats.norm.cdf(-z[:, 1]))
    points = upper - mean
    return np.atleast_1d(stats.multivariate_normal.cdf(points, mean=np.zeros(2), cov=cov, rng=rng))


def state_probabilities(lines, means, sigma, three_state=True):
    """P(state 0, 1, 2) of windows whose mean accumulators are ``means`` (complex), shape (n, 3).

    lines are the registered ((cos1, sin1, thr1), (cos2, sin2, thr2)) and
    sigma the deviation of the accumulated I and of Q. State 1 comes from
    the bivariate normal distribution of (E1', E2'): E1 > 0 and E2 <= 0 are
    E1' >= 1 and E2' < 1, exactly, because each shift floors one line.
    State 2 comes from that of (E2', E3'), E3' = E1' + E2'. E2 > 0 is
    E2' >= 1, and E3 > 0 is E3' >= 1 + frac(E1') when both lines vary
    (floor(E1') + floor(E2') >= 1 and floor(E2') is an integer). We take the
    fractional part at its mean of one half, which moves that boundary by at
    most half a unit of E; floor_effect() bounds what that does. State 0 is
    the rest. In two-state mode only E1' counts.
    """
    means = np.atleast_1d(np.asarray(means, dtype=complex))
    rng = np.random.default_rng(CDF_SEED)
    values, cov = line_moments(lines, means, sigma)
    out = np.zeros((means.size, 3))
    if not three_state:
        out[:, 1] = _single_above(values[:, 0], cov[0, 0], 1.0)
        out[:, 0] = 1.0 - out[:, 1]
        return out
    # State 1: -E1' <= -1 and E2' < 1
    flip = np.array([[-1.0, 0.0], [0.0, 1.0]])
    out[:, 1] = _below(values @ flip.T, flip @ cov @ flip.T, (-1.0, 1.0), (False, True), rng)
    # State 2: -E2' <= -1 and -E3' <= -(1 + offset)
    varies = [cov[0, 0] > 0.0, cov[1, 1] > 0.0]
    offset = 0.5 if all(varies) else 0.0
    mix = np.array([[0.0, -1.0], [-1.0, -1.0]])
    out[:, 2] = _below(values @ mix.T, mix @ cov @ mix.T, (-1.0, -(1.0 + offset)), (False, False), rng)
    out[:, 0] = np.clip(1.0 - out[:, 1] - out[:, 2], 0.0, 1.0)
    return out


def _single_above(value, variance, bound):
    """P(X >= bound) for X normal around value, or exactly when it has no variance."""
    if variance == 0.0:
        return (np.asarray(value) >= bound).astype(float)
    return stats.norm.sf((bound - np.asarray(value)) / np.sqrt(variance))


def assignment_matrix(lines, centroids, sigma, three_state=True):
    """Row j: P(report k | prepared j) for the mean accumulators of states 0, 1 and 2."""
    return state_probabilities(lines, centroids, sigma, three_state)


def floor_effect(lines, sigma):
    """Bound on how far the half-unit step of state_probabilities() moves any entry, per window.

    The E3 boundary sits within half a unit of E of where we put it, and the
    density of E3' is at most 1 / (sqrt(2 pi) sigma_E3), so no probability
    moves by more than half that. Zero when at most one line varies, where
    the boundary is exact.
    """
    _, cov = line_moments(lines, np.zeros(1), sigma)
    if not (cov[0, 0] > 0.0 and cov[1, 1] > 0.0):
        return 0.0
    spread = np.sqrt(cov[0, 0] + 2 * cov[0, 1] + cov[1, 1])
    if spread == 0.0:
        return 1.0
    return min(1.0, 0.5 / (np.sqrt(2 * np.pi) * spread))


def window_accumulators(adc, kernels, cycles):
    """Exact accumulators (I, Q) of windows that start on a cycle boundary.

    adc is an integer array (windows, 4 cycles, 2) of ADC samples and
    kernels a complex integer array (windows, 4 cycles) of (k_I, k_Q). Each
    cycle's four products are summed, shifted right by 9 and added to
    32-bit accumulators, as the feedline does.
    """
    adc = np.asarray(adc, dtype=np.int64)
    k_i = np.asarray(kernels.real, dtype=np.int64)
    k_q = np.asarray(kernels.imag, dtype=np.int64)
    x_i = adc[..., 0]
    x_q = adc[..., 1]
    shape = (adc.shape[0], cycles, dsp.SAMPLES)
    sum_i = (x_i * k_i - x_q * k_q).reshape(shape).sum(axis=2) >> 9
    sum_q = (x_i * k_q + x_q * k_i).reshape(shape).sum(axis=2) >> 9
    wrap = 1 << dsp.ACC_W
    acc_i = (sum_i.sum(axis=1) + (wrap >> 1)) % wrap - (wrap >> 1)
    acc_q = (sum_q.sum(axis=1) + (wrap >> 1)) % wrap - (wrap >> 1)
    return acc_i, acc_q


class ThreeStateExperiment(device.ReadoutExperiment):
    """Shots of simultaneous windows with three readout points per tone.

    The grid, weights and window of the two-state experiment are kept, and
    every tone gets its two lines from the predicted centroids of its three
    states (lines_from_centroids). Window statistics take every tone of the
    feedline into account, so the small crosstalk that the fixed-point
    kernels leave between tones is in the prediction too.
    """

    def __init__(self, dev, window_cycles=32, spacing_cycles=36, weight=16384, seed=5):
        super().__init__(dev, window_cycles, spacing_cycles, weight, seed)
        self.lines = []
        for q in range(device.NUM_QUBITS):
            means = [self.window_moments(q, np.zeros(1, dtype=np.int64), np.full((1, 8), state))[0][0]
                     for state in range(3)]
            self.lines.append(lines_from_centroids(means))

    def window_phases(self, q, starts):
        """Readout-drive phases (windows, samples) of tone q for windows starting in ``starts``."""
        starts = np.asarray(starts, dtype=np.int64)
        n = np.arange(self.window_samples, dtype=np.int64)
        first = (self.acc0[q] + (4 * self.freq[q] * starts) % (1 << 32)) % (1 << 32)
        return (first[:, None] + n[None, :] * self.freq[q]) % (1 << 32)

    def window_kernels(self, q, starts):
        sin, cos = dsp.sincos_array(self.window_phases(q, starts))
        k_i, k_q = dsp.kernel_array(self.weight, 0, sin, cos)
        return k_i + 1j * k_q

    def signal(self, line, starts, states):
        """Noise-free ADC signal (windows, samples) of a feedline with its tones in ``states``."""
        total = 0
        for tone in range(device.TONES_PER_FEEDLINE):
            q = device.TONES_PER_FEEDLINE * line + tone
            points = np.array(self.device.response[q])
            mu = points[np.asarray(states)[:, tone]]
            total = total + mu[:, None] * np.exp(2j * np.pi * self.window_phases(q, starts) / 2.0**32)
        return total

    def window_moments(self, q, starts, states):
        """Mean accumulators (complex) and deviation of I and of Q of tone q's windows.

        states is (windows, 8), the state of every tone of q's feedline in
        each window, tone 0 of the feedline first. The
        per-cycle shift is a bias of half a unit and a variance of 1/12 per
        cycle, and the ADC rounding adds 1/12 to the noise variance.
        """
        line = q // device.TONES_PER_FEEDLINE
        kernels = self.window_kernels(q, starts)
        x = self.signal(line, starts, states)
        cycles = self.window_cycles
        mean = (x * kernels).sum(axis=1) / 2.0**9 - 0.5 * (1 + 1j) * cycles
        variance = ((self.device.noise_sigma**2 + 1.0 / 12) * (np.abs(kernels) ** 2).sum(axis=1) / 2.0**18
                    + cycles / 12.0)
        return mean, np.sqrt(variance)

    def predicted(self, q, starts, states):
        """P(report k) of each of tone q's windows, shape (windows, 3).

        On the experiment's frequency grid every window of a tone sees the
        same set of kernel phases, so the deviation does not change from
        window to window. We take its root mean square for all of them.
        """
        mean, spread = self.window_moments(q, starts, states)
        return state_probabilities(self.lines[q], mean, float(np.sqrt(np.mean(spread**2))))
