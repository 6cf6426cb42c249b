"""Self-checks of the three-state classifier, the line routine, the assignment prediction and the three-level device."""

from fractions import Fraction

import numpy as np
import pytest
from scipy import stats

from rqc_model import device, dsp, reference, three_state

CONFIDENCE = 0.9999


def random_register(rng, width):
    """A raw register field, with the extremes of the signed range drawn often."""
    extremes = [0, 1, (1 << (width - 1)) - 1, 1 << (width - 1), (1 << width) - 1]
    if rng.random() < 0.3:
        return int(rng.choice(extremes))
    return int(rng.integers(0, 1 << width))


def random_accumulator(rng):
    if rng.random() < 0.3:
        return int(rng.choice([0, -1, 1, (1 << 31) - 1, -(1 << 31)]))
    return int(rng.integers(-(1 << 31), 1 << 31))


def scores_state(acc_i, acc_q, line1, line2):
    """Largest of the scores 0, E1 and E1 + E2, the lower state on a tie, with rational arithmetic."""
    values = []
    for rot_cos, rot_sin, threshold in (line1, line2):
        exact = Fraction(acc_i * dsp.signed(rot_cos, 16) - acc_q * dsp.signed(rot_sin, 16), 1 << 15)
        values.append(int(exact.__floor__()) - dsp.signed(threshold, 32))
    scores = [0, values[0], values[0] + values[1]]
    return scores.index(max(scores)), values


def test_classifier_is_the_largest_score():
    rng = np.random.default_rng(101)
    for _ in range(20000):
        acc_i, acc_q = random_accumulator(rng), random_accumulator(rng)
        line1 = tuple(random_register(rng, w) for w in (16, 16, 32))
        line2 = tuple(random_register(rng, w) for w in (16, 16, 32))
        state, e1, e2, e3 = dsp.classify(acc_i, acc_q, line1, line2, True)
        want, (v1, v2) = scores_state(acc_i, acc_q, line1, line2)
        assert (state, e1, e2, e3) == (want, v1, v2, v1 + v2)
        assert dsp.fits(e1, 35) and dsp.fits(e2, 35) and dsp.fits(e3, 36)
        two, f1, _, _ = dsp.classify(acc_i, acc_q, line1, line2, False)
        r, bit = dsp.discriminate(acc_i, acc_q, *line1)
        assert two == bit and f1 == r - dsp.signed(line1[2], 32)


def test_classifier_widths_at_the_extremes():
    # The largest product: I cos - Q sin = 2^47 - 2^15, then the lowest threshold
    line = (0x8000, 0x8000, 0x80000000)
    state, e1, e2, e3 = dsp.classify(-(1 << 31), (1 << 31) - 1, line, line, True)
    assert e1 == e2 == 3 * (1 << 31) - 1 and e3 == 2 * e1
    assert not dsp.fits(e1, 33) and dsp.fits(e1, 35)
    assert not dsp.fits(e3, 34) and dsp.fits(e3, 36)
    assert state == 2
    line = (0x7FFF, 0x8000, 0x7FFFFFFF)
    state, e1, _, e3 = dsp.classify(-(1 << 31), -(1 << 31), line, line, True)
    assert e1 == (-(1 << 31) * 0x7FFF - (1 << 46)) // (1 << 15) - 0x7FFFFFFF and not dsp.fits(e1, 33)
    assert state == 0


def test_tie_rule_and_specification_example():
    # The example of the specification: E1 = -1 and E2 = 1 tie at E3 = 0
    line1 = (1, 0, 0)
    line2 = (0, (-1) & 0xFFFF, 0)
    assert dsp.classify(-1, 32769, line1, line2, True) == (0, -1, 1, 0)
    shifted_sum = (-1 * 1 + 32769 * 1) >> 15
    assert shifted_sum == 1
    # E1 + E2 = 0 with E2 > 0 goes to state 0, one more goes to 2
    assert dsp.classify(-(3 << 15), 5 << 15, (1, 0, 0), (0, 0xFFFF, 2), True) == (0, -3, 3, 0)
    assert dsp.classify(-(3 << 15), 5 << 15, (1, 0, 0), (0, 0xFFFF, 1), True) == (2, -3, 4, 1)
    # E2 = 0 with E1 > 0 is state 1, E1 = 0 is state 0
    assert dsp.classify(4 << 15, 0, (1, 0, 3), (0, 0, 0), True)[0] == 1
    assert dsp.classify(4 << 15, 0, (1, 0, 4), (0, 0, 0), True)[0] == 0
    assert dsp.classify(4 << 15, 0, (1, 0, 3), (0, 0, 0xFFFFFFFF), True)[0] == 2


def test_classify_array_matches_classify():
    rng = np.random.default_rng(102)
    for _ in range(40):
        line1 = tuple(random_register(rng, w) for w in (16, 16, 32))
        line2 = tuple(random_register(rng, w) for w in (16, 16, 32))
        acc_i = np.array([random_accumulator(rng) for _ in range(300)])
        acc_q = np.array([random_accumulator(rng) for _ in range(300)])
        for mode in (False, True):
            states = dsp.classify_array(acc_i, acc_q, line1, line2, mode)
            want = [dsp.classify(int(i), int(q), line1, line2, mode)[0] for i, q in zip(acc_i, acc_q)]
            assert states.tolist() == want


def run_feedline(feedline, adc, windows, cycles):
    results = []
    for c in range(cycles):
        results += feedline.step(adc[c], [0] * 8, [0] * 8, 4 * c, windows.get(c))
    return results


def test_feedline_three_state_and_two_state_tones():
    rng = np.random.default_rng(103)
    weights = [[(int(i), int(q)) for i, q in rng.integers(-32768, 32768, size=(dsp.WEIGHT_SAMPLES, 2))]
               for _ in range(8)]
    line1 = [tuple(random_register(rng, w) for w in (16, 16, 32)) for _ in range(8)]
    line2 = [tuple(random_register(rng, w) for w in (16, 16, 32)) for _ in range(8)]
    modes = [t % 2 == 1 for t in range(8)]
    cycles = 80
    adc = [[tuple(int(x) for x in rng.integers(-2048, 2048, 2)) for _ in range(4)] for _ in range(cycles)]
    windows = {2: {t: dsp.WindowEvent(t % 4, 63 + t, 0) for t in range(8)}}
    three = dsp.Feedline(8, weights, *zip(*line1), three_state=modes, rot2_cos=[l[0] for l in line2],
                         rot2_sin=[l[1] for l in line2], threshold2=[l[2] for l in line2])
    plain = dsp.Feedline(8, weights, *zip(*line1))
    got = run_feedline(three, adc, windows, cycles)
    old = run_feedline(plain, adc, windows, cycles)
    assert len(got) == len(old) == 8
    for new, before in zip(got, old):
        want = dsp.classify(new.acc_i, new.acc_q, line1[new.tone], line2[new.tone], modes[new.tone])[0]
        assert new.state == want and new.bit == int(want == 1) and new.leaked == int(want == 2)
        assert (new.acc_i, new.acc_q, new.tone) == (before.acc_i, before.acc_q, before.tone)
        if not modes[new.tone]:
            assert new.bit == before.bit and new.state in (0, 1)


def test_muted_window_reports_state_zero():
    # Lines that put (0, 0) in state 2
    feedline = dsp.Feedline(8, three_state=[True] * 8, threshold=[(-5) & 0xFFFFFFFF] * 8,
                            threshold2=[(-3) & 0xFFFFFFFF] * 8)
    assert dsp.classify(0, 0, (0, 0, -5), (0, 0, -3), True)[0] == 2
    adc = [[(0, 0)] * 4 for _ in range(60)]
    windows = {1: {0: dsp.WindowEvent(0, 31, 0), 1: dsp.WindowEvent(0, 31, 0, late=True),
                   2: dsp.WindowEvent(0, 31, 0, gap=True)}}
    results = {r.tone: r for r in run_feedline(feedline, adc, windows, 60)}
    assert results[0].state == 2 and results[0].leaked == 1 and results[0].bit == 0
    for tone in (1, 2):
        assert (results[tone].state, results[tone].bit, results[tone].leaked) == (0, 0, 0)


# Lines from centroids

def nearest(points, centroids):
    distance = np.abs(points[:, None] - np.asarray(centroids)[None, :])
    return np.argmin(distance, axis=1), np.sort(distance, axis=1)


def test_lines_from_centroids_nearest_and_full_scale():
    rng = np.random.default_rng(104)
    for case in range(200):
        base = complex(*rng.uniform(-2e8, 2e8, 2))
        spread = 10 ** rng.uniform(2, 7)
        centroids = base + spread * (rng.normal(size=3) + 1j * rng.normal(size=3))
        lines = three_state.lines_from_centroids(centroids)
        weights = [abs(v) for line in lines for v in line[:2]]
        assert max(weights) == three_state.WEIGHT_MAX
        # One scale for both lines, set by the largest step component
        steps = (centroids[1] - centroids[0], centroids[2] - centroids[1])
        scale = three_state.WEIGHT_MAX / max(max(abs(d.real), abs(d.imag)) for d in steps)
        for (c, s, _), d in zip(lines, steps):
            assert abs(c - scale * d.real) <= 0.5 and abs(s + scale * d.imag) <= 0.5
        # Each boundary passes within one unit of its midpoint
        for (c, s, t), low, high in zip(lines, (0, 1), (1, 2)):
            middle = (centroids[low] + centroids[high]) / 2
            assert abs((c * middle.real - s * middle.imag) / 2**15 - t - 1) <= 0.5 + 1e-6
        # Points well away from every boundary get their nearest centroid
        points = base + 3 * spread * (rng.normal(size=400) + 1j * rng.normal(size=400))
        points = np.round(points.real) + 1j * np.round(points.imag)
        choice, distances = nearest(points, centroids)
        margin = (distances[:, 1] - distances[:, 0]) > 1e-3 * spread + 4
        states = dsp.classify_array(points.real.astype(np.int64), points.imag.astype(np.int64), *lines, True)
        assert (states[margin] == choice[margin]).all(), case


def test_lines_from_centroids_priors_and_errors():
    centroids = [0j, 40000 + 0j, 80000 + 0j]
    (c1, s1, t1), _ = three_state.lines_from_centroids(centroids)
    (_, _, t1_prior), _ = three_state.lines_from_centroids(centroids, sigma=20000.0, priors=(0.8, 0.1, 0.1))
    # A likelier state 0 pushes the 0-1 boundary towards state 1
    assert t1_prior > t1
    assert c1 == three_state.WEIGHT_MAX and s1 == 0
    with pytest.raises(ValueError):
        three_state.lines_from_centroids([5 + 5j] * 3)
    with pytest.raises(ValueError):
        # Centroids inside the 32-bit accumulators on the diagonal, whose threshold is past 2^31
        three_state.lines_from_centroids([(1.5e9 + 1e3 * k) * (1 + 1j) for k in range(3)])
    with pytest.raises(ValueError):
        three_state.lines_from_centroids(centroids, priors=(0.5, 0.25, 0.25))


# Assignment prediction against a Monte Carlo run of the exact classifier

def monte_carlo(lines, centroids, sigma, rng, shots, mode=True):
    counts = np.zeros((3, 3), dtype=np.int64)
    for j, mu in enumerate(centroids):
        acc_i = np.floor(mu.real + 0.5 + sigma * rng.normal(size=shots)).astype(np.int64)
        acc_q = np.floor(mu.imag + 0.5 + sigma * rng.normal(size=shots)).astype(np.int64)
        counts[j] = np.bincount(dsp.classify_array(acc_i, acc_q, *lines, mode), minlength=3)
    return counts


def check_counts(counts, predicted, shots, effect=0.0):
    for j in range(3):
        for k in range(3):
            low, high = reference.binomial_bounds(shots, predicted[j, k], CONFIDENCE)
            slack = int(np.ceil(effect * shots))
            assert low - slack <= counts[j, k] <= high + slack, (j, k, counts[j, k], predicted[j, k] * shots)


@pytest.mark.parametrize("geometry", ["triangle", "obtuse", "collinear", "close"])
def test_assignment_matrix_matches_monte_carlo(geometry):
    rng = np.random.default_rng({"triangle": 1, "obtuse": 2, "collinear": 3, "close": 4}[geometry])
    shape = {"triangle": [0, 1, 0.5 + 0.866j], "obtuse": [0, 1, 2.2 + 0.4j],
             "collinear": [0, 1, 2], "close": [0, 0.3, 0.3 + 0.2j]}[geometry]
    centroids = 2e5 * np.exp(1j * rng.uniform(0, 2 * np.pi)) * np.array(shape) + complex(3e6, -1e6)
    sigma = 6e4
    lines = three_state.lines_from_centroids(centroids)
    predicted = three_state.assignment_matrix(lines, centroids, sigma)
    assert np.allclose(predicted.sum(axis=1), 1.0)
    shots = 100000
    counts = monte_carlo(lines, centroids, sigma, rng, shots)
    effect = three_state.floor_effect(lines, sigma)
    assert effect < 1e-4
    check_counts(counts, predicted, shots)


def test_assignment_matrix_degenerate_lines():
    rng = np.random.default_rng(5)
    sigma = 3e4
    centroids = np.array([0, 4 + 3j, -2 + 9j]) * 1e4
    # A zero second line: E2 = -thr2 is fixed, so state 2 takes every point with E1 + E2 > 0
    for thr2 in (-2, -1, 0, 1, 3):
        lines = ((3000, -1000, 0), (0, 0, thr2 & 0xFFFFFFFF))
        predicted = three_state.assignment_matrix(lines, centroids, sigma)
        check_counts(monte_carlo(lines, centroids, sigma, rng, 40000), predicted, 40000)
        assert three_state.floor_effect(lines, sigma) == 0.0
        if thr2 >= 0:
            assert predicted[:, 2].max() == 0.0
        else:
            assert predicted[:, 1].max() == 0.0
    # Both lines fixed: the prediction is the classifier's state, for certain
    for thr1, thr2 in ((-1, 0), (-1, -1), (1, -1), (0, -1), (0, 0), (2, -3)):
        lines = ((0, 0, thr1 & 0xFFFFFFFF), (0, 0, thr2 & 0xFFFFFFFF))
        want = dsp.classify(0, 0, *lines, True)[0]
        assert (three_state.assignment_matrix(lines, centroids, sigma) == np.eye(3)[[want] * 3]).all()
    # Collinear steps give parallel lines
    lines = ((20000, 0, 3), (10000, 0, -7))
    check_counts(monte_carlo(lines, centroids, sigma, rng, 40000),
                 three_state.assignment_matrix(lines, centroids, sigma), 40000)
    # Two-state mode counts E1 alone
    lines = ((20000, 5000, 1), (-30000, 7000, -4))
    predicted = three_state.assignment_matrix(lines, centroids, sigma, three_state=False)
    assert predicted[:, 2].max() == 0.0
    check_counts(monte_carlo(lines, centroids, sigma, rng, 40000, mode=False), predicted, 40000)


def test_assignment_matrix_few_units_of_noise():
    """Noise of a few units of E, where a wrong step of the E3 boundary would show."""
    rng = np.random.default_rng(6)
    sigma = 1640.0
    # State 2 near state 0, so that much of the noise falls on the boundary between them
    centroids = np.array([0, 4000 + 3000j, 1500 - 2000j])
    lines = []
    for (c, s), low, high in (((80, -60), 0, 1), ((-50, 100), 1, 2)):
        middle = (centroids[low] + centroids[high]) / 2
        lines.append((c, s, int(np.floor((c * middle.real - s * middle.imag) / 2**15 + 0.5)) - 1))
    predicted = three_state.assignment_matrix(lines, centroids, sigma)
    _, cov = three_state.line_moments(lines, centroids, sigma)
    assert 3 < np.sqrt(cov[0, 0]) < 10 and 3 < np.sqrt(cov[1, 1]) < 10
    check_counts(monte_carlo(lines, centroids, sigma, rng, 40000), predicted, 40000)
    # A fixed E2 = 1 makes E3 > 0 exactly E1 >= 0, with no step
    lines = (lines[0], (0, 0, 0xFFFFFFFF))
    predicted = three_state.assignment_matrix(lines, centroids, sigma)
    check_counts(monte_carlo(lines, centroids, sigma, rng, 40000), predicted, 40000)


def test_assignment_matrix_one_unit_of_noise():
    """Noise of about one unit of E: the step of E3 shows, and its bound covers it."""
    rng = np.random.default_rng(7)
    sigma = 300.0
    centroids = np.array([0, 400 + 300j, -200 + 900j])
    lines = ((90, -30, 0), (-36, -75, -4))
    predicted = three_state.assignment_matrix(lines, centroids, sigma)
    effect = three_state.floor_effect(lines, sigma)
    assert 1e-2 < effect < 0.5
    check_counts(monte_carlo(lines, centroids, sigma, rng, 40000), predicted, 40000, effect)


def test_window_accumulators_match_the_feedline():
    rng = np.random.default_rng(106)
    cycles = 32
    weights = [[(int(i), int(q)) for i, q in rng.integers(-32768, 32768, size=(dsp.WEIGHT_SAMPLES, 2))]
               for _ in range(8)]
    freq = [int(x) for x in rng.integers(0, 1 << 32, 8)]
    feedline = dsp.Feedline(8, weights)
    adc = rng.integers(-2048, 2048, size=(cycles + 30, 4, 2))
    acc = [0] * 8
    results = []
    for c in range(cycles + 30):
        windows = {t: dsp.WindowEvent(0, 4 * cycles - 1, 0) for t in range(8)} if c == 0 else None
        results += feedline.step([tuple(int(x) for x in s) for s in adc[c]], acc, freq, 4 * c, windows)
        acc = [(a + 4 * f) & dsp.MASK32 for a, f in zip(acc, freq)]
    for result in results:
        t = result.tone
        n = np.arange(4 * cycles)
        phases = (4 * freq[t] * (dsp.LANE_LEAD + n // 4) + (n % 4) * freq[t]) % (1 << 32)
        sin, cos = dsp.sincos_array(phases)
        w = np.array(weights[t][:4 * cycles])
        k_i, k_q = dsp.kernel_array(w[:, 0], w[:, 1], sin, cos)
        samples = adc[dsp.LANE_LEAD:dsp.LANE_LEAD + cycles].reshape(1, 4 * cycles, 2)
        acc_i, acc_q = three_state.window_accumulators(samples, (k_i + 1j * k_q)[None, :], cycles)
        assert (int(acc_i[0]), int(acc_q[0])) == (result.acc_i, result.acc_q)


def responses_three(rng, qubits, side=40.0):
    out = []
    for q in range(qubits):
        centre = 30 * np.exp(1j * rng.uniform(0, 2 * np.pi))
        turn = np.exp(1j * rng.uniform(0, 2 * np.pi))
        corners = np.exp(2j * np.pi * np.arange(3) / 3) * (side + 2 * q) / np.sqrt(3)
        out.append(tuple(centre + turn * corners))
    return out


def test_experiment_prediction_matches_the_exact_model():
    """Shots through the device's noisy ADC, the exact accumulation and the exact classifier."""
    rng = np.random.default_rng(107)
    dev = device.Device(seed=108, response=responses_three(rng, device.NUM_QUBITS), noise_sigma=150.0)
    experiment = three_state.ThreeStateExperiment(dev)
    shots_per_state = 500
    shots = 3 * shots_per_state
    tones = device.TONES_PER_FEEDLINE
    states = np.stack([rng.permutation(np.repeat(np.arange(3), shots_per_state)) for _ in range(tones)], axis=1)
    starts = dsp.LANE_LEAD + experiment.spacing_cycles * np.arange(shots)
    samples = np.stack([experiment.shot_adc(0, int(s), [int(x) for x in row])[:experiment.window_samples]
                        for s, row in zip(starts, states)])
    for t in range(tones):
        kernels = experiment.window_kernels(t, starts)
        acc_i, acc_q = three_state.window_accumulators(samples, kernels, experiment.window_cycles)
        reported = dsp.classify_array(acc_i, acc_q, *experiment.lines[t], True)
        predicted = experiment.predicted(t, starts, states)
        _, spread = experiment.window_moments(t, starts, states)
        assert spread.max() / spread.min() - 1 < 1e-4
        for j in range(3):
            chosen = states[:, t] == j
            counts = np.bincount(reported[chosen], minlength=3)
            expected = predicted[chosen].mean(axis=0)
            for k in range(3):
                low, high = reference.binomial_bounds(shots_per_state, expected[k], CONFIDENCE)
                assert low <= counts[k] <= high, (t, j, k, counts[k], expected[k] * shots_per_state)


# Three-level device

def rodrigues(v, area, pi_area):
    """The two-level model's Bloch rotation, kept here as an independent reference."""
    angle = np.pi * abs(area) / pi_area
    if angle == 0.0:
        return v
    axis_angle = np.angle(area)
    axis = np.array([np.cos(axis_angle), np.sin(axis_angle), 0.0])
    return v * np.cos(angle) + np.cross(axis, v) * np.sin(angle) + axis * np.dot(axis, v) * (1 - np.cos(angle))


def test_two_level_behaviour_without_leakage():
    rng = np.random.default_rng(109)
    dev = device.Device(seed=11)
    twin = np.random.default_rng(11)
    bloch = np.tile(np.array([0.0, 0.0, 1.0]), (device.NUM_QUBITS, 1))
    for _ in range(3000):
        q = int(rng.integers(device.NUM_QUBITS))
        if rng.random() < 0.7:
            area = 64.0 * rng.uniform(0, 2) * np.exp(1j * rng.uniform(0, 2 * np.pi))
            dev.drive(q, area)
            bloch[q] = rodrigues(bloch[q], area, 64.0)
            assert np.allclose(dev.bloch[q], bloch[q], atol=1e-9)
        else:
            p_excited = (1.0 - bloch[q][2]) / 2.0
            excited = int(twin.random() < p_excited)
            assert dev.measure(q) == excited
            bloch[q] = [0.0, 0.0, -1.0 if excited else 1.0]
        assert dev.populations(q)[2] == 0.0
    # The noise stream is the two-level model's too
    drive = np.zeros((8, 16))
    drive[0] = 1.0
    samples = dev.feedline_adc(0, np.zeros((8, 16)), drive, [0] * 8)
    noise = twin.normal(0.0, dev.noise_sigma, size=(16, 2))
    assert (samples == np.floor(np.array([300.0, 0.0]) + noise + 0.5)).all()


def test_deterministic_measurement_ties():
    dev = device.Device(deterministic=True)
    dev.drive(0, 32.0)
    assert dev.measure(0) == 0
    dev.set_state(1, 1)
    dev.drive(1, dev.pi_area_12[1] / 2, transition=1)
    assert dev.measure(1) == 1
    dev.set_state(2, 1)
    dev.drive(2, dev.pi_area_12[2] * 0.6, transition=1)
    assert dev.measure(2) == 2


def test_pi_pulses_swap_levels():
    dev = device.Device(seed=3, deterministic=True)
    x01 = dev.pi_area[0]
    x12 = dev.pi_area_12[0]
    assert x12 == pytest.approx(x01 / np.sqrt(2))
    dev.drive(0, x01)
    assert dev.state(0) == 1
    dev.drive(0, x12, transition=1)
    assert dev.state(0) == 2
    # A 0-1 pulse leaves |2> alone, a 1-2 pulse leaves |0> alone
    dev.drive(0, x01)
    assert dev.state(0) == 2
    dev.drive(0, x12, transition=1)
    assert dev.state(0) == 1
    dev.drive(0, x01)
    dev.drive(0, x12, transition=1)
    assert dev.state(0) == 0
    # Superposition of 0 and 1, then 1-2: a superposition of 0 and 2
    dev.drive(0, x01 / 2)
    dev.drive(0, x12, transition=1)
    assert dev.populations(0) == pytest.approx([0.5, 0.0, 0.5])


def test_turning_envelope_drives_the_one_two_transition():
    dev = device.Device(seed=4)
    alpha = dev.anharmonicity[0]
    gain = 40000
    flat = [(20000, 0)] * 64
    turning = device.turning_envelope([20000] * 64, alpha)
    envelope = turning + [(0, 0)] * (dsp.ENV_SAMPLES - 64)
    plain = flat + [(0, 0)] * (dsp.ENV_SAMPLES - 64)
    area = device.drive_area(envelope, 0, 64, 0, gain)
    area_12 = device.drive_area(envelope, 0, 64, 0, gain, turn=alpha)
    ideal = device.drive_area(plain, 0, 64, 0, gain)
    assert abs(area_12 - ideal) < 1e-3 * abs(ideal)
    assert abs(area) < 0.2 * abs(ideal)
    # The same areas as a direct sum
    n = np.arange(64)
    direct = (np.array([complex(*v) for v in turning]) * np.exp(-2j * np.pi * dsp.signed(alpha, 32) * n / 2**32)).sum()
    assert area_12 == pytest.approx(direct * gain / 2**31)
    dev.pi_area_12[0] = abs(area_12)
    dev.set_state(0, 1)
    assert dev.drive_pulse(0, area, area_12) == 1
    assert dev.state(0) == 2
    plain_12 = device.drive_area(plain, 0, 64, 0, gain, turn=alpha)
    dev.pi_area[0] = abs(ideal)
    dev.set_state(0, 0)
    assert dev.drive_pulse(0, ideal, plain_12) == 0
    assert dev.state(0) == 1 and dev.populations(0)[2] == 0.0


def test_leakage_per_pi_pulse():
    probability = 0.05
    pulses = 4000
    dev = device.Device(seed=5, leakage=probability, leak_seed=6)
    state_before = dev.rng.bit_generator.state
    leaked = 0
    for _ in range(pulses):
        dev.set_state(3, 0)
        dev.drive(3, dev.pi_area[3])
        leaked += dev.state(3) == 2
    low, high = reference.binomial_bounds(pulses, probability, CONFIDENCE)
    assert low <= leaked <= high
    assert dev.rng.bit_generator.state == state_before
    # Half pulses leak half as often
    leaked = 0
    for _ in range(pulses):
        dev.set_state(3, 0)
        dev.drive(3, dev.pi_area[3] / 2)
        leaked += dev.populations(3)[2] == 1.0
    low, high = reference.binomial_bounds(pulses, probability / 2, CONFIDENCE)
    assert low <= leaked <= high


def test_readout_points_per_state():
    points = [(complex(100, 0), complex(-100, 0), complex(0, 150))] * device.NUM_QUBITS
    dev = device.Device(seed=7, response=points, noise_sigma=0.0)
    phases = np.zeros((8, 8))
    drive = np.zeros((8, 8))
    drive[2] = 1.0
    for state, want in enumerate(points[0]):
        states = [0] * 8
        states[2] = state
        samples = dev.feedline_adc(1, phases, drive, states)
        assert (samples == [round(want.real), round(want.imag)]).all()
    two = device.Device(response=[(complex(300, 0), complex(-300, 0))] * device.NUM_QUBITS)
    assert two.tone_response(0, 2) == pytest.approx(device.third_response(300, -300))
    assert abs(two.tone_response(0, 2) - 300) == pytest.approx(600)
