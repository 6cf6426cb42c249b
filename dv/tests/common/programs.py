"""Test programs with their opcode tables, envelopes and calibration."""

import math
from pathlib import Path

from rqc_model import asm, device, dsp
from rqc_model.asm import OpEntry
from rqc_model.top import Calibration, Setup

CASES = Path(__file__).resolve().parents[1] / "cases"

BELL_OPCODES = {"H": 0x01, "Y90": 0x02, "YM90": 0x03, "CZ": 0x04, "MEAS": 0x10}
RESET_OPCODES = dict(BELL_OPCODES, X180=0x05)
Y90_START = 0
YM90_START = 32
X180_START = 64
X180_LENGTH = 240
DRIVE_LENGTH = 24
READOUT_LENGTH = 32
READOUT_FLAT = 96
WINDOW_DELAY = 40
WINDOW_LENGTH = 64


def cycles_per_sample(value):
    """Frequency word of a tone at ``value`` cycles per sample."""
    return int(round(value * 2**32)) & 0xFFFFFFFF


def gaussian_drive(sign, length=DRIVE_LENGTH, peak=24000, sigma=5.0):
    """Y-axis Gaussian with a small derivative term on I."""
    centre = (length - 1) / 2
    samples = []
    for n in range(length):
        x = n - centre
        shape = math.exp(-0.5 * (x / sigma) ** 2)
        derivative = -x / sigma**2 * shape
        samples.append((int(round(1500 * derivative)), int(round(sign * peak * shape))))
    return samples


def readout_drive(length=READOUT_LENGTH, level=6000):
    return [(int(level * min(1.0, (n + 1) / 8)), 0) for n in range(length)]


def drive_envelope():
    """A tone's envelope memory: Y90 at 0, Y-90 at 32, X180 at 64, zero elsewhere.

    X180 is a long, low Gaussian on the I axis with twice the Y90 area, so
    four of them on one line stay clear of saturation.
    """
    envelope = [(0, 0)] * dsp.ENV_SAMPLES
    envelope[Y90_START : Y90_START + DRIVE_LENGTH] = gaussian_drive(+1)
    envelope[YM90_START : YM90_START + DRIVE_LENGTH] = gaussian_drive(-1)
    target = 2 * sum(q for _, q in gaussian_drive(+1))
    shape = [math.exp(-0.5 * ((n - (X180_LENGTH - 1) / 2) / 40.0) ** 2) for n in range(X180_LENGTH)]
    scale = target / sum(shape)
    envelope[X180_START : X180_START + X180_LENGTH] = [(int(round(scale * value)), 0) for value in shape]
    return envelope


def flux_pulse(length=16, level=20000):
    samples = [0] * dsp.ENV_SAMPLES
    for n in range(length):
        samples[n] = int(level * math.sin(math.pi * (n + 0.5) / length) ** 0.5)
    return samples


def bell_setup():
    program = asm.assemble((CASES / "bell.asm").read_text(), BELL_OPCODES)

    table = [OpEntry() for _ in range(256)]
    drive = dict(xy_pulse_en=1, xy_len=DRIVE_LENGTH, xy_amp=0xFFFF)
    table[BELL_OPCODES["H"]] = OpEntry(xy_phase_en=1, xy_phase=0x8000, xy_start=Y90_START, **drive)
    table[BELL_OPCODES["Y90"]] = OpEntry(xy_start=Y90_START, **drive)
    table[BELL_OPCODES["YM90"]] = OpEntry(xy_start=YM90_START, **drive)
    table[BELL_OPCODES["CZ"]] = OpEntry(flux_en=1, flux_len=16, flux_amp=0x8000, flux_flat=24)
    table[BELL_OPCODES["MEAS"]] = OpEntry(
        ro_en=1,
        ro_len=READOUT_LENGTH,
        ro_amp=0xFFFF,
        ro_flat=READOUT_FLAT,
        acq_en=1,
        acq_len=WINDOW_LENGTH - 1,
        acq_delay=WINDOW_DELAY,
    )

    calibration = Calibration()
    for tone in range(16):
        calibration.tone_freq[tone] = cycles_per_sample(0.03 + 0.11 * (tone % 4) + 0.004 * (tone // 4))
        calibration.tone_amp[tone] = 0xFFFF
    for qubit in range(16):
        calibration.tone_freq[16 + qubit] = cycles_per_sample(0.02 + 0.055 * (qubit % 8) + 0.003 * (qubit // 8))
        calibration.tone_amp[16 + qubit] = 0x8000
        calibration.disc_cos[qubit] = -32767 & 0xFFFF
        calibration.disc_sin[qubit] = 0
        calibration.disc_thr[qubit] = 0
    for channel in range(16):
        calibration.flux_scale[channel] = 0x4000
        calibration.flux_offset[channel] = (37 * channel - 300) & 0xFFFF

    envelopes = {tone: drive_envelope() for tone in (0, 1)}
    readout = [(0, 0)] * dsp.ENV_SAMPLES
    readout[:READOUT_LENGTH] = readout_drive()
    envelopes.update({16: readout, 17: list(readout)})
    weights = {qubit: [(8000, 0)] * dsp.WEIGHT_SAMPLES for qubit in (0, 1)}

    return Setup(
        program=program,
        opcode_table=table,
        calibration=calibration,
        tone_envelopes=envelopes,
        flux_envelopes={0: flux_pulse()},
        weights=weights,
    )


def active_reset_setup():
    setup = bell_setup()
    setup.program = asm.assemble((CASES / "active_reset.asm").read_text(), RESET_OPCODES)
    setup.opcode_table[RESET_OPCODES["X180"]] = OpEntry(
        xy_pulse_en=1, xy_start=X180_START, xy_len=X180_LENGTH, xy_amp=0xFFFF
    )
    for tone in range(4):
        setup.tone_envelopes[tone] = drive_envelope()
        setup.tone_envelopes[16 + tone] = list(setup.tone_envelopes[16])
        setup.weights[tone] = list(setup.weights[0])
    return setup


def pi_areas(setup):
    """Per-qubit pi-pulse area such that the Y90 envelope turns by a quarter turn."""
    areas = []
    for qubit in range(16):
        envelope = setup.tone_envelopes.get(qubit, drive_envelope())
        gain = dsp.tone_gain(setup.calibration.tone_amp[qubit], 0xFFFF)
        area = device.drive_area(envelope, Y90_START, DRIVE_LENGTH, 0, gain)
        areas.append(2 * abs(area))
    return areas
