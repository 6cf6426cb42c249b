"""Three-state tones at the top: a leaking device on the pins, lines from its readout points and the registers."""

import sys
from pathlib import Path

TESTS = Path(__file__).resolve().parents[1]
for folder in ("top", "top_review"):
    if str(TESTS / folder) not in sys.path:
        sys.path.insert(0, str(TESTS / folder))

import host as hostlib  # noqa: E402
from bridge import DeviceBridge  # noqa: E402
from rqc_model import dsp  # noqa: E402
from rqc_model.device import Device  # noqa: E402
from rqc_model.three_state import lines_from_centroids  # noqa: E402
from rqc_model.top import DISC2, DISC_MODE  # noqa: E402

QUBITS = 16
# RESULT with the leaked bit, which the release 1.1 tests leave out of their 0xFF07
RESULT_MASK = 0xFF0F
DISC_MODE_ADDRESS = hostlib.CAL_SHADOW + DISC_MODE
DISC2_ADDRESS = hostlib.CAL_SHADOW + DISC2
ACTIVE_OFFSET = hostlib.CAL_ACTIVE - hostlib.CAL_SHADOW
# Each window's four-sample sum is shifted right by 9 before it is accumulated
ACCUMULATE_SHIFT = 9


class LeakyBridge(DeviceBridge):
    """The device bridge with the three-level device, a leakage probability per pi pulse and an optional relaxation.

    With ``relax`` a qubit is put back in state 0 when its readout drive
    ends, which stands in for a reset between shots, so shots are
    independent and a leaked qubit does not stay leaked for the rest of
    the run. Every measurement is kept as (sample time, qubit, state).
    """

    def __init__(self, calibration, sync_time, pi_area, seed=1, noise_sigma=40.0, leakage=0.0, relax=True):
        super().__init__(calibration, sync_time, pi_area, seed=seed, noise_sigma=noise_sigma)
        self.device = Device(seed=seed, pi_area=pi_area, noise_sigma=noise_sigma, leakage=leakage,
                             leak_seed=seed + 7919)
        self.relax = relax
        self.measurements = []

    def step(self, time, xy_words, ro_words):
        driven = list(self.driven)
        adc = super().step(time, xy_words, ro_words)
        for qubit in range(QUBITS):
            if self.driven[qubit] and not driven[qubit]:
                self.measurements.append((time, qubit, self.state[qubit]))
            if self.relax and driven[qubit] and not self.driven[qubit]:
                self.device.set_state(qubit, 0)
        return adc

    def leaked(self):
        return sum(1 for _, _, state in self.measurements if state == 2)


def samples_driven(entry):
    """Samples of an operation's window that its own readout drive covers."""
    first = entry.acq_delay
    last = entry.acq_delay + max(entry.acq_len, 31) + 1
    drive = entry.ro_len + entry.ro_flat if entry.ro_en else 0
    return max(0, min(last, drive) - first)


def window_scale(weight, samples):
    """Accumulator per unit of readout point for a constant real weight over ``samples`` driven samples.

    The kernel is the weight turned by the readout-drive phase, so a
    response in step with that phase accumulates the weight times the point
    in every sample, and each sample counts 2^-9.
    """
    return weight * samples * dsp.TRIG_K / 2.0**17 / 2.0**ACCUMULATE_SHIFT


def device_lines(response, scale):
    """(line 1, line 2) of a tone from its three readout points, seen through ``scale``."""
    return lines_from_centroids([complex(point) * scale for point in response])


def set_lines(calibration, qubit, lines, three_state=True):
    """DISC, DISC2 and the mode bit of one readout tone, as the registers hold them."""
    (cos1, sin1, thr1), (cos2, sin2, thr2) = lines
    calibration.disc_cos[qubit] = cos1 & 0xFFFF
    calibration.disc_sin[qubit] = sin1 & 0xFFFF
    calibration.disc_thr[qubit] = thr1 & 0xFFFFFFFF
    calibration.disc2_cos[qubit] = cos2 & 0xFFFF
    calibration.disc2_sin[qubit] = sin2 & 0xFFFF
    calibration.disc2_thr[qubit] = thr2 & 0xFFFFFFFF
    calibration.disc_mode[qubit] = int(three_state)


def set_device_lines(calibration, qubits, scale, device=None):
    """Lines from the device's readout points on ``qubits``, and three-state mode on them."""
    device = device or Device()
    for qubit in qubits:
        set_lines(calibration, qubit, device_lines(device.response[qubit], scale))


def lines_of(calibration, qubit):
    """((cos1, sin1, thr1), (cos2, sin2, thr2), three_state) of a readout tone, as classify() takes them."""
    return ((calibration.disc_cos[qubit], calibration.disc_sin[qubit], calibration.disc_thr[qubit]),
            (calibration.disc2_cos[qubit], calibration.disc2_sin[qubit], calibration.disc2_thr[qubit]),
            bool(calibration.disc_mode[qubit]))


def classify(calibration, qubit, acc_i, acc_q):
    line1, line2, three_state = lines_of(calibration, qubit)
    return dsp.classify(acc_i, acc_q, line1, line2, three_state)[0]


async def load_three_state(host, calibration):
    """DISC_MODE and every DISC2 into the shadow copy."""
    words = calibration.three_state_words()
    await host.write64(DISC_MODE_ADDRESS, words[DISC_MODE])
    await host.write(DISC2_ADDRESS, b"".join(words[DISC2 + 8 * qubit].to_bytes(8, "little") for qubit in range(QUBITS)))


async def read_three_state(host, active=False):
    """(DISC_MODE, [DISC2 of every tone]) of the shadow or the active window."""
    offset = ACTIVE_OFFSET if active else 0
    mode = await host.read64(DISC_MODE_ADDRESS + offset)
    data = await host.read(DISC2_ADDRESS + offset, 8 * QUBITS)
    return mode, [int.from_bytes(data[8 * qubit : 8 * qubit + 8], "little") for qubit in range(QUBITS)]


def three_state_words(calibration):
    """(DISC_MODE, [DISC2 of every tone]) as the registers should read them."""
    words = calibration.three_state_words()
    return words[DISC_MODE], [words[DISC2 + 8 * qubit] for qubit in range(QUBITS)]


def log_windows(model):
    """Keep every window result of ``model`` as a dict, in report order.

    Each entry has the report cycle, qubit, window time, accumulators,
    state, whether it was muted and the version active at the report.
    """
    log = []
    results = model._results

    def logged(line, items):
        for result in items:
            log.append(dict(cycle=model.cycle, qubit=8 * line + result.tone, time=result.time,
                            acc_i=result.acc_i, acc_q=result.acc_q, state=result.state,
                            muted=bool(result.late or result.gap), version=model.version))
        results(line, items)

    model._results = logged
    return log


def state_counts(log):
    counts = [0, 0, 0]
    for entry in log:
        if not entry["muted"]:
            counts[entry["state"]] += 1
    return counts
