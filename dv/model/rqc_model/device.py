"""Device model: qubit states from drive area and noisy readout tones at the ADC port."""

import numpy as np
from scipy import special

from . import dsp, reference

NUM_QUBITS = 16
TONES_PER_FEEDLINE = 8
ADC_FULL_SCALE = (1 << (dsp.ADC_W - 1)) - 1


def drive_area(envelope, start, length, flat, gain, frame=0):
    """Drive area of one pulse in full-scale samples, as seen in the qubit's rotating frame.

    The carrier (accumulator and k f) is the qubit's own precession, so only
    the envelope, the effective amplitude and the frame set the area. The
    result is complex: its angle is the rotation axis in the XY plane.
    """
    total = 0j
    for n in range(length + flat):
        v_i, v_q = envelope[(start + dsp.envelope_offset(n, length, flat)) % dsp.ENV_SAMPLES]
        total += complex(v_i, v_q)
    turn = np.exp(2j * np.pi * (frame & dsp.MASK16) / 2.0**16)
    return total * gain / 2.0**16 / 2.0**15 * turn


class Device:
    """Sixteen qubits as Bloch vectors plus two multiplexed feedlines.

    A pulse rotates its qubit about the axis given by the angle of its drive
    area, by pi times |area| / pi_area. X180, a pulse of area pi_area on the
    real axis, turns |0> into |1> and back. Any other area leaves a Bloch
    vector between the poles, and a measurement gives |1> with probability
    (1 - z) / 2 and collapses the vector onto the pole it reports. With
    deterministic set, the nearest pole is reported instead (ground on a tie).
    """

    def __init__(self, seed=1, pi_area=None, response=None, noise_sigma=40.0,
                 deterministic=False):
        self.rng = np.random.default_rng(seed)
        self.pi_area = list(pi_area) if pi_area is not None else [64.0] * NUM_QUBITS
        self.response = response or [(complex(300, 0), complex(-300, 0))] * NUM_QUBITS
        self.noise_sigma = noise_sigma
        self.deterministic = deterministic
        self.bloch = np.tile(np.array([0.0, 0.0, 1.0]), (NUM_QUBITS, 1))

    def set_state(self, qubit, excited):
        self.bloch[qubit] = [0.0, 0.0, -1.0 if excited else 1.0]

    def state(self, qubit):
        """Basis state if the qubit sits on a pole, otherwise None."""
        z = self.bloch[qubit][2]
        if np.isclose(z, 1.0):
            return 0
        if np.isclose(z, -1.0):
            return 1
        return None

    def drive(self, qubit, area):
        angle = np.pi * abs(area) / self.pi_area[qubit]
        if angle == 0.0:
            return
        axis_angle = np.angle(area)
        axis = np.array([np.cos(axis_angle), np.sin(axis_angle), 0.0])
        v = self.bloch[qubit]
        rotated = (v * np.cos(angle) + np.cross(axis, v) * np.sin(angle)
                   + axis * np.dot(axis, v) * (1 - np.cos(angle)))
        self.bloch[qubit] = rotated

    def measure(self, qubit):
        z = self.bloch[qubit][2]
        p_excited = (1.0 - z) / 2.0
        if self.deterministic:
            excited = p_excited > 0.5 and not np.isclose(p_excited, 0.5)
        else:
            excited = self.rng.random() < p_excited
        self.set_state(qubit, excited)
        return int(excited)

    def tone_response(self, qubit, excited):
        return self.response[qubit][1 if excited else 0]

    def feedline_adc(self, line, phases, drive, states):
        """Noisy 12-bit ADC samples of one feedline.

        phases is an array (tones, samples) of 32-bit readout-drive phases
        (accumulator plus k f, no frame), drive an array of the same shape
        that is 1 where the tone's readout drive is on and 0 elsewhere, and
        states the basis state of each tone's qubit. Returns an integer array
        (samples, 2) of I and Q.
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
            mu0, mu1 = dev.response[q]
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
