"""Feedline samples from the device model for measurement outcomes chosen by the test."""

import numpy as np

from rqc_model.device import Device, pack_adc_word

PHASE_SCALE = 1 << 32
# Readout tones on a grid of 1/64 cycles per sample, so the tones of a feedline
# are orthogonal over the 64-sample windows of these tests.
GRID = 64
READOUT_BINS = (5, 13, 21, 29, 37, 45, 53, 61)


def readout_frequency(qubit):
    return READOUT_BINS[qubit % 8] * PHASE_SCALE // GRID


class ChosenReadout:
    """Stands in for the device bridge with a fixed outcome per window.

    ``expect(qubit, first, length, state)`` says that the window of ``qubit``
    over samples ``first`` to ``first + length - 1`` sees the response of
    ``state``. The readout tone is driven over exactly those samples, with
    the phase of its readout-drive accumulator, which reads zero at the SYNC.
    """

    def __init__(self, sync_time, seed=1, noise_sigma=40.0):
        self.device = Device(seed=seed, noise_sigma=noise_sigma)
        self.sync_time = sync_time
        self.freq = np.array([readout_frequency(qubit) for qubit in range(16)], dtype=np.float64)
        self.spans = []

    def expect(self, qubit, first, length, state):
        self.spans.append((qubit, first, first + length, state))

    def step(self, time, xy_words, ro_words):
        times = np.arange(4) + time
        adc = []
        for line in range(2):
            phases = np.zeros((8, 4))
            drive = np.zeros((8, 4))
            states = [0] * 8
            for tone in range(8):
                qubit = 8 * line + tone
                phases[tone] = np.mod(self.freq[qubit] * (times - self.sync_time), PHASE_SCALE)
                for span_qubit, first, end, state in self.spans:
                    if span_qubit == qubit and first < time + 4 and time < end:
                        drive[tone] = (times >= first) & (times < end)
                        states[tone] = state
            adc.append(pack_adc_word(self.device.feedline_adc(line, phases, drive, states)))
        return adc
