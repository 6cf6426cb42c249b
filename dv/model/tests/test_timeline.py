from rqc_model.issue import EV_MARKER, EV_PHASE, EV_PULSE, EV_WINDOW, QueueEvent
from rqc_model.timeline import ARM_DEPTH, LaneInputs, Timeline


def pulse(lane, time, tones=1, **fields):
    return QueueEvent(lane=lane, time=time, type=EV_PULSE, tones=tones, length=16, amp=0x100, **fields)


def phase_update(lane, time, tones=1, **fields):
    return QueueEvent(lane=lane, time=time, type=EV_PHASE, tones=tones, phase=0x4000, **fields)


def run(writes, cycles, results=None, **options):
    """writes: [(cycle, event)]; results(cycle) gives the 16 registers seen in a cycle."""
    timeline = Timeline(**options)
    presented = {}
    pending = sorted(writes, key=lambda item: item[0])
    for cycle in range(cycles):
        while pending and pending[0][0] == cycle:
            timeline.write(*pending.pop(0))
        registers = results(cycle) if results else [0] * 16
        inputs = timeline.step(cycle, registers)
        if not inputs.empty():
            presented[cycle] = inputs
    return timeline, presented


def test_event_reaches_its_lane_eight_cycles_ahead():
    timeline, presented = run([(0, pulse(1, 4 * 100 + 3, tones=0b0100))], 120)
    assert list(presented) == [92]
    assert presented[92].tone_pulse[6].pos == 3
    assert timeline.released[0][0] == 80
    assert timeline.late_count == [0] * 24 and timeline.idle()


def test_late_boundary_is_release_after_c_minus_12():
    on_time, _ = run([(87, pulse(0, 400))], 120)
    late, presented = run([(88, pulse(0, 400))], 120)
    assert on_time.late_count[0] == 0
    assert late.late_count[0] == 1 and late.late_info == (400, 0)
    assert presented == {}


def test_earlier_time_than_the_previous_event_is_late():
    timeline, presented = run([(0, pulse(2, 800)), (0, pulse(2, 796, tones=2))], 250)
    assert timeline.late_count[2] == 1
    assert list(presented[192].tone_pulse) == [8]


def test_arm_stage_holds_eight_events_of_one_cycle():
    events = [(0, pulse(0, 4 * 100 + position // 2, tones=1 << (position % 4))) for position in range(ARM_DEPTH)]
    timeline, _ = run(events, 120)
    assert timeline.late_count[0] == 0
    timeline, _ = run(events + [(0, pulse(0, 403, tones=8))], 120)
    assert timeline.late_count[0] == 1
    assert [item[0] for item in timeline.released][-1] == 91


def test_phase_updates_merge_and_pulse_keeps_its_position():
    events = [
        (0, QueueEvent(lane=3, time=402, type=EV_PHASE, tones=0b1001, phase=0x4000)),
        (0, QueueEvent(lane=3, time=402, type=EV_PHASE, tones=0b0001, phase=0xC001)),
        (0, QueueEvent(lane=3, time=400, type=EV_PHASE, tones=0b0001, phase=0x0010)),
        (0, pulse(3, 402, tones=1)),
    ]
    timeline, presented = run(events, 120)
    inputs = presented[92]
    assert timeline.late_count[3] == 1
    assert inputs.tone_phase == {12: [0, 0, 0x0001, 0], 15: [0, 0, 0x4000, 0]}
    assert inputs.tone_pulse[12].pos == 2


def test_later_pulse_in_one_cycle_replaces_the_earlier():
    events = [(0, pulse(4, 401, tones=0b11)), (0, pulse(4, 402, tones=0b10, start=77))]
    timeline, presented = run(events, 120)
    assert presented[92].tone_pulse[16].pos == 1
    assert presented[92].tone_pulse[17].start == 77
    assert [(report.name, report.lane, report.qubit) for report in timeline.reports] == [("REPLACED", 4, 1)]


def registers_from(cycle_seen, value):
    return lambda cycle: [value if cycle >= cycle_seen and qubit == 5 else 0 for qubit in range(16)]


def conditional(seq=1, polarity=1):
    return pulse(0, 400, cond_en=1, cond_pol=polarity, cond_qubit=5, cond_seq=seq)


def test_condition_resolved_exactly_at_its_deadline_plays():
    timeline, presented = run([(0, conditional())], 120, registers_from(90, 0x0101))
    assert 0 in presented[92].tone_pulse
    assert timeline.unresolved_count[0] == 0


def test_condition_resolved_after_its_deadline_is_unresolved():
    timeline, presented = run([(0, conditional())], 120, registers_from(91, 0x0101))
    assert presented == {}
    assert timeline.unresolved_count[0] == 1
    assert timeline.reports[0].name == "UNRESOLVED" and timeline.reports[0].qubit == 5


def test_condition_with_other_polarity_is_muted_quietly():
    timeline, presented = run([(0, conditional(polarity=0))], 120, registers_from(0, 0x0101))
    assert presented == {} and timeline.reports == []


def test_own_qubit_condition_is_decided_per_tone():
    event = pulse(1, 400, tones=0b0111, cond_en=1, cond_own=1, cond_pol=1, cond_seq=2)

    def results(cycle):
        registers = [0] * 16
        registers[4] = 0x0201
        registers[5] = 0x0200
        registers[6] = 0x0101
        return registers

    timeline, presented = run([(0, event)], 120, results)
    assert list(presented[92].tone_pulse) == [4]
    assert timeline.unresolved_count[1] == 1


def window(time, tones=1, length=31, **fields):
    return QueueEvent(lane=22, time=time, type=EV_WINDOW, tones=tones, win_len=length, win_credit=1, **fields)


def test_windows_gap_and_minimum_length():
    events = [(0, window(1000, tones=0b11, length=3)), (0, window(1047, tones=0b10)), (0, window(1048, tones=0b01, win_wstart=9))]
    timeline, presented = run(events, 300)
    first = presented[(1000 >> 2) - 8].windows
    assert {tone: (item.len_m1, item.first, item.mask, item.gap) for tone, item in first.items()} == {0: (31, 1, 3, 0), 1: (31, 0, 3, 0)}
    second = presented[(1047 >> 2) - 8].windows
    third = presented[(1048 >> 2) - 8].windows
    assert list(second) == [1] and second[1].gap == 1
    assert list(third) == [0] and third[0].gap == 0 and third[0].wstart == 9
    assert [report.name for report in timeline.reports] == ["WINDOW_GAP"]


def test_late_window_still_reaches_the_lane_flagged():
    timeline, presented = run([(95, window(400)), (95, QueueEvent(lane=23, time=400, type=EV_MARKER))], 120)
    assert timeline.late_count == [0] * 22 + [1, 0]
    assert presented[99].windows[0].late == 1
    assert presented[99].markers == {1}


def shown(presented, qubit=0):
    """(time, late, gap, cycle shown) of every window of ``qubit`` in the order presented."""
    return [(item.time, item.late, item.gap, item.shown) for _, inputs in sorted(presented.items())
            for tone, item in inputs.windows.items() if tone == qubit]


def test_late_window_behind_a_long_one_keeps_its_order():
    timeline, presented = run([(979, window(4000, length=1023)), (980, window(1000))], 1300)
    assert shown(presented) == [(4000, 0, 0, 1265), (1000, 1, 1, 1266)]
    assert presented[993].windows[0].time == 1000


def test_late_window_completes_at_its_own_end_or_after_leaving():
    near, near_presented = run([(1000 - 6, window(4000))], 1100)
    far, far_presented = run([(1100 - 1, window(4000))], 1200)
    assert shown(near_presented) == [(4000, 1, 0, 1017)]
    assert shown(far_presented) == [(4000, 1, 0, 1106)]


def test_on_time_window_after_a_late_one_is_judged_by_queued_times():
    events = [(1060, window(4000, length=1023)), (1061, window(5040)), (1062, window(5100))]
    timeline, presented = run(events, 1300)
    assert shown(presented) == [(4000, 1, 0, 1265), (5040, 0, 0, 1277), (5100, 0, 0, 1292)]
    assert [report.name for report in timeline.reports] == ["LATE"]


def held(tones, length=63, time=4374):
    return window(time, tones=tones, length=length)


def test_window_held_past_its_entry_cycle_is_late_on_every_tone():
    # Both windows share cycle 1093; the second waits a cycle behind the first on tone 3
    timeline, presented = run([(0, window(4372, tones=0b1110, length=99)), (0, held(0b1001))], 1200)
    assert sorted(presented[1085].windows) == [1, 2, 3]
    assert {tone: (item.late, item.gap) for tone, item in presented[1086].windows.items()} == {0: (1, 0), 3: (1, 1)}
    assert shown(presented, 0) == [(4374, 1, 0, 1119)]
    assert shown(presented, 3) == [(4372, 0, 0, 1127), (4374, 1, 1, 1128)]
    assert timeline.late_count == [0] * 22 + [1, 0]
    assert timeline.late_info == (4374, 22)
    assert [(report.name, report.cycle, report.qubit) for report in timeline.reports] == [
        ("LATE", 1084, 0), ("WINDOW_GAP", 1084, 3)]


def test_window_held_and_gap_muted_on_every_tone_is_not_late():
    timeline, presented = run([(0, window(4372, tones=0b1110, length=99)), (0, held(0b0110))], 1200)
    assert {tone: (item.late, item.gap) for tone, item in presented[1086].windows.items()} == {1: (0, 1), 2: (0, 1)}
    assert timeline.late_count == [0] * 24 and timeline.late_info is None
    assert [report.name for report in timeline.reports] == ["WINDOW_GAP", "WINDOW_GAP"]


def test_window_held_two_cycles_is_late_with_its_queued_time():
    events = [(0, window(4372, tones=0b0011)), (0, held(0b0110, time=4373)), (0, held(0b1100, time=4375))]
    timeline, presented = run(events, 1200)
    assert [sorted(presented[cycle].windows) for cycle in (1085, 1086, 1087)] == [[0, 1], [1, 2], [2, 3]]
    third = presented[1087].windows
    assert {tone: (item.time, item.late, item.gap) for tone, item in third.items()} == {2: (4375, 1, 1), 3: (4375, 1, 0)}
    assert timeline.late_count[22] == 2 and timeline.late_info == (4373, 22)


def test_queue_depth_is_checked():
    events = [(0, pulse(0, 4000 + index)) for index in range(33)]
    timeline = Timeline(strict_depth=False)
    for item in events:
        timeline.write(*item)
    timeline.step(0, [0] * 16)
    timeline.step(1, [0] * 16)
    assert timeline.depth_overflows == [(0, 0, 33), (1, 0, 33)]


# State of a result register: bit 0 is state 1 and bit 3 state 2
STATE_REGISTER = {0: 0x0100, 1: 0x0101, 2: 0x0108}
# Whether each COND_SET value takes each state, from the opcode table entry's
# field description: {1}, {2}, {1, 2}, and the reserved value as {1}
TAKES = {
    (0, 0): False, (0, 1): True, (0, 2): False,
    (1, 0): False, (1, 1): False, (1, 2): True,
    (2, 0): False, (2, 1): True, (2, 2): True,
    (3, 0): False, (3, 1): True, (3, 2): False,
}


def test_condition_takes_the_state_set_and_polarity():
    for (state_set, state), taken in TAKES.items():
        for polarity in (0, 1):
            event = pulse(0, 400, cond_en=1, cond_pol=polarity, cond_qubit=5, cond_seq=1, cond_set=state_set)
            timeline, presented = run([(0, event)], 120, registers_from(0, STATE_REGISTER[state]))
            plays = taken == bool(polarity)
            assert (0 in presented.get(92, LaneInputs(92)).tone_pulse) == plays, (state_set, state, polarity)
            assert timeline.reports == [] and timeline.unresolved_count[0] == 0


def test_state_set_never_resolves_a_wrong_sequence_number():
    for state_set in range(4):
        for state, value in STATE_REGISTER.items():
            event = pulse(0, 400, cond_en=1, cond_pol=1, cond_qubit=5, cond_seq=2, cond_set=state_set)
            timeline, presented = run([(0, event)], 120, registers_from(0, value))
            assert presented == {} and timeline.unresolved_count[0] == 1, (state_set, state)


def test_state_arriving_at_the_deadline_decides_the_set():
    # qubit 5 goes from state 1 of window 1 to state 2 of window 2 in cycle 90, the deadline
    for seen, plays in ((90, True), (91, False)):
        def results(cycle, seen=seen):
            registers = [0] * 16
            registers[5] = 0x0208 if cycle >= seen else 0x0101
            return registers

        event = phase_update(0, 401, cond_en=1, cond_pol=1, cond_qubit=5, cond_seq=2, cond_set=1)
        timeline, presented = run([(0, event)], 120, results)
        assert (0 in presented.get(92, LaneInputs(92)).tone_phase) == plays
        assert timeline.unresolved_count[0] == int(not plays)


def test_own_qubit_states_are_decided_per_tone():
    event = pulse(0, 400, tones=0b1111, cond_en=1, cond_own=1, cond_pol=0, cond_seq=1, cond_set=2)

    def results(cycle):
        registers = [0] * 16
        for qubit, state in enumerate((0, 1, 2, 0)):
            registers[qubit] = STATE_REGISTER[state]
        return registers

    timeline, presented = run([(0, event)], 120, results)
    # polarity 0 plays the tones whose qubit is in neither state 1 nor state 2
    assert sorted(presented[92].tone_pulse) == [0, 3]
