"""Device in the loop: DAC words in, ADC words out, one cycle at a time."""

import numpy as np

from rqc_model import dsp
from rqc_model.device import Device, pack_adc_word

TWO_PI = 2.0 * np.pi
PHASE_SCALE = 2.0**32
# A full-scale tone sample is about v g / 2^16, and drive areas are v g / 2^31.
AREA_PER_DAC = 4.0 / dsp.TRIG_K
READOUT_ON = 50.0


class DeviceBridge:
    """Demodulates each line at its qubits' frequencies and drives the device model.

    The bridge sees only the converter buses and the calibration it loaded.
    Phases follow the accumulators, which read zero at the SYNC cycle, so a
    qubit's rotating frame is ``f (t - t_sync)``. Every cycle each XY line is
    demodulated at its four tones and the result turns the qubit by that
    cycle's share of the drive area. A readout tone counts as driven while
    its demodulated amplitude exceeds a threshold, its qubit is measured when
    the drive comes on, and the feedline returns that state's response.
    """

    def __init__(self, calibration, sync_time, pi_area, seed=1, noise_sigma=40.0):
        self.device = Device(seed=seed, pi_area=pi_area, noise_sigma=noise_sigma)
        self.freq = np.array([value & 0xFFFFFFFF for value in calibration.tone_freq], dtype=np.float64)
        self.sync_time = sync_time
        self.driven = [False] * 16
        self.state = [0] * 16

    def phases(self, tones, time):
        offsets = np.arange(4, dtype=np.float64) + (time - self.sync_time)
        return np.mod(np.outer(self.freq[tones], offsets), PHASE_SCALE)

    def step(self, time, xy_words, ro_words):
        """Take one cycle of DAC words (first sample at ``time``); return the two ADC words."""
        for line, word in enumerate(xy_words):
            if not word:
                continue
            samples = np.array([complex(i, q) for i, q in dsp.unpack_complex_word(word)])
            tones = list(range(4 * line, 4 * line + 4))
            carriers = np.exp(-1j * TWO_PI * self.phases(tones, time) / PHASE_SCALE)
            for index, qubit in enumerate(tones):
                area = (samples * carriers[index]).sum() * AREA_PER_DAC
                if abs(area) > 1e-9:
                    self.device.drive(qubit, area)

        adc = []
        for line, word in enumerate(ro_words):
            tones = list(range(16 + 8 * line, 24 + 8 * line))
            phases = self.phases(tones, time)
            samples = np.array([complex(i, q) for i, q in dsp.unpack_complex_word(word)])
            drive = np.zeros((8, 4))
            for tone in range(8):
                qubit = 8 * line + tone
                level = abs((samples * np.exp(-1j * TWO_PI * phases[tone] / PHASE_SCALE)).sum())
                on = bool(word) and level > READOUT_ON
                if on and not self.driven[qubit]:
                    self.state[qubit] = self.device.measure(qubit)
                self.driven[qubit] = on
                drive[tone, :] = 1.0 if on else 0.0
            states = self.state[8 * line : 8 * line + 8]
            adc.append(pack_adc_word(self.device.feedline_adc(line, phases, drive, states)))
        return adc
