"""Self-checks of the fixed-point DSP model, its double references and the device model."""

import math

import numpy as np
import pytest

from rqc_model import device, dsp, reference


def random_envelope(rng, scale=23170):
    return [(int(i), int(q)) for i, q in rng.integers(-scale, scale + 1, size=(dsp.ENV_SAMPLES, 2))]


def test_tables_fit_18_bits():
    assert max(dsp.SIN_TABLE) == dsp.TRIG_K
    assert dsp.fits(max(dsp.SIN_TABLE), dsp.TRIG_W)
    assert dsp.SIN_TABLE[0] == 0 and dsp.SLOPE_TABLE[0] == 0


def test_sincos_against_math():
    rng = np.random.default_rng(1)
    phases = [int(p) for p in rng.integers(0, 1 << 32, 50000)]
    phases += [0, 1 << 30, 1 << 31, 3 << 30, (1 << 32) - 1, (1 << 30) - 1, 1 << 20]
    worst = 0.0
    for p in phases:
        s, c = dsp.sincos(p)
        assert dsp.fits(s, dsp.TRIG_W) and dsp.fits(c, dsp.TRIG_W)
        angle = 2 * math.pi * p / 2**32
        worst = max(worst, abs(s - dsp.TRIG_K * math.sin(angle)), abs(c - dsp.TRIG_K * math.cos(angle)))
    assert worst < 1.5


def test_sincos_array_matches_scalar():
    rng = np.random.default_rng(2)
    phases = rng.integers(0, 1 << 32, 20000)
    sin, cos = dsp.sincos_array(phases)
    assert all((int(s), int(c)) == dsp.sincos(int(p)) for p, s, c in zip(phases, sin, cos))


def test_quadrant_symmetry():
    for p in (0x0123_4567, 0x2FFF_FFF0, 0x1000_0010):
        s0, c0 = dsp.sincos(p)
        assert dsp.sincos(p + (1 << 30)) == (c0, -s0)
        assert dsp.sincos(p + (2 << 30)) == (-s0, -c0)
        assert dsp.sincos(p + (3 << 30)) == (-c0, s0)


def test_envelope_offset_flat_top():
    assert [dsp.envelope_offset(n, 5, 3) for n in range(8)] == [0, 1, 2, 2, 2, 2, 3, 4]
    assert [dsp.envelope_offset(n, 1, 2) for n in range(3)] == [0, 0, 0]
    assert [dsp.envelope_offset(n, 4, 0) for n in range(4)] == [0, 1, 2, 3]


def play(line, schedule, cycles):
    """schedule maps a cycle to (pulses, phases)."""
    return [line.step(*schedule.get(c, ({}, {}))) for c in range(cycles)]


def schedule_events(schedule):
    """Pulses and phase updates of a schedule in DAC sample time."""
    pulses = []
    updates = []
    for cycle, (pulse_map, phase_map) in schedule.items():
        base = 4 * (cycle + dsp.LANE_LEAD)
        for tone, p in pulse_map.items():
            pulses.append((tone, base + p.pos, p.start, p.length, p.amp, p.flat))
        for tone, increments in phase_map.items():
            updates += [(tone, base + k, inc) for k, inc in enumerate(increments) if inc]
    return pulses, updates


def test_pulse_timing_and_position():
    env = [(n + 1, -(n + 1)) for n in range(dsp.ENV_SAMPLES)]
    line = dsp.ToneLine(1, [env], freq=[0], amp=[65535])
    out = play(line, {3: ({0: dsp.PulseEvent(2, 10, 5, 65535, 0)}, {})}, 16)
    flat = [s for o in out for s in o.samples]
    playing = [n for n, s in enumerate(flat) if s != (0, 0)]
    assert playing == list(range(4 * 11 + 2, 4 * 11 + 7))
    expected_i = [round_scaled(v, 65534) for v in range(11, 16)]
    assert [flat[n][0] for n in playing] == expected_i


def round_scaled(v, gain):
    u = dsp.scale_envelope(v, gain)
    return dsp.round_line(u * dsp.TRIG_K)[0]


def test_cut_and_back_to_back():
    env = [(1000, 0)] * dsp.ENV_SAMPLES
    line = dsp.ToneLine(1, [env], freq=[0], amp=[65535])
    out = play(line, {0: ({0: dsp.PulseEvent(1, 0, 7, 65535, 0)}, {}),
                      2: ({0: dsp.PulseEvent(0, 0, 6, 65535, 0)}, {}),
                      3: ({0: dsp.PulseEvent(1, 0, 9, 65535, 0)}, {})}, 20)
    # The third pulse comes in the cycle after the second one's start, so the
    # pulse-spacing rule drops it and reports it when it reaches the lane
    cuts = [(c, o.cuts) for c, o in enumerate(out) if o.cuts]
    assert cuts == [(3, [0])]
    flat = [s for o in out for s in o.samples]
    active = [n for n, s in enumerate(flat) if s != (0, 0)]
    assert active == list(range(33, 46))


def test_frame_update_on_first_sample():
    env = [(8000, 0)] * dsp.ENV_SAMPLES
    line = dsp.ToneLine(1, [env], freq=[0], amp=[65535])
    out = play(line, {0: ({0: dsp.PulseEvent(1, 0, 8, 65535, 0)}, {0: [0, 0x4000, 0, 0]})}, 12)
    first = out[8].samples[1]
    assert first[0] == 0 and first[1] > 7000
    assert out[8].samples[0] == (0, 0)
    assert line.frame[0] == 0x4000


def test_accumulator_and_sync():
    line = dsp.ToneLine(2, freq=[5, 0x8000_0001], amp=[0, 0])
    accs = [list(line.acc) for _ in range(4) if line.step() or True]
    assert [a[0] for a in accs] == [0, 20, 40, 60]
    line.step(sync_clear=True)
    assert line.acc == [0, 0]


def check_line_against_double(tones, seed):
    rng = np.random.default_rng(seed)
    envs = [random_envelope(rng) for _ in range(tones)]
    freq = [int(f) for f in rng.integers(0, 1 << 32, tones)]
    line = dsp.ToneLine(tones, envs, freq=freq, amp=[65535] * tones)
    schedule = {}
    last_pulse = [-2] * tones
    for c in range(300):
        pulses = {}
        phases = {}
        for tone in range(tones):
            # At least two cycles apart, so the spacing rule drops nothing and
            # the double sum plays the same pulses
            if c - last_pulse[tone] >= 2 and rng.random() < 0.08:
                last_pulse[tone] = c
                pulses[tone] = dsp.PulseEvent(int(rng.integers(4)), int(rng.integers(2048)),
                                              int(rng.integers(1, 100)), 65535 // tones,
                                              int(rng.integers(0, 20)))
            if rng.random() < 0.05:
                phases[tone] = [int(x) for x in rng.integers(0, 65536, 4)]
        schedule[c] = (pulses, phases)
    out = play(line, schedule, 320)
    got = reference.line_samples(out)
    pulses, updates = schedule_events(schedule)
    ideal = reference.ideal_line(len(got), envs, freq, [65535] * tones, pulses, updates)
    assert not any(o.sat for o in out)
    assert np.count_nonzero(got) > 500
    err = np.maximum(abs(got.real - ideal.real), abs(got.imag - ideal.imag))
    return err.max()


@pytest.mark.parametrize("tones", [4, 8])
def test_two_lsb(tones):
    assert check_line_against_double(tones, tones) <= 2.0


def single_tone(freq, frame):
    env = [(32767, 0)] * dsp.ENV_SAMPLES
    line = dsp.ToneLine(1, [env], freq=[freq], amp=[65535])
    schedule = {0: ({0: dsp.PulseEvent(0, 0, 2, 65535, 4094)}, {0: [frame, 0, 0, 0]}),
                1024: ({0: dsp.PulseEvent(0, 0, 2, 65535, 4094)}, {})}
    out = play(line, schedule, 2048 + 8)
    return reference.line_samples(out)[32:32 + reference.FFT_POINTS]


def test_sfdr():
    sfdr, peak = reference.sfdr_dbc(single_tone(1001 << 19, 0x1235))
    assert peak == 1001 and sfdr >= 84.0
    sfdr, _ = reference.sfdr_dbc(single_tone(0x2DEF_D3F5, 0x0777), window="kaiser", carrier_halfwidth=20)
    assert sfdr >= 84.0


def test_sfdr_detects_a_bad_table():
    saved = list(dsp.SLOPE_TABLE)
    dsp.SLOPE_TABLE[:] = [0] * len(saved)
    try:
        sfdr, _ = reference.sfdr_dbc(single_tone(0x2DEF_D3F5, 0x0777), window="kaiser", carrier_halfwidth=20)
    finally:
        dsp.SLOPE_TABLE[:] = saved
    assert sfdr < 84.0


def test_flux_hold_and_offset():
    env = [1000 * (n + 1) for n in range(dsp.ENV_SAMPLES)]
    channel = dsp.FluxChannel(env, scale=0x4000, offset=-5)
    words = [channel.step(dsp.PulseEvent(3, 0, 3, 0x8000, 0) if c == 0 else None)[0] for c in range(12)]
    flat = [s for w in words for s in w]
    g = (0x4000 * 0x8000) >> 16
    played = [-5 + ((v * g + (1 << 14)) >> 15) for v in (1000, 2000, 3000)]
    assert flat[35:38] == played
    assert flat[38:] == [played[-1]] * (48 - 38)
    assert flat[:35] == [-5] * 35
    samples, _, _, _ = channel.step(offset=100)
    assert samples == [100 + played[-1] + 5] * 4


def test_flux_saturation():
    channel = dsp.FluxChannel([32767] * dsp.ENV_SAMPLES, scale=0x7FFF, offset=0x7000)
    outs = [channel.step(dsp.PulseEvent(0, 0, 4, 0xFFFF, 0) if c == 0 else None) for c in range(10)]
    assert outs[8][0] == [32767] * 4 and outs[8][2]


def window_run(feedline, adc, acc0, freq, windows, cycles):
    results = []
    acc = list(acc0)
    for c in range(cycles):
        out = feedline.step(adc[c] if c < len(adc) else [(0, 0)] * 4, acc, freq, 4 * c,
                            windows.get(c))
        results += [(c, r) for r in out]
        acc = [(a + 4 * f) & dsp.MASK32 for a, f in zip(acc, freq)]
    return results


def test_readout_window_timing_and_value():
    freq = [3 << 25] + [0] * 7
    weights = [[(20000, 0)] * dsp.WEIGHT_SAMPLES for _ in range(8)]
    feedline = dsp.Feedline(8, weights, rot_cos=[0x7FFF] * 8, rot_sin=[0] * 8, threshold=[0] * 8)
    cycles = 80
    adc = []
    for c in range(cycles):
        row = []
        for k in range(4):
            p = (4 * c * freq[0] + k * freq[0]) & dsp.MASK32
            row.append((round(1000 * math.cos(2 * math.pi * p / 2**32)),
                        round(1000 * math.sin(2 * math.pi * p / 2**32))))
        adc.append(row)
    windows = {2: {0: dsp.WindowEvent(pos=1, len_m1=63, wstart=0)},
               3: {1: dsp.WindowEvent(pos=0, len_m1=31, wstart=0, late=True)}}
    results = window_run(feedline, adc, [0] * 8, freq, windows, cycles)
    by_tone = {r.tone: (c, r) for c, r in results}
    c0, r0 = by_tone[0]
    last = 10 + ((1 + 64 - 1) >> 2)
    assert c0 == last + 9 and r0.time == 41
    expected = 64 * 1000 * 20000 * dsp.TRIG_K / 2**17 / 2**9
    assert abs(r0.acc_i - expected) < 0.01 * expected and abs(r0.acc_q) < 0.01 * expected
    assert r0.bit == 1
    c1, r1 = by_tone[1]
    assert c1 == 11 + 7 + 9 and (r1.acc_i, r1.acc_q, r1.bit, r1.late) == (0, 0, 0, True)


def test_device_pi_pulse_and_readout():
    dev = device.Device(seed=3, deterministic=True)
    env = [(32767, 0)] * dsp.ENV_SAMPLES
    area = device.drive_area(env, 0, 64, 0, 32768)
    dev.pi_area[0] = abs(area)
    dev.drive(0, area)
    assert dev.state(0) == 1
    dev.drive(0, area)
    assert dev.state(0) == 0
    dev.drive(0, area / 2)
    assert dev.state(0) is None
    dev.drive(0, area / 2 * np.exp(1j * np.pi))
    assert dev.state(0) == 0
    phases = np.zeros((8, 64))
    drive = np.ones((8, 64))
    samples = dev.feedline_adc(0, phases, drive, [0] * 8)
    assert samples.shape == (64, 2) and samples.max() < 2048 and samples.min() >= -2048



def test_assignment_error_matches_erfc():
    rng = np.random.default_rng(11)
    responses = []
    for q in range(device.NUM_QUBITS):
        half = (12 + 2 * q) * np.exp(1j * rng.uniform(0, 2 * np.pi))
        centre = 40 * np.exp(1j * rng.uniform(0, 2 * np.pi))
        responses.append((centre - half, centre + half))
    dev = device.Device(seed=7, response=responses, noise_sigma=150.0)
    experiment = device.ReadoutExperiment(dev)
    tones = device.TONES_PER_FEEDLINE
    weights = [[(experiment.weight, 0)] * dsp.WEIGHT_SAMPLES for _ in range(tones)]
    feedline = dsp.Feedline(tones, weights, experiment.rot_cos[:tones], experiment.rot_sin[:tones],
                            experiment.threshold[:tones])
    shots = 400
    starts = [dsp.LANE_LEAD + experiment.spacing_cycles * shot for shot in range(shots)]
    states = rng.integers(0, 2, size=(shots, tones))
    adc = {}
    for start, shot_states in zip(starts, states):
        samples = experiment.shot_adc(0, start, [int(s) for s in shot_states])
        for c in range(experiment.spacing_cycles):
            adc[start + c] = [tuple(int(x) for x in samples[4 * c + k]) for k in range(4)]
    window = dsp.WindowEvent(0, experiment.window_samples - 1, 0)
    results = []
    for cycle in range(starts[-1] + experiment.spacing_cycles + dsp.RESULT_DELAY):
        windows = {t: window for t in range(tones)} if cycle + dsp.LANE_LEAD in starts else None
        results += feedline.step(adc.get(cycle, [(0, 0)] * 4), experiment.acc(cycle)[:tones],
                                 experiment.freq[:tones], 4 * cycle, windows)
    assert len(results) == shots * tones
    bits = np.array([r.bit for r in results]).reshape(shots, tones)
    for t in range(tones):
        errors = int((bits[:, t] != states[:, t]).sum())
        predicted = experiment.error_probabilities(t, starts, states[:, t].astype(bool))
        low, high = reference.binomial_bounds(shots, predicted.mean(), 0.999)
        assert low <= errors <= high, (t, errors, predicted.sum(), low, high)
