import pytest

from rqc_model import asm, isa
from rqc_model.asm import OpEntry
from rqc_model.issue import EV_MARKER, EV_PHASE, EV_PULSE, EV_WINDOW, Issue, QueueEvent
from test_asm import BELL_LISTING, BELL_OPCODES, defines

X = OpEntry(xy_pulse_en=1, xy_start=5, xy_len=24, xy_amp=0x7000, xy_flat=3)
Z = OpEntry(xy_phase_en=1, xy_phase=0x4000)
XZ = OpEntry(xy_pulse_en=1, xy_phase_en=1, xy_phase=0x8000, xy_len=16, xy_amp=0x1000, flux_en=1, flux_len=8, flux_amp=3)
MEAS = OpEntry(ro_en=1, ro_start=1, ro_len=64, ro_amp=0x4000, ro_flat=200, acq_en=1, acq_len=255, acq_wstart=7, acq_delay=40)
OPCODES = {"X": 1, "Z": 2, "XZ": 3, "MEAS": 4}


def table():
    entries = [OpEntry() for _ in range(256)]
    for name, code in OPCODES.items():
        entries[code] = globals()[name]
    return entries


def expand(source, cursor=1000, **kwargs):
    _, result = isa.run_program(asm.assemble(source, OPCODES), fmr=isa.fixed_results({}))
    issue = Issue(table(), cursor=cursor, **kwargs)
    issue.expand(result.fifo)
    return issue


def test_bell_expansion():
    entries = [OpEntry() for _ in range(256)]
    entries[0x01] = OpEntry(xy_pulse_en=1, xy_phase_en=1, xy_phase=0x8000, xy_len=24, xy_amp=0xFFFF)
    entries[0x02] = OpEntry(xy_pulse_en=1, xy_len=24, xy_amp=0xFFFF)
    entries[0x03] = OpEntry(xy_pulse_en=1, xy_start=32, xy_len=24, xy_amp=0xFFFF)
    entries[0x04] = OpEntry(flux_en=1, flux_len=40, flux_amp=0x8000)
    entries[0x10] = MEAS
    _, result = isa.run_program(asm.assemble(BELL_LISTING, BELL_OPCODES), fmr=isa.fixed_results({}))
    issue = Issue(entries, cursor=4000)
    issue.expand(result.fifo)
    window = dict(type=EV_WINDOW, win_len=255, win_wstart=7, win_credit=1, time=4200)
    readout = dict(type=EV_PULSE, start=1, length=64, amp=0x4000, flat=200, time=4160)
    expected = [
        [QueueEvent(lane=0, time=4000, type=EV_PHASE, tones=1, phase=0x8000)],
        [QueueEvent(lane=0, time=4000, type=EV_PULSE, tones=1, length=24, amp=0xFFFF)],
        [QueueEvent(lane=0, time=4032, type=EV_PULSE, tones=2, start=32, length=24, amp=0xFFFF)],
        [QueueEvent(lane=6, time=4064, type=EV_PULSE, tones=1, length=40, amp=0x8000)],
        [QueueEvent(lane=0, time=4128, type=EV_PULSE, tones=2, length=24, amp=0xFFFF)],
        [QueueEvent(lane=4, tones=1, **readout), QueueEvent(lane=22, tones=1, **window)],
        [QueueEvent(lane=4, tones=2, **readout), QueueEvent(lane=22, tones=2, **window)],
    ]
    assert [step.events for step in issue.steps] == expected
    assert issue.issued[:2] == [1, 1] and issue.credits == 30


def test_entry_layout_follows_the_shared_include():
    table = defines()
    event = QueueEvent(lane=0, time=0, type=0)
    names = {
        "RQC_EV_TYPE": "type",
        "RQC_EV_TONES": "tones",
        "RQC_EV_COND_EN": "cond_en",
        "RQC_EV_COND_OWN": "cond_own",
        "RQC_EV_COND_POL": "cond_pol",
        "RQC_EV_COND_QUBIT": "cond_qubit",
        "RQC_EV_COND_SEQ": "cond_seq",
        "RQC_EV_ENV_START": "start",
        "RQC_EV_ENV_LEN": "length",
        "RQC_EV_AMP": "amp",
        "RQC_EV_FLAT": "flat",
        "RQC_EV_WIN_LEN": "win_len",
        "RQC_EV_WIN_WSTART": "win_wstart",
        "RQC_EV_WIN_CREDIT": "win_credit",
    }
    for define, name in names.items():
        kind = EV_WINDOW if name.startswith("win") else EV_PULSE
        event = QueueEvent(lane=0, time=0, type=kind)
        base = event.encode()
        setattr(event, name, 1)
        low = int(table[define].split(":")[-1])
        assert event.encode() ^ base == 1 << low, define
    phase = QueueEvent(lane=0, time=0, type=EV_PHASE, phase=0x8000)
    assert phase.encode() == 1 << 15 | 1 << 78
    assert QueueEvent(lane=0, time=(1 << 48) - 1, type=EV_MARKER).encode() >> 80 == (1 << 48) - 1
    assert int(table["RQC_ENTRY_W"]) == 128 and int(table["RQC_PAYLOAD_W"]) == 80


def test_round_trip_and_matching():
    event = QueueEvent(lane=3, time=123456, type=EV_PULSE, tones=9, cond_en=1, cond_own=1, cond_pol=1, cond_seq=200, start=2047, length=2048, amp=0xFFFF, flat=4095)
    value = event.encode()
    assert QueueEvent.decode(3, value) == event
    assert event.matches(value | (1 << 63) | (1 << 52))
    assert not event.matches(value ^ (1 << 55))
    assert not event.matches(value ^ (1 << 80))


def test_phase_step_comes_first_and_flux_joins_the_pulse_step():
    issue = expand("QBUNDLE 1, 8\nXZ 0x0031\nHALT")
    steps = [[(event.lane, event.type, event.tones) for event in step.events] for step in issue.steps]
    assert steps == [
        [(0, EV_PHASE, 0x1), (1, EV_PHASE, 0x3)],
        [(0, EV_PULSE, 0x1), (1, EV_PULSE, 0x3), (6, EV_PULSE, 1), (10, EV_PULSE, 1), (11, EV_PULSE, 1)],
    ]
    assert all(event.time == 1008 for event in issue.events())


def test_duplicate_qubit_drops_the_later_operation():
    issue = expand("QBUNDLE 3, 0\nX 0x0003\nZ 0x0006\nX 0x0008\nQBUNDLE 1, 0\nZ 0x0001\nHALT")
    ops = sorted({event.op for event in issue.events()})
    assert len(ops) == 3
    assert [(report.name, report.qubit) for report in issue.reports] == [("DUP_QUBIT", 1)]
    assert [event.tones for event in issue.events()] == [0x3, 0x8, 0x1]


def test_condition_on_named_qubit_takes_its_issued_count():
    issue = expand("QBUNDLE 2, 0\nMEAS 0x0004\nX 0x0001 if q2\nQBUNDLE 1, 100\nX 0x0002 ifnot q2\nHALT")
    pulses = [event for event in issue.events() if event.lane == 0]
    assert [(event.cond_en, event.cond_pol, event.cond_qubit, event.cond_seq) for event in pulses] == [(1, 1, 2, 1), (1, 0, 2, 1)]


def test_own_qubit_condition_splits_by_expected_count():
    issue = expand(
        """
        QBUNDLE 1, 0
        MEAS 0x0001
        QBUNDLE 1, 600
        MEAS 0x000b
        QBUNDLE 1, 600
        X 0x00ff if own
        HALT
        """
    )
    conditional = [event for event in issue.events() if event.cond_en]
    by_step = {}
    for event in conditional:
        by_step.setdefault(event.step, []).append((event.lane, event.tones, event.cond_seq))
    assert list(by_step.values()) == [
        [(0, 0b0001, 2), (1, 0xF, 0)],
        [(0, 0b1010, 1)],
        [(0, 0b0100, 0)],
    ]
    assert all(event.cond_own and event.cond_pol for event in conditional)


def test_windows_take_record_credits():
    issue = expand("QBUNDLE 1, 0\nMEAS 0x0101\nQBUNDLE 1, 600\nMEAS 0x0002\nHALT", credits=2)
    windows = [event for event in issue.events() if event.type == EV_WINDOW]
    assert [(event.lane, event.win_credit, event.time) for event in windows] == [(22, 1, 1040), (23, 1, 1040), (22, 0, 1640)]
    assert [(report.name, report.lane) for report in issue.reports] == [("RECORD_DROP", 22)]
    issue.return_credit(3)
    assert issue.credits == 3


def test_shot_markers_and_rebase():
    seen = []

    def hook(issue, boundary):
        seen.append((boundary.time, boundary.credits))
        issue.cursor = max(issue.cursor, 5000)

    issue = expand("QBUNDLE 1, 10\nX 1\nQSHOT\nQBUNDLE 1, 4\nX 1\nHALT", shot_hook=hook)
    assert seen == [(1010, 32)]
    markers = [event for event in issue.events() if event.type == EV_MARKER]
    assert [(event.lane, event.time) for event in markers] == [(22, 1010), (23, 1010)]
    assert [event.time for event in issue.events() if event.type == EV_PULSE] == [1010, 5004]


def test_cursor_wraps_at_48_bits():
    issue = expand("QBUNDLE 1, 16\nMEAS 0x0001\nHALT", cursor=(1 << 48) - 8)
    assert sorted(event.time for event in issue.events()) == [8, 48]


def test_mask_registers_and_core_reset():
    issue = expand("QMASK m5, 0x8000\nQBUNDLE 1, 0\nX m5\nHALT")
    assert [(event.lane, event.tones) for event in issue.events()] == [(3, 0x8)]
    issue.reset()
    assert issue.masks == [0] * 8 and issue.cursor == 0


def test_opcode_table_needs_256_entries():
    with pytest.raises(ValueError):
        Issue([0] * 10)


def test_state_set_layout_follows_the_shared_include():
    table = defines()
    high, low = (int(part) for part in table["RQC_EV_COND_SET"].split(":"))
    assert (low, high - low + 1) == (51, 2)
    event = QueueEvent(lane=0, time=0, type=EV_PULSE)
    base = event.encode()
    event.cond_set = 3
    assert event.encode() ^ base == 3 << low
    values = {name: int(table[name].split("'d")[-1]) for name in ("RQC_OP_COND_SET_1", "RQC_OP_COND_SET_2", "RQC_OP_COND_SET_12")}
    assert values == {"RQC_OP_COND_SET_1": asm.COND_SET_1, "RQC_OP_COND_SET_2": asm.COND_SET_2,
                      "RQC_OP_COND_SET_12": asm.COND_SET_12}
    assert OpEntry(cond_set=2).encode() == 2 << 5


@pytest.mark.parametrize("state_set", range(4))
def test_state_set_goes_into_every_pulse_and_phase_update(state_set):
    entries = table()
    entries[OPCODES["XZ"]] = OpEntry(xy_pulse_en=1, xy_phase_en=1, xy_phase=0x8000, xy_len=16, xy_amp=0x1000,
                                     flux_en=1, flux_len=8, flux_amp=3, ro_en=1, ro_len=40, acq_en=1, acq_len=63,
                                     cond_set=state_set)
    source = """
        QBUNDLE 1, 0
        MEAS 0x0201
        QBUNDLE 1, 600
        XZ 0x1233 if own
        QBUNDLE 1, 600
        XZ 0x1233 ifnot q9
        QBUNDLE 1, 600
        XZ 0x0101
        QSHOT
        HALT
    """
    _, result = isa.run_program(asm.assemble(source, OPCODES), fmr=isa.fixed_results({}))
    issue = Issue(entries, cursor=1000)
    issue.expand(result.fifo)
    operations = sorted({event.op for event in issue.events() if event.type in (EV_PULSE, EV_PHASE)})
    events = [event for event in issue.events() if event.op in operations[1:]]
    # the own-qubit operation splits on lane 0, whose qubit 0 has its measurement
    own = [event for event in events if event.cond_own and event.lane == 0 and event.type == EV_PULSE]
    assert [event.tones for event in own] == [0b0001, 0b0010]
    assert len({event.op for event in events}) == 3
    for event in events:
        expected = state_set if event.type in (EV_PULSE, EV_PHASE) else 0
        assert event.cond_set == expected, event
    assert all(event.cond_set == 0 for event in issue.events() if event.type in (EV_WINDOW, EV_MARKER))
    assert [event for event in issue.events() if event.op == operations[0]][0].cond_set == 0
    # the set is compared only when asked for
    pulse = own[0]
    assert pulse.matches(pulse.encode() ^ 1 << 51)
    assert not pulse.matches(pulse.encode() ^ 1 << 51, state_set=True)
    assert pulse.matches(pulse.encode(), state_set=True)
