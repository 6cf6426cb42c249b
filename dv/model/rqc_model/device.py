"""Device model: three-level qubit states from drive area and noisy readout tones at the ADC port."""

import numpy as np
from scipy import special

from . import dsp, reference

NUM_QUBITS = 16
TONES_PER_FEEDLINE = 8
ADC_FULL_SCALE = (1 << (dsp.ADC_W - 1)) - 1
# 1-2 transition against the 0-1 one, as a 32-bit phase step per sample: -200 MHz at 1.44 GS/s
ANHARMONICITY = -596_523_236


def drive_area(envelope, start, length, flat, gain, frame=0, turn=0, first=0):
    """Drive area of one pulse in full-scale samples, as seen in the qubit's rotating frame.

    The carrier (accumulator and k f) is the qubit's own precession, so only
    the envelope, the effective amplitude and the frame set the area. The
    result is complex: its angle is the rotation axis in the XY plane. With
    turn, a signed 32-bit phase step per sample such as the anharmonicity,
    the area is taken in a frame that turns that much faster, which is the
    area the 1-2 transition sees. first is the pulse's first sample in that
    frame's time, so pulses at different times keep one axis.
    """
    total = 0j
    if turn == 0:
        for n in range(length + flat):
            v_i, v_q = envelope[(start + dsp.envelope_offset(n, length, flat)) % dsp.ENV_SAMPLES]
            total += complex(v_i, v_q)
    else:
        step = dsp.signed(turn, 32) / 2.0**32
        for n in range(length + flat):
            v_i, v_q = envelope[(start + dsp.envelope_offset(n, length, flat)) % dsp.ENV_SAMPLES]
            total += complex(v_i, v_q) * np.exp(-2j * np.pi * step * (first + n))
    turn_frame = np.exp(2j * np.pi * (frame & dsp.MASK16) / 2.0**16)
    return total * gain / 2.0**16 / 2.0**15 * turn_frame


def turning_envelope(amplitudes, turn, first=0):
    """Integer envelope samples A(n) e^(j 2 pi turn (first + n) / 2^32), rounded to the nearest.

    Played on the qubit's own tone, such an envelope drives the 1-2
    transition when turn is the qubit's anharmonicity.
    """
    step = dsp.signed(turn, 32) / 2.0**32
    samples = []
    for n, a in enumerate(amplitudes):
        v = complex(a) * np.exp(2j * np.pi * step * (first + n))
        samples.append((int(np.floor(v.real + 0.5)), int(np.floor(v.imag + 0.5))))
    return samples


def third_response(mu0, mu1):
    """A state-2 readout point that makes an equilateral triangle with the other two."""
    return (mu0 + mu1) / 2 + 1j * (mu1 - mu0) * np.sqrt(3.0) / 2


class Device:
    """Sixteen three-level transmons plus two multiplexed feedlines.

    Each qubit is a state vector over |0>, |1> and |2>. A drive of the 0-1
    transition turns the (|0>, |1>) pair as a Bloch vector is turned: about
    the axis given by the angle of the drive area, by pi times |area| /
    pi_area. X180, a pulse of area pi_area on the real axis, turns |0> into
    |1> and back, and leaves |2> alone. A drive of the 1-2 transition does
    the same to the (|1>, |2>) pair with pi_area_12, which defaults to
    pi_area / sqrt(2) because the transmon's 1-2 matrix element is sqrt(2)
    times its 0-1 one. A measurement gives state k with probability |a_k|^2
    and collapses onto it. With deterministic set, the most likely state is
    reported instead, the lower one on a tie.

    leakage is the probability, per qubit or for all, that a 0-1 pi pulse
    leaves the qubit in |2>. A drive by angle theta leaks with probability
    leakage times min(1, |theta| / pi), so a pulse handed over in pieces
    leaks about as often as one handed over whole. The leak draws come from
    a generator of their own (leak_seed), and none is drawn while leakage is
    zero, so with no leakage and no 1-2 drive the qubits and every random
    draw are those of the two-level model.
    """

    def __init__(self, seed=1, pi_area=None, response=None, noise_sigma=40.0,
                 deterministic=False, pi_area_12=None, anharmonicity=None, leakage=0.0,
                 leak_seed=None):
        self.rng = np.random.default_rng(seed)
        self.leak_rng = np.random.default_rng(leak_seed if leak_seed is not None else seed + 1000)
        self.pi_area = list(pi_area) if pi_area is not None else [64.0] * NUM_QUBITS
        self.pi_area_12 = (list(pi_area_12) if pi_area_12 is not None
                           else [a / np.sqrt(2.0) for a in self.pi_area])
        self.anharmonicity = (list(anharmonicity) if anharmonicity is not None
                              else [ANHARMONICITY] * NUM_QUBITS)
        self.leakage = list(leakage) if np.ndim(leakage) else [float(leakage)] * NUM_QUBITS
        points = response or [(complex(300, 0), complex(-300, 0))] * NUM_QUBITS
        self.response = [tuple(p) if len(p) == 3 else (p[0], p[1], third_response(p[0], p[1]))
                         for p in points]
        self.noise_sigma = noise_sigma
        self.deterministic = deterministic
        self.amplitude = np.zeros((NUM_QUBITS, 3), dtype=complex)
        self.amplitude[:, 0] = 1.0

    @property
    def bloch(self):
        """Bloch vectors of the (|0>, |1>) pairs."""
        a0 = self.amplitude[:, 0]
        a1 = self.amplitude[:, 1]
        overlap = np.conj(a0) * a1
        return np.stack([2 * overlap.real, 2 * overlap.imag, np.abs(a0) ** 2 - np.abs(a1) ** 2], axis=1)

    def set_state(self, qubit, excited):
        """Put a qubit in a basis state: 0, 1 (True) or 2."""
        self.amplitude[qubit] = 0.0
        self.amplitude[qubit, int(excited)] = 1.0

    def populations(self, qubit):
        return np.abs(self.amplitude[qubit]) ** 2

    def state(self, qubit):
        """Basis state if the qubit sits on one level, otherwise None."""
        for level, population in enumerate(self.populations(qubit)):
            if np.isclose(population, 1.0):
                return level
        return None

    def drive(self, qubit, area, transition=0):
        """Turn a qubit by a drive area on the 0-1 (transition 0) or the 1-2 (transition 1) transition."""
        pi_area = self.pi_area if transition == 0 else self.pi_area_12
        angle = np.pi * abs(area) / pi_area[qubit]
        if angle == 0.0:
            return
        axis = np.angle(area)
        c = np.cos(angle / 2)
        s = np.sin(angle / 2)
        low, high = self.amplitude[qubit, transition], self.amplitude[qubit, transition + 1]
        self.amplitude[qubit, transition] = c * low - 1j * np.exp(-1j * axis) * s * high
        self.amplitude[qubit, transition + 1] = -1j * np.exp(1j * axis) * s * low + c * high
        if transition == 0 and self.leakage[qubit] > 0.0:
            if self.leak_rng.random() < self.leakage[qubit] * min(1.0, angle / np.pi):
                self.set_state(qubit, 2)

    def drive_pulse(self, qubit, area, area_12):
        """Drive with one pulse whose areas at the two transitions are given.

        The pulse turns only the transition on which it is the larger share
        of a pi pulse, as a selective pulse would, so the small off-resonant
        area of a 0-1 pulse never reaches |2>. Returns the transition driven.
        """
        transition = int(abs(area_12) / self.pi_area_12[qubit] > abs(area) / self.pi_area[qubit])
        self.drive(qubit, area_12 if transition else area, transition)
        return transition

    def measure(self, qubit):
        p0, p1, p2 = self.populations(qubit)
        if self.deterministic:
            if p2 == 0.0:
                outcome = int(p1 > 0.5 and not np.isclose(p1, 0.5))
            else:
                best = max(p0, p1, p2)
                outcome = next(level for level, p in enumerate((p0, p1, p2)) if np.isclose(p, best))
        else:
            draw = self.rng.random()
            outcome = 1 if draw < p1 else 2 if draw < p1 + p2 else 0
        self.set_state(qubit, outcome)
        return outcome

    def tone_response(self, qubit, excited):
        """Readout point of a qubit's tone in state 0, 1 (True) or 2."""
        return self.response[qubit][int(excited)]

    def feedline_adc(self, line, phases, drive, states):
        """Noisy 12-bit ADC samples of one feedline.

        phases is an array (tones, samples) of 32-bit readout-drive phases
        (accumulator plus k f, no frame), drive an array of the same shape
        that is 1 where the tone's readout drive is on and 0 elsewhere, and
        states the basis state (0, 1 or 2) of each tone's qubit. Returns an
        integer array (samples, 2) of I and Q.
        """
        phases = np.asarray(phases, dtype=np.float64)
        drive = np.asarray(drive, dtype=np.float64)
        signal = np.zeros(phases.shape[1], dtype=complex)
        for tone in range(phases.shape[0]):
            qubit = TONES_PER_FEEDLINE * line + tone
            mu = self.tone_response(qubit, states[tone])
            signal += drive[tone] * mu * np.exp(2j * np.pi * phases[tone] / 2.0**32)
        noise = self.rng.normal(0.0, self.noise_sigma, size=(signal.size, 2))
        samples = np.stack([signal.real, signal.imag], axis=1) + noise
        samples = np.clip(np.floor(samples + 0.5), -ADC_FULL_SCALE - 1, ADC_FULL_SCALE)
        return samples.astype(np.int64)


def pack_adc_word(samples):
    """Pack four (I, Q) 12-bit pairs into one 96-bit feedline word."""
    word = 0
    for k, (i, q) in enumerate(samples):
        word |= ((int(q) & 0xFFF) << 12 | (int(i) & 0xFFF)) << (24 * k)
    return word


class ReadoutExperiment:
    """Shots of simultaneous windows on both feedlines with the device's noisy tones.

    Every readout tone gets a frequency on the grid of 1/128 cycles per sample,
    so tones of one feedline are orthogonal over a window of a multiple of 128
    samples. Weights are constant and real, and the discriminator of each
    qubit is rotated onto the line between its two responses with the
    threshold half way between the predicted means.
    """

    def __init__(self, dev, window_cycles=32, spacing_cycles=36, weight=16384, seed=5):
        rng = np.random.default_rng(seed)
        self.device = dev
        self.window_cycles = window_cycles
        self.spacing_cycles = spacing_cycles
        self.weight = weight
        grid = [3, 7, 12, 18, 25, 33, 42, 52]
        self.freq = [(grid[q % TONES_PER_FEEDLINE] + 9 * (q // TONES_PER_FEEDLINE)) << 25
                     for q in range(NUM_QUBITS)]
        self.acc0 = [int(a) for a in rng.integers(0, 1 << 32, NUM_QUBITS)]
        self.rot_cos = []
        self.rot_sin = []
        for q in range(NUM_QUBITS):
            mu0, mu1 = dev.response[q][:2]
            angle = -np.angle(mu1 - mu0)
            self.rot_cos.append(int(round(32767 * np.cos(angle))))
            self.rot_sin.append(int(round(32767 * np.sin(angle))))
        self.threshold = []
        for q in range(NUM_QUBITS):
            mean0, _ = self.statistics(q, 0, False)
            mean1, _ = self.statistics(q, 0, True)
            self.threshold.append(int(round((mean0 + mean1) / 2)))

    @property
    def window_samples(self):
        return self.window_cycles * dsp.SAMPLES

    def acc(self, cycle):
        return [(a + 4 * f * cycle) & dsp.MASK32 for a, f in zip(self.acc0, self.freq)]

    def phases(self, line, cycle, cycles):
        """Readout-drive phases (tones, samples) of one feedline from a cycle on."""
        t = np.arange(cycles * dsp.SAMPLES, dtype=np.int64)
        rows = []
        for tone in range(TONES_PER_FEEDLINE):
            q = TONES_PER_FEEDLINE * line + tone
            start = (self.acc0[q] + 4 * self.freq[q] * cycle) & dsp.MASK32
            rows.append((start + t * self.freq[q]) & dsp.MASK32)
        return np.array(rows)

    def shot_adc(self, line, cycle, states):
        """ADC samples (spacing_cycles * 4, 2) of one shot starting in a cycle."""
        phases = self.phases(line, cycle, self.spacing_cycles)
        drive = np.zeros(phases.shape)
        drive[:, :self.window_samples] = 1.0
        return self.device.feedline_adc(line, phases, drive, states)

    def kernels(self, q, cycle):
        line = q // TONES_PER_FEEDLINE
        phases = self.phases(line, cycle, self.window_cycles)[q % TONES_PER_FEEDLINE]
        sin, cos = dsp.sincos_array(phases)
        k_i, k_q = dsp.kernel_array(self.weight, 0, sin, cos)
        return list(zip(k_i.tolist(), k_q.tolist())), phases

    def statistics(self, q, cycle, excited):
        """Predicted mean and deviation of the discriminator value of one window."""
        kernels, phases = self.kernels(q, cycle)
        mu = self.device.tone_response(q, excited)
        response = mu * np.exp(2j * np.pi * phases / 2.0**32)
        return reference.window_statistics(kernels, response, self.device.noise_sigma,
                                           self.rot_cos[q], self.rot_sin[q], self.window_cycles)

    def error_probability(self, q, cycle, excited):
        mean, sigma = self.statistics(q, cycle, excited)
        return reference.assignment_error(mean, self.threshold[q], sigma, excited)

    def error_probabilities(self, q, starts, excited):
        """error_probability() for many windows of one tone at once."""
        starts = np.asarray(starts, dtype=np.int64)
        excited = np.asarray(excited, dtype=bool)
        n = np.arange(self.window_samples, dtype=np.int64)
        first = (self.acc0[q] + (4 * self.freq[q] * starts) % (1 << 32)) % (1 << 32)
        phases = (first[:, None] + n[None, :] * self.freq[q]) % (1 << 32)
        sin, cos = dsp.sincos_array(phases)
        k_i, k_q = dsp.kernel_array(self.weight, 0, sin, cos)
        k = k_i + 1j * k_q
        mu = np.where(excited, self.device.tone_response(q, True), self.device.tone_response(q, False))
        response = mu[:, None] * np.exp(2j * np.pi * phases / 2.0**32)
        rotation = complex(self.rot_cos[q], self.rot_sin[q])
        cycles = self.window_cycles
        acc = (response * k).sum(axis=1) / 2.0**9 - 0.5 * (1 + 1j) * cycles
        mean = (acc * rotation).real / 2.0**15 - 0.5
        variance_acc = ((self.device.noise_sigma**2 + 1.0 / 12) * (np.abs(k) ** 2).sum(axis=1) / 2.0**18
                        + cycles / 12.0)
        sigma = np.sqrt(variance_acc * abs(rotation) ** 2 / 2.0**30 + 1.0 / 12)
        distance = np.where(excited, mean - self.threshold[q], self.threshold[q] - mean)
        return 0.5 * special.erfc(distance / (sigma * np.sqrt(2.0)))
