import pytest

import programs
from rqc_model import asm
from rqc_model.issue import EV_PULSE, EV_WINDOW, RECORD_DEPTH, TIME_MASK, QueueEvent, earlier, time_diff
from rqc_model.timeline import REBASE_LEAD, Timeline
from rqc_model.top import TopModel, record_reserve

WRAP = 1 << 48
# Timebase cycle 2^46 is timebase zero after the wrap
WRAP_CYCLE = WRAP >> 2


def pulse(time, lane=0):
    return QueueEvent(lane=lane, time=time & TIME_MASK, type=EV_PULSE, tones=1, length=16, amp=0x100)


def window(time, length=201, lane=22):
    return QueueEvent(lane=lane, time=time & TIME_MASK, type=EV_WINDOW, tones=1, win_len=length - 1)


def run_phases(phases, timeline=None):
    """Step a timeline through phases of (first cycle, cycle count, writes).

    Cycles count up across the wrap. Between phases the timebase moves to the
    next phase's first cycle, as a testbench deposit does.
    """
    timeline = timeline or Timeline()
    presented = {}
    for first, count, writes in phases:
        if timeline.cycle is not None:
            timeline.move(first)
        pending = sorted(writes, key=lambda item: item[0])
        for cycle in range(first, first + count):
            while pending and pending[0][0] == cycle:
                timeline.write(*pending.pop(0))
            inputs = timeline.step(cycle, [0] * 16)
            if not inputs.empty():
                presented[cycle] = inputs
        assert not pending
    return timeline, presented


def run_from(first_cycle, writes, cycles):
    """Step a timeline from ``first_cycle``; writes are (cycle, event)."""
    return run_phases([(first_cycle, cycles, writes)])


def test_signed_difference_orders_across_the_wrap():
    assert time_diff(0x54, WRAP - 12) == 0x54 + 12
    assert earlier(WRAP - 12, 0x54)
    assert not earlier(0x54, WRAP - 12)
    assert earlier(5, 6) and not earlier(6, 6)


def test_pulses_across_the_wrap_are_on_time():
    start = WRAP_CYCLE - 40
    times = [WRAP - 16, WRAP + 84, WRAP + 184]
    timeline, presented = run_from(start, [(start, pulse(time)) for time in times], 120)
    assert timeline.late_count[0] == 0 and timeline.late_info is None
    assert sorted(presented) == [(time >> 2) - 8 for time in times]
    assert [presented[(time >> 2) - 8].tone_pulse[0].time for time in times] == [time & TIME_MASK for time in times]


def test_event_before_its_predecessor_across_the_wrap_is_late():
    start = WRAP_CYCLE - 40
    timeline, presented = run_from(start, [(start, pulse(WRAP + 8)), (start, pulse(WRAP - 8))], 120)
    assert timeline.late_count[0] == 1
    assert timeline.late_info == (WRAP - 8 & TIME_MASK, 0)
    assert list(presented) == [WRAP_CYCLE + 2 - 8]


def test_windows_across_the_wrap_keep_their_gap():
    start = WRAP_CYCLE - 80
    first = WRAP - 200
    spaced = [first, first + 300, first + 600]
    timeline, _ = run_from(start, [(start, window(time)) for time in spaced], 400)
    assert [report.name for report in timeline.reports] == []
    # The first free sample after a window across the wrap is 17 past its end
    timeline, _ = run_from(start, [(start, window(first)), (start, window(first + 201 + 15))], 400)
    assert [(report.name, report.time) for report in timeline.reports] == [("WINDOW_GAP", first + 216 & TIME_MASK)]
    timeline, _ = run_from(start, [(start, window(first)), (start, window(first + 201 + 16))], 400)
    assert timeline.reports == []


def wrap_model(program, sync_cycle, **options):
    setup = programs.bell_setup()
    setup.program = asm.assemble(program, dict(programs.BELL_OPCODES))
    for name, value in options.items():
        setattr(setup, name, value)
    return setup, TopModel(setup, sync_cycle=sync_cycle)


def test_pulses_play_across_the_wrap_in_the_top_model():
    program = "\n".join(["QBUNDLE 1, wait 100\nY90 0x0001"] * 12 + ["HALT"])
    sync_cycle = (WRAP - 672) >> 2
    cursor = WRAP - 316
    _, model = wrap_model(program, sync_cycle)
    expected = model.run(cursor)
    assert sum(expected.late_count) == 0 and "LATE" not in expected.errors
    assert [pulse.time for pulse in expected.pulses] == [(cursor + 100 * (n + 1)) & TIME_MASK for n in range(12)]
    assert any(expected.dac_word("xy", 0, WRAP_CYCLE + 21 + offset) for offset in range(12))


def test_rebase_across_the_wrap_moves_the_cursor_forward():
    program = """
        QSHOT
        QBUNDLE 1, wait 40
        Y90 0x0001
        HALT
    """
    run_cycle = WRAP_CYCLE - REBASE_LEAD - 1
    cursor = 4 * (run_cycle + REBASE_LEAD)
    _, model = wrap_model(program, run_cycle - 100)
    expected = model.run(cursor)
    after = expected.shots[0].after
    assert cursor == WRAP - 4 and after < 0x1000
    assert [item[0] for item in expected.uncertain] == ["rebase"]

    reported = after + 8
    _, model = wrap_model(program, run_cycle - 100)
    model.rebase = {1: reported}
    expected = model.run(cursor)
    assert not expected.uncertain and not expected.rebase_faults
    assert [pulse.time for pulse in expected.pulses] == [reported + 40]
    assert sum(expected.late_count) == 0

    # A cursor left before the wrap is behind the timebase
    _, model = wrap_model(program, run_cycle - 100)
    model.rebase = {1: cursor}
    assert model.run(cursor).rebase_faults


@pytest.mark.parametrize("value, reserve", [(0, 0), (31, 31), (32, 32), (33, 32), (40, 32), (63, 32)])
def test_record_reserve_above_the_depth_acts_as_the_depth(value, reserve):
    assert record_reserve(value) == reserve


@pytest.mark.parametrize("value", [33, 63])
def test_boundary_with_a_large_reserve_is_left_with_every_credit_free(value):
    program = """
        QSHOT
        QBUNDLE 1, wait 100
        Y90 0x0001
        HALT
    """
    held = []
    for credits in (RECORD_DEPTH, RECORD_DEPTH - 1):
        _, model = wrap_model(program, 1000, record_reserve=value)
        expected = model.run(4 * (1100 + REBASE_LEAD), credits=credits)
        held.append("record reserve" in [item[0] for item in expected.uncertain])
    assert held == [False, True]
