import pytest

import programs
from rqc_model import asm
from rqc_model.issue import EV_PULSE, EV_WINDOW, TIME_MASK, QueueEvent, left_far_behind
from rqc_model.timeline import REBASE_LEAD
from rqc_model.top import TopModel
from test_time_wrap import run_phases

HALF = 1 << 47
WRAP = 1 << 48


def pulse(time, lane=0):
    return QueueEvent(lane=lane, time=time & TIME_MASK, type=EV_PULSE, tones=1, length=16, amp=0x100)


def window(time, length=100, lane=22, tones=1):
    return QueueEvent(lane=lane, time=time & TIME_MASK, type=EV_WINDOW, tones=tones, win_len=length - 1)


def lead_in(time, lead=40):
    """First cycle of a phase that writes an event at ``time`` in time."""
    return (time >> 2) - lead


def window_flags(presented, qubit=0):
    return [(inputs.windows[qubit].time, inputs.windows[qubit].late, inputs.windows[qubit].gap)
            for _, inputs in sorted(presented.items()) if qubit in inputs.windows]


# Far-behind rule


@pytest.mark.parametrize("ahead, far", [(0, False), (1, False), (2, True), (3, True), ((1 << 15) - 1, True),
                                        (1 << 15, False), (0xFFFF, False)])
def test_far_behind_goes_by_the_upper_sixteen_bits(ahead, far):
    remembered = 0x1234_0000_5678
    timebase = ((0x1234 + ahead) & 0xFFFF) << 32 | 0x0000_0100
    assert left_far_behind(timebase, remembered) == far


def test_far_behind_ignores_the_lower_bits_and_counts_across_the_wrap():
    # Just under 2^32 samples apart, but the upper bits differ by two
    assert left_far_behind(0x0002_0000_0000, 0x0000_FFFF_FFFC)
    # Almost 2^33 apart with upper bits one apart
    assert not left_far_behind(0x0001_FFFF_FFFC, 0x0000_0000_0000)
    assert left_far_behind(0x0001_0000_0000, 0xFFFF_0000_0000)
    assert not left_far_behind(0x0000_0000_0000, 0xFFFF_0000_0000)


# Queue order after an idle


def test_pulse_after_an_idle_past_half_the_range_is_on_time():
    """Pulses at 4,000 and 8,000, then one at 4,000 + 2^47 + 8,192 on the same queue."""
    late_time = 4000 + HALF + 8192
    step_time = 8000 + (1 << 33) + 4096
    timeline, presented = run_phases([
        (0, 2100, [(0, pulse(4000)), (0, pulse(8000))]),
        (step_time >> 2, 8, []),
        (lead_in(late_time), 60, [(lead_in(late_time), pulse(late_time))]),
    ])
    assert timeline.late_count[0] == 0 and timeline.reports == []
    assert sorted(presented) == [992, 1992, (late_time >> 2) - 8]


def test_queue_forgets_its_last_time_from_the_second_upper_step():
    """The last time still counts with the upper bits one ahead and is gone at two."""
    timeline, _ = run_phases([(0, 2100, [(0, pulse(8000))])])
    assert timeline.last_time[0] == 8000
    run_phases([((1 << 32) + 4096 >> 2, 8, [])], timeline)
    assert timeline.last_time[0] == 8000
    run_phases([((1 << 33) >> 2, 1, [])], timeline)
    assert timeline.last_time[0] is None


def test_release_in_the_forgetting_cycle_keeps_the_new_time():
    """A release in the cycle that leaves the old time far behind sets the new one."""
    timebase = 1 << 33
    fresh = timebase + 60
    timeline, _ = run_phases([
        (0, 2100, [(0, pulse(8000)), (2099, pulse(fresh))]),
        (timebase >> 2, 1, []),
    ])
    assert timeline.released[-1][0] == timebase >> 2
    assert timeline.last_time[0] == fresh and timeline.late_count[0] == 0


# Window gap after an idle


def test_windows_after_an_idle_past_half_the_range_run():
    """Windows at 1,000 and 6,000, then every 1,000 samples from 0x8000_0000_2770."""
    later = [0x8000_0000_2770 + 1000 * n for n in range(4)]
    limit = 6000 + 100 + 16
    timeline, presented = run_phases([
        (0, 1700, [(0, window(1000)), (0, window(6000))]),
        (limit + (1 << 33) >> 2, 8, []),
        (lead_in(later[0]), 1100, [(lead_in(later[0]), window(time)) for time in later]),
    ])
    assert timeline.reports == []
    assert window_flags(presented) == [(1000, 0, 0), (6000, 0, 0)] + [(time, 0, 0) for time in later]


def test_window_gap_still_mutes_within_the_distance():
    """A window earlier than the limit: gap-muted while the upper bits are one ahead, only late at two.

    Such a window is far late either way, so the exact cycle of the clear
    shows only in its gap flag.
    """
    limit = 6000 + 100 + 16
    flags = []
    for timebase in ((1 << 32) + 4096, 1 << 33):
        timeline, presented = run_phases([
            (0, 1700, [(0, window(6000))]),
            (timebase >> 2, 30, [(timebase >> 2, window(5000))]),
        ])
        flags.append((window_flags(presented)[-1], sorted({report.name for report in timeline.reports}),
                      timeline.window_limit[0]))
    # The muted window ends before the limit, so it does not raise it, and far behind its own end is forgotten too
    assert flags == [((5000, 1, 1), ["LATE", "WINDOW_GAP"], limit), ((5000, 1, 0), ["LATE"], None)]


def test_idle_across_the_wrap_keeps_pulses_and_windows_in_time():
    """Events near 0xA000_0000_0000, then after the wrap near 0x4000_0000_0000, more than 2^47 later."""
    before = 0xA000_0000_0000
    after = WRAP + 0x4000_0000_0000
    timeline, presented = run_phases([
        (lead_in(before), 200, [(lead_in(before), pulse(before)), (lead_in(before), window(before + 40))]),
        (before + (1 << 33) >> 2, 8, []),
        (lead_in(after), 200, [(lead_in(after), pulse(after)), (lead_in(after), window(after + 40))]),
    ])
    assert (after - before) > HALF
    assert timeline.reports == [] and timeline.late_count == [0] * 24
    assert [inputs.tone_pulse[0].time for _, inputs in sorted(presented.items()) if 0 in inputs.tone_pulse] == \
        [before, after & TIME_MASK]
    assert window_flags(presented) == [(before + 40, 0, 0), (after + 40 & TIME_MASK, 0, 0)]


def test_move_refuses_events_in_the_arm_stages():
    timeline, _ = run_phases([(0, 85, [(0, pulse(400))])])
    with pytest.raises(ValueError):
        timeline.move(1 << 40)


# Top model


def idle_model(program, sync_cycle=1000):
    setup = programs.bell_setup()
    setup.program = asm.assemble(program, dict(programs.BELL_OPCODES))
    return setup, TopModel(setup, sync_cycle=sync_cycle)


def test_top_model_follows_a_moved_timebase_between_runs():
    program = "QBUNDLE 1, wait 100\nY90 0x0001\nHALT"
    _, model = idle_model(program)
    first = model.run(4 * (1100 + REBASE_LEAD))
    end = model.cycle
    step_cycle = (first.pulses[0].time + (1 << 33)) >> 2
    target = step_cycle + (HALF >> 2)
    model.move_timebase(end + 5, step_cycle)
    model.step_to(step_cycle + 8)
    model.move_timebase(step_cycle + 8, target)
    cursor = 4 * (target + 50 + REBASE_LEAD) & TIME_MASK
    second = model.run(cursor)
    assert [pulse.time for pulse in second.pulses] == [cursor + 100]
    assert sum(second.late_count) == 0 and "LATE" not in second.errors
    assert second.moves == [(end + 5 - 1000, step_cycle), (end + 5 - 1000 + 8, target)]
    played = [second.dac_word("xy", 0, target + 50 + REBASE_LEAD + 25 + offset) for offset in range(8)]
    assert any(played)
    assert second.dac_word("xy", 0, step_cycle) == 0 and second.dac_word("xy", 0, end + 4) == 0
    for skipped in (end + 5, step_cycle + 8, target - 1):
        with pytest.raises(IndexError):
            second.dac_word("xy", 0, skipped)


SHOT_AFTER_POLL = """
        QSHOT
        QBUNDLE 1, wait 8
          Y90   0x0001
poll:   LW      r1, 0(r0)
        BEQ     r1, r0, poll
        QSHOT
        QBUNDLE 1, wait 40
          Y90   0x0001
        HALT
"""
PULSE_AFTER_POLL = SHOT_AFTER_POLL.replace("        QSHOT\n        QBUNDLE 1, wait 40", "        QBUNDLE 1, wait 40")


def poll_model(program=SHOT_AFTER_POLL, step=1 << 34, rebase=None):
    """A program whose cursor idles while it polls, the timebase moved 2^47 + 4,096 past the cursor.

    The timebase first moves ``step`` samples on and stays there for eight
    cycles, as it would pass through that value in real time.
    """
    setup, _ = idle_model(program)
    setup.scratchpad = {0: 1}
    model = TopModel(setup, sync_cycle=1000, rebase=rebase)
    run_cycle = 1100
    cursor = 4 * (run_cycle + REBASE_LEAD)
    left = 4 * (run_cycle + 400)
    step_cycle = left + step >> 2
    far = (left + HALF + 4096) >> 2
    model.move_timebase(run_cycle + 400, step_cycle)
    model.move_timebase(step_cycle + 8, far)
    resume = (5, far + 30)
    expected = model.run(cursor, end_cycle=far + 400, resume=resume)
    return expected, far


def pulled(cursor, cycle):
    """The cursor with bits 47:32 two behind those of the timebase of ``cycle``."""
    return ((cycle >> 30) - 2 & 0xFFFF) << 32 | cursor & 0xFFFF_FFFF


def test_boundary_moves_a_cursor_pulled_up_behind_the_timebase():
    expected, far = poll_model()
    shots = expected.shots
    assert len(shots) == 2
    stale = shots[0].after + 8
    # The markers go out at the pulled cursor, which the floor then passes
    assert shots[1].time == pulled(stale, far)
    assert (1 << 32) < 4 * far - shots[1].time < 1 << 34
    assert shots[1].after == shots[1].floor and shots[1].floor > 4 * far & TIME_MASK
    assert [pulse.time for pulse in expected.pulses] == [stale, shots[1].after + 40]
    assert sum(expected.late_count) == 0


def test_reported_cursor_of_a_boundary_after_a_long_poll():
    floors = [shot.floor for shot in poll_model()[0].shots]
    expected, far = poll_model(rebase={1: floors[0], 2: floors[1] + 8})
    assert not expected.rebase_faults and not expected.uncertain
    assert [pulse.time for pulse in expected.pulses] == [floors[0] + 8, floors[1] + 48]

    # A boundary that leaves the pulled cursor in place
    expected, _ = poll_model(rebase={1: floors[0], 2: pulled(floors[0] + 8, far)})
    assert [fault[0] for fault in expected.rebase_faults] == [2]


def test_cursor_is_pulled_from_three_upper_steps_behind():
    """A first step whose upper bits run two ahead of the cursor's does not pull it, three does."""
    times = []
    for step in (1 << 33, 3 << 32):
        expected, far = poll_model(step=step)
        times.append(expected.shots[1].time)
    stale = expected.shots[0].after + 8
    # Without the pull the cursor is 2^47 + 4,096 behind and reads as ahead of the floor
    assert times == [stale, pulled(stale, far)]


def test_pulse_at_a_pulled_cursor_is_late():
    """Without a boundary the pulse after the poll lands 2^32 to 2^34 samples in the past."""
    expected, far = poll_model(PULSE_AFTER_POLL)
    stale = expected.shots[0].after + 8
    late_time = pulled(stale, far) + 40
    assert [pulse.time for pulse in expected.pulses] == [stale]
    assert expected.late_count[0] == 1 and expected.late_info == (late_time, 0)
    assert "LATE" in expected.errors


PULSE_AFTER_BUNDLE = """
        QBUNDLE 1, wait 8
          Y90   0x0001
poll:   LW      r1, 0(r0)
        BEQ     r1, r0, poll
        QBUNDLE 1, wait 40
          Y90   0x0001
        HALT
"""


@pytest.mark.parametrize("lead, is_pulled", [(3, False), (2, True)])
def test_operation_in_the_cycle_of_a_pull_gets_the_cursor_before_it(lead, is_pulled):
    """The timebase lands in the pull range in cycle N. Issue takes the bundle's wait and operation in turn.

    With the operation taken in N, its pulse has the cursor from before the
    pull plus the wait. Taken a cycle later, it has the pulled one. Either
    way the pulse is late, and LATE_INFO shows its time.
    """
    setup, _ = idle_model(PULSE_AFTER_BUNDLE)
    setup.scratchpad = {0: 1}
    model = TopModel(setup, sync_cycle=1000)
    run_cycle = 1100
    cursor = 4 * (run_cycle + REBASE_LEAD)
    landing = (cursor + (1 << 34)) >> 2
    model.move_timebase(run_cycle + 400, landing)
    # The wait's entry comes two cycles after the resume and the operation one later
    expected = model.run(cursor, end_cycle=landing + 200, resume=(4, landing - lead))
    before = cursor + 8 + 40
    assert expected.late_info == ((pulled(before, landing) if is_pulled else before), 0)
    assert expected.late_count[0] == 1
