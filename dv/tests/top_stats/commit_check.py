"""Random calibration versions for the commit test."""

import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_power"))

from flux_filters import line_stages  # noqa: E402
from rqc_model.asm import OpEntry  # noqa: E402
from rqc_model.filter import SECTIONS, TAPS, coefficients_from_line  # noqa: E402
from rqc_model.top import Calibration  # noqa: E402

PULSE_OP = 0x50
MEASURE_OP = 0x51
READOUT_QUBITS = (0, 8)
WINDOW_LENGTH = 64
WINDOW_DELAY = 40
MEASURE_WAIT = 40
READOUT_FREQ = {0: 0.071, 8: 0.137}
ENVELOPE_STARTS = (0, 32)
ENVELOPE_LENGTH = 24
# Flux pulses: one that returns to zero and one that ends on a level the channel holds
FLUX_STARTS = (0, 16)
FLUX_LENGTH = 16
# Channels whose filter registers one version writes
FILTER_WRITES = (0, 3)
DISABLED = (0, (0,) * TAPS, ((0, 0),) * SECTIONS)
# A three-state version puts each readout tone in three-state mode with these
# odds and draws its second line. Windows accumulate about 2.6e5 from a
# readout point, so thresholds of that size move where each point falls.
THREE_STATE_SHARE = 0.6
SECOND_THRESHOLD = 1 << 18
DISC_MODE = 0x610
DISC2 = 0x680


def flux_envelope():
    samples = [0] * FLUX_LENGTH * 2
    for n in range(FLUX_LENGTH):
        samples[n] = 16000 * n * (FLUX_LENGTH - 1 - n) * 4 // (FLUX_LENGTH - 1) ** 2
        samples[FLUX_LENGTH + n] = 12000 * (n + 1) // FLUX_LENGTH
    return samples


def filter_setting(rng, enabled=False):
    """(enable, taps, sections) as the registers hold them: off, the identity, or a line's correction.

    Time constants stay within 2 us, so that a commit that waits for a
    settling channel waits at most about 9,000 cycles, and most stay within
    300 ns to keep the waits short.
    """
    kind = rng.random()
    if kind < 0.1 and not enabled:
        return (0,) + DISABLED[1:]
    if kind < 0.2:
        return (1, (0x4000,) + (0,) * (TAPS - 1), ((0, 0),) * SECTIONS)
    stages = line_stages(rng, 2000.0 if rng.random() < 0.15 else 300.0)[: rng.randint(1, 2)]
    fir = [1.0, rng.uniform(-0.06, 0.06), rng.uniform(-0.03, 0.03)] if rng.random() < 0.5 else None
    taps, sections = coefficients_from_line(stages, fir)
    return (1, tuple(taps), tuple(sections))


@dataclass
class Version:
    """One calibration version: what the host wrote to the shadow copy before the copy."""

    number: int
    tone_freq: list = field(default_factory=lambda: [0] * 16)
    tone_amp: list = field(default_factory=lambda: [0] * 16)
    pulse: OpEntry = None
    measure: OpEntry = None
    disc: dict = field(default_factory=dict)
    # Every channel's filter as the shadow copy holds it, and the channels whose registers this version writes
    filters: list = field(default_factory=lambda: [DISABLED] * 16)
    written: int = 0
    # Three-state mode and second line per readout tone, empty in a release 1.1 version
    disc_mode: dict = field(default_factory=dict)
    disc2: dict = field(default_factory=dict)

    def apply_filters(self, calibration):
        for channel, (enable, taps, sections) in enumerate(self.filters):
            calibration.filter_enable[channel] = enable
            calibration.filter_taps[channel] = [tap & 0xFFFF for tap in taps]
            calibration.filter_sections[channel] = [(pole, gain & 0xFFFF) for pole, gain in sections]

    def register_words(self):
        """{offset in the calibration window: value} of the registers this test varies."""
        words = {}
        for tone in range(16):
            words[8 * tone] = self.tone_freq[tone] | self.tone_amp[tone] << 32
        for qubit, (cos, sin, threshold) in self.disc.items():
            words[0x180 + 8 * qubit] = (cos & 0xFFFF) | (sin & 0xFFFF) << 16 | (threshold & 0xFFFFFFFF) << 32
        if self.disc_mode:
            words[DISC_MODE] = sum(mode << qubit for qubit, mode in self.disc_mode.items())
        for qubit, (cos, sin, threshold) in self.disc2.items():
            words[DISC2 + 8 * qubit] = (cos & 0xFFFF) | (sin & 0xFFFF) << 16 | (threshold & 0xFFFFFFFF) << 32
        calibration = Calibration()
        self.apply_filters(calibration)
        for channel in range(16):
            if self.written >> channel & 1:
                words.update(calibration.filter_words(channel))
        return words


def tail_channels(filters, pulsed):
    """Pulsed channels whose filter is enabled with a section that is on, so that every pulse leaves a tail."""
    return [channel for channel in pulsed if filters[channel][0] and any(gain for _, gain in filters[channel][2])]


def write_tail_channel(rng, version, active, pulsed):
    """Make ``version`` write at least one channel whose tail runs under the ``active`` version.

    Returns the channels of ``version.written`` that have such a tail, which
    is empty only when no pulsed channel has one.
    """
    channels = tail_channels(active.filters, pulsed)
    if channels and not any(version.written >> channel & 1 for channel in channels):
        channel = rng.choice(channels)
        version.filters[channel] = filter_setting(rng)
        version.written |= 1 << channel
    return [channel for channel in channels if version.written >> channel & 1]


def frequency_word(cycles_per_sample):
    return int(round(cycles_per_sample * 2**32)) & 0xFFFFFFFF


def random_version(rng, number, previous=None, pulsed=range(16), states=None):
    """Values far enough from the previous version's that a pulse tells them apart.

    The filters written are mostly those of ``pulsed`` channels, whose tails
    can still run when the commit comes. With ``states``, a generator of its
    own, the version also draws the mode and second line of the readout
    tones, so the draws from ``rng`` are those of a version without them.
    """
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
        flux_en=1,
        flux_start=rng.choice(FLUX_STARTS),
        flux_len=FLUX_LENGTH,
        flux_amp=rng.randint(0x4000, 0xFFFF),
        flux_flat=rng.randint(0, 12),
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
    # The first version enables the filters of the pulsed channels, and each later one rewrites some
    if previous is None:
        version.filters = [DISABLED] * 16
        for channel in pulsed:
            version.filters[channel] = filter_setting(rng, enabled=True)
            version.written |= 1 << channel
    else:
        version.filters = list(previous.filters)
        for _ in range(rng.randint(*FILTER_WRITES)):
            channel = rng.choice(list(pulsed)) if rng.random() < 0.7 else rng.randrange(16)
            version.filters[channel] = filter_setting(rng)
            version.written |= 1 << channel
    if states is not None:
        draw_three_state(states, version)
    return version


def draw_three_state(rng, version):
    """Mode and a new second line for each readout tone, the line at any angle."""
    for qubit in READOUT_QUBITS:
        version.disc_mode[qubit] = int(rng.random() < THREE_STATE_SHARE)
        angle = rng.uniform(0, 2 * math.pi)
        version.disc2[qubit] = (
            int(round(32767 * math.cos(angle))),
            int(round(32767 * math.sin(angle))),
            rng.randint(-SECOND_THRESHOLD, SECOND_THRESHOLD),
        )
