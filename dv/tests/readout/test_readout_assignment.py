"""Three-by-three assignment matrix of three-state tones against the bivariate normal prediction."""

import time

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from rqc_model import device, dsp, reference, three_state
from test_readout import LINES, QUBITS, TONES, field, pack
from test_readout_three_state import ThreeStateBench, start_bench

SHOTS_PER_STATE = 2000
CONFIDENCE = 0.9999


def three_state_responses(rng):
    """Three readout points per tone: triangles of growing size, a line of three, and two obtuse ones."""
    responses = []
    for q in range(QUBITS):
        side = 26 + 3 * q
        centre = 30 * np.exp(1j * rng.uniform(0, 2 * np.pi))
        turn = np.exp(1j * rng.uniform(0, 2 * np.pi))
        if q % 8 == 3:
            shape = np.array([-1.0, 0.0, 1.0]) * side
        elif q % 8 == 6:
            shape = np.array([0.0, side, side * (1.6 + 0.5j)])
        else:
            shape = np.exp(2j * np.pi * np.arange(3) / 3) * side / np.sqrt(3)
        responses.append(tuple(centre + turn * shape))
    return responses


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def assignment_matrix(dut):
    """2,000 32-cycle windows per prepared state on every tone: each entry of its 3 x 3 assignment matrix in bounds.

    The device returns one of three noisy points per tone, and each tone's
    lines come from the predicted centroids. Each shot prepares every tone
    in a state of its own, so that every tone sees each state exactly 2,000
    times. The DUT's accumulators and states are compared bit for bit with
    an exact NumPy integration and the model's classifier. Each count of
    reports k among the windows prepared in j must lie between the 0.005%
    and 99.995% quantiles of Binomial(2,000, p) (SciPy's binom.interval at
    99.99%), where p is the mean over those windows of the probability that
    the bivariate normal distribution gives (three_state.state_probabilities).
    The count is a sum of independent trials whose variance is at most that
    binomial's, so over the 144 entries a correct design fails with a
    probability of about 1.4% at most.
    """
    began = time.monotonic()
    rng = np.random.default_rng(61)
    dev = device.Device(seed=62, response=three_state_responses(rng), noise_sigma=150.0)
    experiment = three_state.ThreeStateExperiment(dev)
    bench = ThreeStateBench(dut, 63)
    window_words = experiment.window_samples // 4
    weights = [[(experiment.weight, 0)] * 1024 for _ in range(QUBITS)]
    lines = experiment.lines
    await start_bench(bench, weights, [pair[0] for pair in lines], [pair[1] for pair in lines], experiment.freq,
                      experiment.acc0, [True] * QUBITS, weight_words=window_words)

    shots = 3 * SHOTS_PER_STATE
    states = np.stack([rng.permutation(np.repeat(np.arange(3), SHOTS_PER_STATE)) for _ in range(QUBITS)], axis=1)
    first = bench.cycle + dsp.LANE_LEAD + 2
    starts = first + experiment.spacing_cycles * np.arange(shots)
    spacing = experiment.spacing_cycles
    samples = np.zeros((LINES, shots, 4 * spacing, 2), dtype=np.int64)
    for shot in range(shots):
        for line in range(LINES):
            samples[line, shot] = experiment.shot_adc(line, int(starts[shot]),
                                                      [int(s) for s in states[shot, TONES * line:TONES * (line + 1)]])
    words = np.zeros((LINES, shots, spacing), dtype=object)
    words[:] = 0
    for line in range(LINES):
        i_part = samples[line, :, :, 0] & 0xFFF
        q_part = samples[line, :, :, 1] & 0xFFF
        lanes = (q_part << 12 | i_part).reshape(shots, spacing, 4)
        for k in range(4):
            words[line] += lanes[:, :, k].astype(object) << (24 * k)
    prepared = time.monotonic()

    # Drive the shots; only the outputs are read, the model is not stepped
    presents = set(int(start) - dsp.LANE_LEAD for start in starts)
    last = int(starts[-1]) + spacing + dsp.RESULT_DELAY + 4
    reports = []
    while bench.cycle < last:
        cycle = bench.cycle
        await FallingEdge(dut.clk)
        valid = int(dut.res_valid.value)
        if valid:
            reports.append((cycle, valid, int(dut.res_bit.value), int(dut.res_leaked.value),
                            int(dut.res_i.value), int(dut.res_q.value)))
        dut.timebase.value = bench.timebase0 + 4 * cycle
        dut.ro_acc.value = pack(bench.acc(cycle), 32)
        shot, offset = divmod(cycle - first, spacing)
        if 0 <= shot < shots:
            dut.adc_data.value = int(words[0, shot, offset]) | int(words[1, shot, offset]) << 96
        else:
            dut.adc_data.value = 0
        windows = {}
        if cycle in presents:
            time_queued = bench.timebase0 + 4 * (cycle + dsp.LANE_LEAD)
            windows = {q: dsp.WindowEvent(0, experiment.window_samples - 1, 0, first=q % TONES == 0, mask=0xFF,
                                          time=time_queued) for q in range(QUBITS)}
        bench.drive_windows(windows)
        bench.cycle += 1
    simulated = time.monotonic()

    # Expected accumulators and states, window by window
    seen = {q: {} for q in range(QUBITS)}
    for cycle, valid, bits, leaked, acc_i, acc_q in reports:
        for q in range(QUBITS):
            if valid >> q & 1:
                start = cycle - dsp.RESULT_DELAY - experiment.window_cycles + 1
                state = field(bits, 1, q) | field(leaked, 1, q) << 1
                seen[q][start] = (state, field(acc_i, 32, q, True), field(acc_q, 32, q, True))
    window_samples = experiment.window_samples
    matrices = []
    largest_effect = 0.0
    for q in range(QUBITS):
        line = q // TONES
        kernels = experiment.window_kernels(q, starts)
        want_i, want_q = three_state.window_accumulators(samples[line, :, :window_samples], kernels,
                                                         experiment.window_cycles)
        want_state = dsp.classify_array(want_i, want_q, *lines[q], True)
        if len(seen[q]) != shots or set(seen[q]) != set(int(s) for s in starts):
            bench.fail(f"tone {q}: {len(seen[q])} results for {shots} windows, or results out of their cycle W + 9")
            continue
        got = np.array([seen[q][int(s)] for s in starts])
        wrong = np.flatnonzero((got[:, 0] != want_state) | (got[:, 1] != want_i) | (got[:, 2] != want_q))
        for n in wrong[:4]:
            bench.fail(f"tone {q} window at ADC cycle {starts[n]}: (state, I, Q) {tuple(int(x) for x in got[n])}, expected "
                       f"{(int(want_state[n]), int(want_i[n]), int(want_q[n]))}")
        if wrong.size > 4:
            bench.fail(f"tone {q}: {wrong.size} windows differ from the model")
        if got[:, 0].max() > 2:
            bench.fail(f"tone {q}: state 3 reported")
        line_states = states[:, TONES * line:TONES * (line + 1)]
        predicted = experiment.predicted(q, starts, line_states)
        counts = np.zeros((3, 3), dtype=np.int64)
        expected = np.zeros((3, 3))
        for j in range(3):
            chosen = states[:, q] == j
            counts[j] = np.bincount(got[chosen, 0].astype(np.int64), minlength=3)[:3]
            expected[j] = predicted[chosen].mean(axis=0)
        sigma = float(experiment.window_moments(q, starts[:1], line_states[:1])[1][0])
        effect = three_state.floor_effect(lines[q], sigma) * SHOTS_PER_STATE
        if effect > 0.05:
            bench.fail(f"tone {q}: the E3 step may move an entry by {effect:.3f} counts")
        largest_effect = max(largest_effect, effect)
        rows = []
        for j in range(3):
            for k in range(3):
                low, high = reference.binomial_bounds(SHOTS_PER_STATE, expected[j, k], CONFIDENCE)
                rows.append(f"{counts[j, k]:4d} ({expected[j, k] * SHOTS_PER_STATE:6.1f}, {low}-{high})")
                if not low <= counts[j, k] <= high:
                    bench.fail(f"tone {q}: {counts[j, k]} of {SHOTS_PER_STATE} windows prepared in {j} report {k}, "
                               f"predicted {expected[j, k] * SHOTS_PER_STATE:.1f}, {CONFIDENCE:.2%} bounds {low} to {high}")
        dut._log.info("tone %2d prepared 0: %s | 1: %s | 2: %s", q, "  ".join(rows[0:3]), "  ".join(rows[3:6]),
                      "  ".join(rows[6:9]))
        matrices.append(counts)
    off_diagonal = sum(int(m.sum() - np.trace(m)) for m in matrices)
    dut._log.info("%d of %d windows misassigned; the E3 step moves no entry by more than %.2g counts", off_diagonal,
                  QUBITS * shots, largest_effect)
    dut._log.info("%.0f s to prepare, %.0f s to simulate, %.0f s to check", prepared - began,
                  simulated - prepared, time.monotonic() - simulated)
    bench.finish("assignment matrix")
