from dataclasses import replace

from rqc_model import asm, dsp
from rqc_model.asm import OpEntry
from rqc_model.filter import FluxFilter, coefficients_from_line
from rqc_model.timeline import REBASE_LEAD
from rqc_model.top import Calibration, Setup, TopModel

SYNC_CYCLE = 1000
RUN_CYCLE = 1100
CURSOR_START = 4 * (RUN_CYCLE + REBASE_LEAD)
PULSE_CYCLE = RUN_CYCLE + REBASE_LEAD
CHANNEL = 2
OFFSET = 1200
FLUX_OP = 0x40
TAIL = [(0.05, 20.0), (-0.03, 60.0)]


def flat_envelope(level=16000):
    samples = [0] * dsp.ENV_SAMPLES
    samples[:8] = [level] * 8
    return samples


def filtered_calibration(channels=(CHANNEL,), offset=OFFSET):
    calibration = Calibration()
    taps, sections = coefficients_from_line(TAIL)
    for channel in range(16):
        calibration.flux_scale[channel] = 0x4000
        calibration.flux_offset[channel] = offset & 0xFFFF
        calibration.filter_taps[channel] = list(taps)
        calibration.filter_sections[channel] = list(sections)
        calibration.filter_enable[channel] = int(channel in channels)
    return calibration


def flux_setup(calibration, program=None):
    program = program or f"QBUNDLE 1, wait 0\n FLUX 0x{1 << CHANNEL:04x}\nHALT"
    table = [OpEntry() for _ in range(256)]
    table[FLUX_OP] = OpEntry(flux_en=1, flux_len=8, flux_amp=0xFFFF, flux_flat=40)
    return Setup(
        program=asm.assemble(program, {"FLUX": FLUX_OP}),
        opcode_table=table,
        calibration=calibration,
        flux_envelopes={channel: flat_envelope() for channel in range(16)},
    )


def run(calibration, end=PULSE_CYCLE + 300, commits=(), reset=None, program=None):
    model = TopModel(flux_setup(calibration, program), sync_cycle=SYNC_CYCLE)
    for cycle, new in commits:
        model.commit(cycle, new, model.table, 2)
    if reset is not None:
        model.core_reset(reset)
    return model.run(CURSOR_START, end_cycle=end)


def words(expected, channel, first, last):
    return [[dsp.signed(expected.dac_word("flux", channel, cycle) >> (16 * k), 16) for k in range(4)]
            for cycle in range(first, last + 1)]


def flat(values):
    return [sample for word in values for sample in word]


def settled(calibration, channel, x):
    setting = calibration.filter_setting(channel)
    return FluxFilter(setting[1], setting[2]).settled_value(x)


def test_filtered_pulse_is_the_filter_of_the_plain_one():
    plain = run(filtered_calibration(channels=()))
    filtered = run(filtered_calibration())
    first, last = SYNC_CYCLE, PULSE_CYCLE + 300
    x = flat(words(plain, CHANNEL, first, last))
    setting = filtered_calibration().filter_setting(CHANNEL)
    reference = FluxFilter(setting[1], setting[2])
    reference.load(OFFSET)
    y, _ = reference.run(x)
    assert flat(words(filtered, CHANNEL, first, last)) == y
    assert y[4 * (PULSE_CYCLE - first)] != OFFSET
    assert y[4 * (PULSE_CYCLE - first) - 1] == settled(filtered_calibration(), CHANNEL, OFFSET)
    for channel in (0, 5):
        assert words(filtered, channel, first, last) == words(plain, channel, first, last)


def test_settling_follows_the_tail():
    filtered = run(filtered_calibration(), end=PULSE_CYCLE + 2000)
    assert filtered.settling(PULSE_CYCLE - 1) == 0
    assert filtered.settling(PULSE_CYCLE) == 1 << CHANNEL
    cleared = next(cycle for cycle in range(PULSE_CYCLE, PULSE_CYCLE + 2000) if not filtered.settling(cycle))
    end = PULSE_CYCLE + 12
    setting = filtered_calibration().filter_setting(CHANNEL)
    assert cleared <= end + FluxFilter(setting[1], setting[2]).settle_bound()
    assert all(not filtered.settling(cycle) for cycle in range(cleared, PULSE_CYCLE + 2000))


def test_offset_commit_on_a_disabled_channel_shows_from_s_plus_3():
    new = filtered_calibration(channels=(), offset=-800)
    active = RUN_CYCLE - 20
    expected = run(filtered_calibration(channels=()), commits=[(active, new)], program="HALT")
    assert expected.dac_word("flux", CHANNEL, active) == (OFFSET & 0xFFFF) * 0x0001_0001_0001_0001
    assert expected.dac_word("flux", CHANNEL, active + 1) == (-800 & 0xFFFF) * 0x0001_0001_0001_0001


def test_offset_commit_on_an_enabled_channel_steps_x_at_s_plus_7():
    old = filtered_calibration()
    new = replace(filtered_calibration(offset=-800))
    active = RUN_CYCLE - 50
    expected = run(old, commits=[(active, new)], program="HALT", end=RUN_CYCLE + 200)
    held = settled(old, CHANNEL, OFFSET)
    for cycle in range(active - 2, active + 5):
        assert words(expected, CHANNEL, cycle, cycle) == [[held] * 4]
    assert words(expected, CHANNEL, active + 5, active + 5) != [[held] * 4]
    assert words(expected, CHANNEL, RUN_CYCLE + 150, RUN_CYCLE + 150) == [[settled(new, CHANNEL, -800)] * 4]


def test_enabling_commit_loads_the_settled_value():
    old = filtered_calibration(channels=())
    old.filter_taps[CHANNEL] = [0x3000] + [0] * 7
    new = filtered_calibration(channels=(CHANNEL,))
    new.filter_taps[CHANNEL] = [0x3000] + [0] * 7
    active = RUN_CYCLE - 40
    expected = run(old, commits=[(active, new)], program="HALT", end=RUN_CYCLE + 40)
    assert words(expected, CHANNEL, active, active) == [[OFFSET] * 4]
    for cycle in range(active + 1, RUN_CYCLE + 40):
        assert words(expected, CHANNEL, cycle, cycle) == [[(0x3000 * OFFSET + (1 << 13)) >> 14] * 4]
    assert not any(expected.settling(cycle) for cycle in range(SYNC_CYCLE, RUN_CYCLE + 40))


def test_disabling_commit_shows_x_from_s_plus_3():
    old = filtered_calibration()
    old.filter_taps[CHANNEL] = [0x3000] + [0] * 7
    new = filtered_calibration(channels=())
    active = RUN_CYCLE - 40
    expected = run(old, commits=[(active, new)], program="HALT", end=RUN_CYCLE + 40)
    assert words(expected, CHANNEL, active, active) == [[(0x3000 * OFFSET + (1 << 13)) >> 14] * 4]
    assert words(expected, CHANNEL, active + 1, active + 1) == [[OFFSET] * 4]


def test_core_reset_in_a_tail_shows_the_settled_offset():
    calibration = filtered_calibration()
    reset = PULSE_CYCLE + 30
    expected = run(calibration, reset=None, end=reset - 1)
    model = TopModel(flux_setup(calibration), sync_cycle=SYNC_CYCLE)
    model.run(CURSOR_START, end_cycle=reset - 1)
    model.core_reset(reset)
    model.step_to(reset + 40)
    assert expected.settling(reset - 1) == 1 << CHANNEL
    held = settled(calibration, CHANNEL, OFFSET)
    stream = model.dac["flux"][CHANNEL]
    for cycle in range(reset, reset + 40):
        assert stream[cycle - SYNC_CYCLE] == (held & 0xFFFF) * 0x0001_0001_0001_0001
    assert model.filter_settling[-1] == 0


def test_output_clamp_sets_sat():
    calibration = filtered_calibration(offset=12000)
    calibration.filter_taps[CHANNEL] = [0x7FFF] + [0] * 7
    expected = run(calibration)
    assert expected.sat_lines == 1 << (6 + CHANNEL)
    assert "SAT" in expected.errors
    assert words(expected, CHANNEL, PULSE_CYCLE + 4, PULSE_CYCLE + 4) == [[32767] * 4]


def test_commit_of_a_dirty_channel_in_its_tail_is_a_fault():
    old = filtered_calibration()
    new = filtered_calibration()
    new.filter_taps[CHANNEL] = [0x3000] + [0] * 7
    early = run(old, commits=[(PULSE_CYCLE + 40, new)], end=PULSE_CYCLE + 2000)
    assert early.commit_faults == [(PULSE_CYCLE + 40, 1 << CHANNEL)]
    late = run(old, commits=[(PULSE_CYCLE + 1500, new)], end=PULSE_CYCLE + 2000)
    assert late.commit_faults == []
    held = OFFSET + dsp.flux_scaled(16000, dsp.flux_gain(0x4000, 0xFFFF))
    assert words(late, CHANNEL, PULSE_CYCLE + 1501, PULSE_CYCLE + 1501) == [[(0x3000 * held + (1 << 13)) >> 14] * 4]
    other = filtered_calibration()
    other.flux_offset[5] = 99
    clean = run(old, commits=[(PULSE_CYCLE + 40, other)], end=PULSE_CYCLE + 100)
    assert clean.commit_faults == []


def test_written_commit_waits_for_the_dirty_tail_only():
    old = filtered_calibration()
    new = filtered_calibration()
    new.filter_taps[CHANNEL] = [0x3000] + [0] * 7
    model = TopModel(flux_setup(old), sync_cycle=SYNC_CYCLE)
    model.commit_written(PULSE_CYCLE + 30, new, model.table, 2)
    expected = model.run(CURSOR_START, end_cycle=PULSE_CYCLE + 2000)
    (version, start), = model.copy_starts
    assert version == 2 and start > PULSE_CYCLE + 31
    # FILTER_SETTLING lags the settled state by a cycle, and the copy waits for it
    assert not expected.settling(start - 1) >> CHANNEL & 1 and expected.settling(start - 2) >> CHANNEL & 1
    assert expected.settling_register(start) == 0 and expected.settling_register(start - 1)
    assert expected.commit_faults == []

    other = filtered_calibration()
    other.flux_offset[5] = 99
    model = TopModel(flux_setup(old), sync_cycle=SYNC_CYCLE)
    model.commit_written(PULSE_CYCLE + 30, other, model.table, 2)
    model.run(CURSOR_START, end_cycle=PULSE_CYCLE + 100)
    assert model.copy_starts == [(2, PULSE_CYCLE + 31)]


def test_a_section_derivation_holds_the_copy():
    other = filtered_calibration()
    other.flux_offset[5] = 99
    model = TopModel(flux_setup(filtered_calibration()), sync_cycle=SYNC_CYCLE)
    model.section_written(PULSE_CYCLE + 29)
    model.commit_written(PULSE_CYCLE + 30, other, model.table, 2)
    model.run(CURSOR_START, end_cycle=PULSE_CYCLE + 100)
    assert model.copy_starts == [(2, PULSE_CYCLE + 29 + 12)]
