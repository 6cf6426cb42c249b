"""Random calibration versions for the commit test."""

import math
from dataclasses import dataclass, field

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
