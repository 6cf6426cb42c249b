import pytest

import programs
from rqc_model import asm, device, dsp
from rqc_model.issue import EV_PHASE, EV_PULSE
from rqc_model.timeline import REBASE_LEAD
from rqc_model.top import Calibration, DeviceLoop, Record, TopModel
from test_asm import defines

SYNC_CYCLE = 1000
RUN_CYCLE = 1100
CURSOR_START = 4 * (RUN_CYCLE + REBASE_LEAD)


def bell(seed=3, deterministic=True):
    setup = programs.bell_setup()
    qubits = device.Device(seed=seed, pi_area=programs.pi_areas(setup), deterministic=deterministic)
    top = DeviceLoop(qubits).attach(TopModel(setup, sync_cycle=SYNC_CYCLE))
    return setup, top, top.run(CURSOR_START)


def direct_line(setup, events, base, tones, first_time, last_time):
    """Line output from the specification's formulas, sample by sample."""
    samples = []
    calibration = setup.calibration
    for time in range(first_time, last_time + 1):
        total_i = total_q = 0
        for tone in range(tones):
            number = base + tone
            theta = sum(event.phase for event in events.get(number, []) if event.type == EV_PHASE and event.time <= time) & 0xFFFF
            playing = [event for event in events.get(number, []) if event.type == EV_PULSE and event.time <= time < event.time + event.length + event.flat]
            if not playing:
                continue
            pulse = playing[-1]
            n = time - pulse.time
            half = pulse.length >> 1
            m = n if n < half else half if n < half + pulse.flat else n - pulse.flat
            v_i, v_q = setup.tone_envelopes[number][(pulse.start + m) % 2048]
            gain = (calibration.tone_amp[number] * pulse.amp) >> 16
            u_i = (v_i * gain + 2048) >> 12
            u_q = (v_q * gain + 2048) >> 12
            phase = (calibration.tone_freq[number] * (time - 4 * SYNC_CYCLE) + (theta << 16)) & 0xFFFFFFFF
            sin, cos = dsp.sincos(phase)
            total_i += u_i * cos - u_q * sin
            total_q += u_i * sin + u_q * cos
        samples.append(tuple(max(-32768, min(32767, (total + (1 << 20)) >> 21)) for total in (total_i, total_q)))
    return samples


def events_by_tone(top):
    result = {}
    for event in top.issue.events():
        if event.lane < 4:
            for tone in range(4):
                if event.tones >> tone & 1:
                    result.setdefault(4 * event.lane + tone, []).append(event)
    return result


def test_bell_runs_to_halt_with_both_results():
    setup, top, expected = bell()
    assert expected.halt_cause == 1 and expected.halt_pc == 0x11
    assert expected.scratchpad[:2] == expected.registers[:2]
    assert [register >> 8 for register in expected.registers[:2]] == [1, 1]
    assert expected.registers[1] & 1 == 0
    assert sum(expected.late_count) == 0 and sum(expected.unresolved_count) == 0
    assert expected.errors == {"HALT"}
    window_time = CURSOR_START + 160 + programs.WINDOW_DELAY
    assert [(record.time, record.tones, record.line, record.version, record.shot) for record in expected.records] == [
        (window_time, 1, 0, 1, 0),
        (window_time, 2, 0, 1, 0),
    ]
    assert [record.bits for record in expected.records] == [expected.registers[0] & 1, (expected.registers[1] & 1) << 1]
    assert Record.decode(expected.records[0].encode()) == expected.records[0]
    assert expected.credits == 30 and expected.uncertain == []


def test_bell_pulses_start_at_their_samples():
    _, _, expected = bell()
    starts = [(pulse.lane, pulse.tone, pulse.time - CURSOR_START) for pulse in expected.pulses]
    assert starts == [(0, 0, 0), (0, 1, 32), (6, 0, 64), (0, 1, 128), (4, 0, 160), (4, 1, 160)]


def test_bell_xy_stream_matches_the_formulas():
    setup, top, expected = bell()
    events = events_by_tone(top)
    first = 4 * SYNC_CYCLE
    last = 4 * (expected.last_cycle + 1) - 1
    direct = direct_line(setup, events, 0, 4, first, last)
    model = [sample for word in expected.dac_xy[0] for sample in dsp.unpack_complex_word(word)]
    assert len(model) == len(direct)
    assert model == direct
    assert any(sample != (0, 0) for sample in model)
    for line in (1, 2, 3):
        assert set(expected.dac_xy[line]) == {0}


def test_bell_flux_holds_offset_then_last_sample():
    setup, _, expected = bell()
    offset = dsp.signed(setup.calibration.flux_offset[0], 16)
    samples = [dsp.signed(word >> (16 * k) & 0xFFFF, 16) for word in expected.dac_flux[0] for k in range(4)]
    start = CURSOR_START + 64 - 4 * SYNC_CYCLE
    gain = (0x4000 * 0x8000) >> 16
    envelope = setup.flux_envelopes[0]
    played = [envelope[n] for n in range(8)] + [envelope[8]] * 24 + [envelope[n] for n in range(8, 16)]
    pulse = [offset + ((value * gain + (1 << 14)) >> 15) for value in played]
    assert samples[:start] == [offset] * start
    assert samples[start : start + 40] == pulse
    assert samples[start + 40 :] == [pulse[-1]] * (len(samples) - start - 40)
    for channel in range(1, 16):
        value = dsp.signed(setup.calibration.flux_offset[channel], 16) & 0xFFFF
        assert set(expected.dac_flux[channel]) == {value * 0x0001000100010001}


def test_bell_random_outcomes_follow_the_device():
    outcomes = set()
    for seed in range(8):
        _, _, expected = bell(seed=seed, deterministic=False)
        outcomes.add(expected.registers[0] & 1)
        assert expected.registers[1] & 1 == 0
    assert outcomes == {0, 1}


def test_event_behind_its_predecessor_is_late():
    setup = programs.bell_setup()
    setup.program = asm.assemble(
        """
        QBUNDLE 1, 0
        MEAS 0x0001
        QBUNDLE 1, 8
        PROBE 0x0001
        HALT
        """,
        {"MEAS": 0x10, "PROBE": 0x20},
    )
    setup.opcode_table[0x20] = asm.OpEntry(acq_en=1, acq_len=31)
    expected = TopModel(setup, sync_cycle=SYNC_CYCLE).run(CURSOR_START)
    assert expected.late_count[22] == 1
    assert expected.late_info == (CURSOR_START + 8, 22)
    # It is also gap-muted on the same tone, so it reports after the window ahead of it, with its own time
    assert [(record.late, record.gap, record.time) for record in expected.records] == [
        (0, 0, CURSOR_START + 40), (1, 1, CURSOR_START + 8)]
    assert "LATE" in expected.errors


def test_bundle_at_the_cursor_after_a_fetch_is_late():
    setup = programs.bell_setup()
    setup.program = asm.assemble(
        """
        QBUNDLE 1, 0
        MEAS 0x0001
        FMR r1, q0
        QBUNDLE 1, 0
        Y90 0x0001
        HALT
        """,
        programs.BELL_OPCODES,
    )
    expected = TopModel(setup, sync_cycle=SYNC_CYCLE).run(CURSOR_START)
    assert expected.late_count[0] == 1
    assert [pulse.lane for pulse in expected.pulses] == [4]
    assert set(expected.dac_xy[0]) == {0}


def active_reset(seed):
    setup = programs.active_reset_setup()
    qubits = device.Device(seed=seed, pi_area=programs.pi_areas(setup))
    top = DeviceLoop(qubits).attach(TopModel(setup, sync_cycle=SYNC_CYCLE))
    return top, top.run(CURSOR_START)


def test_own_qubit_condition_splits_and_resets_every_qubit():
    excited = set()
    for seed in range(6):
        top, expected = active_reset(seed)
        conditional = [(event.tones, event.cond_seq) for event in top.issue.events() if event.cond_en]
        assert conditional == [(0b0001, 2), (0b1110, 1)]
        assert [record.tones for record in expected.records] == [1, 0xF, 0xF]
        first_round = expected.records[1].bits
        excited |= {qubit for qubit in range(4) if first_round >> qubit & 1}
        assert expected.records[2].bits == 0
        assert [register >> 8 for register in expected.registers[:4]] == [3, 2, 2, 2]
        assert expected.scratchpad[:4] == expected.registers[:4]
        assert sum(expected.unresolved_count) == 0 and sum(expected.late_count) == 0
        assert expected.errors == {"HALT"}
        played = sorted(pulse.tone for pulse in expected.pulses if pulse.lane == 0 and pulse.start == programs.X180_START)
        assert played == sorted(qubit for qubit in range(4) if first_round >> qubit & 1)
    assert excited == {0, 1, 2, 3}


def rebase_program():
    setup = programs.bell_setup()
    setup.program = asm.assemble(
        """
        QBUNDLE 1, 0
        MEAS 0x0001
        FMR r1, q0
        QSHOT
        QBUNDLE 1, 40
        Y90 0x0001
        HALT
        """,
        programs.BELL_OPCODES,
    )
    return setup


def test_rebase_after_a_fetch_is_uncertain_without_a_reported_cursor():
    expected = TopModel(rebase_program(), sync_cycle=SYNC_CYCLE).run(CURSOR_START)
    assert [item[0] for item in expected.uncertain] == ["rebase"]


def test_rebase_takes_the_reported_cursor():
    bound = TopModel(rebase_program(), sync_cycle=SYNC_CYCLE).run(CURSOR_START).shots[0].after
    reported = bound + 4 * 7
    expected = TopModel(rebase_program(), sync_cycle=SYNC_CYCLE, rebase={1: reported}).run(CURSOR_START)
    assert not expected.uncertain and not expected.rebase_faults
    assert expected.shots[0].after == reported
    assert [(pulse.lane, pulse.time) for pulse in expected.pulses][-1] == (0, reported + 40)


@pytest.mark.parametrize("offset", [-4, 1])
def test_rebase_refuses_a_cursor_no_rebase_gives(offset):
    bound = TopModel(rebase_program(), sync_cycle=SYNC_CYCLE).run(CURSOR_START).shots[0].after
    expected = TopModel(rebase_program(), sync_cycle=SYNC_CYCLE, rebase={1: bound + offset}).run(CURSOR_START)
    assert expected.rebase_faults


def test_marker_behind_a_later_window_closes_after_it():
    setup = programs.bell_setup()
    setup.program = asm.assemble(
        """
        QBUNDLE 1, 0
        MEAS 0x0001
        QSHOT
        QSHOT
        QBUNDLE 1, 400
        MEAS 0x0001
        HALT
        """,
        programs.BELL_OPCODES,
    )
    expected = TopModel(setup, sync_cycle=SYNC_CYCLE).run(CURSOR_START)
    assert [record.shot for record in expected.records] == [0, 2]
    assert expected.shot_count == 2


def test_record_leaked_bits_follow_the_shared_include():
    table = defines()
    high, low = (int(part) for part in table["RQC_REC_LEAKED"].split(":"))
    record = Record(time=5, version=2, tones=0b1011, bits=0b0001, late=0, gap=0, line=1, shot=9, leaked=0b1010)
    value = record.encode()
    assert (value >> low) & ((1 << (high - low + 1)) - 1) == 0b1010
    assert Record.decode(value) == record
    assert Record.decode(value ^ 1 << 88).leaked == 0b1011
    # a record without leaked bits encodes as in release 1.1
    assert Record(5, 2, 0b1011, 0b0001, 0, 0, 1, 9).encode() == value & ~(0xFF << 88)


def test_three_state_registers_sit_apart_from_the_contiguous_words():
    table = defines()
    calibration = Calibration()
    calibration.disc_mode[3] = 1
    calibration.disc_mode[15] = 1
    calibration.disc2_cos[3] = -2
    calibration.disc2_sin[3] = 0x7FFF
    calibration.disc2_thr[3] = -5
    words = calibration.three_state_words()
    mode = int(table["RQC_CAL_DISC_MODE"].split("'h")[-1], 16)
    disc2 = int(table["RQC_CAL_DISC2"].split("'h")[-1], 16)
    assert words[mode] == 1 << 3 | 1 << 15
    assert words[disc2 + 8 * 3] == 0xFFFE | 0x7FFF << 16 | 0xFFFFFFFB << 32
    assert sorted(words) == [mode] + [disc2 + 8 * qubit for qubit in range(16)]
    assert sorted(calibration.register_words()) == list(range(0, 0x200, 8))


def test_three_state_results_reach_registers_records_fmr_and_conditions():
    # with no ADC signal both accumulators are zero, so E1 = -thr1 and E2 = -thr2
    setup = programs.bell_setup()
    calibration = setup.calibration
    calibration.disc_mode[0] = calibration.disc_mode[1] = 1
    calibration.disc_thr[0] = calibration.disc_thr[1] = -1 & 0xFFFFFFFF
    calibration.disc2_thr[0] = -1 & 0xFFFFFFFF
    calibration.disc2_thr[1] = 1
    opcodes = dict(programs.BELL_OPCODES, X_TWO=0x21, X_ONE=0x22, X_BOTH=0x23, X_RESERVED=0x24)
    for name, state_set in (("X_TWO", asm.COND_SET_2), ("X_ONE", asm.COND_SET_1), ("X_BOTH", asm.COND_SET_12),
                            ("X_RESERVED", asm.COND_SET_RESERVED)):
        setup.opcode_table[opcodes[name]] = asm.OpEntry(xy_pulse_en=1, xy_start=programs.Y90_START,
                                                        xy_len=programs.DRIVE_LENGTH, xy_amp=0x4000,
                                                        cond_set=state_set)
    setup.program = asm.assemble(
        """
        QBUNDLE 2, 0
        MEAS 0x0001
        MEAS 0x0002
        QBUNDLE 4, 300
        X_TWO 0x0004 if q0
        X_ONE 0x0008 if q0
        X_BOTH 0x0010 if q1
        X_RESERVED 0x0020 ifnot q0
        FMR r1, q0
        FMR r2, q1
        SW r1, 0(r0)
        SW r2, 4(r0)
        HALT
        """,
        opcodes,
    )
    expected = TopModel(setup, sync_cycle=SYNC_CYCLE).run(CURSOR_START)
    assert expected.registers[:2] == [0x0108, 0x0101]
    assert expected.scratchpad[:2] == [0x0108, 0x0101]
    assert [(record.tones, record.bits, record.leaked) for record in expected.records] == [(1, 0, 1), (2, 2, 0)]
    played = sorted((pulse.lane, pulse.tone) for pulse in expected.pulses if pulse.lane < 4)
    assert played == [(0, 2), (1, 0), (1, 1)]
    assert sum(expected.unresolved_count) == 0 and expected.errors == {"HALT"}
