import pytest

from rqc_model.stats import (
    LAG_DEPTH,
    TERNARY_BINS,
    HistConfig,
    Report,
    Stats,
    hist_bin,
    hist_bin_ternary,
    hist_cfg_word,
)
from test_asm import defines


def test_bin_example_of_the_specification():
    select = [3, 9]
    assert hist_bin(1 << 3, select, 2) == 1
    assert hist_bin(1 << 3 | 1 << 9, select, 2) == 3
    assert hist_bin(1 << 9 | 1 << 4, select, 2) == 2
    assert hist_bin(0xFFFF, [0] * 10, 12) == 0x3FF
    assert hist_cfg_word(select, 2) == 2 << 40 | 9 << 4 | 3


def test_window_belongs_to_shot_of_line_order():
    stats = Stats()
    stats.step({0: Report(bit=1)})
    stats.step({0: Report(bit=0), 8: Report(bit=1)}, (0, 1))
    stats.step({1: Report(bit=1, shot=1)}, (0, 1))
    stats.step({9: Report(bit=1, shot=2)})
    stats.step({}, (0, 1))
    assert [bits for bits, _ in stats.closed] == [1 << 8, 1 << 1, 1 << 9]


def test_late_report_still_counts_in_its_shot():
    stats = Stats()
    stats.step({}, (0,))
    stats.step({0: Report(bit=1, shot=0)})
    stats.step({}, (1,))
    assert [bits for bits, _ in stats.closed] == [1]


def test_snapshot_intervals_by_shot():
    stats = Stats()
    stats.configure([0, 8], 2)
    stats.step({0: Report(bit=1, i=10, q=-1)})
    stats.step({}, (0, 1))
    stats.step({8: Report(bit=1, i=5)})
    request = stats.cycle
    stats.step({0: Report(i=7, shot=2)}, (0, 1))
    stats.step({}, (0, 1))
    first = stats.snapshot(request, 2)
    assert (first.counted, first.bins, first.excited[0], first.excited[8]) == (2, {1: 1, 2: 1}, 1, 1)
    assert first.sum_i[0] == 10 and first.sum_i[8] == 5 and first.windows[0] == 1
    second = stats.snapshot(stats.cycle, 3)
    assert second.counted == 1 and second.sum_i[0] == 7 and second.bins == {0: 1}


def test_boundary_while_running():
    stats = Stats()
    stats.step({}, (0, 1))
    assert stats.boundary(0) == (1, 0)
    stats.step({3: Report(bit=1)})
    assert stats.boundary(1) == (3, None)
    stats.step({}, (0,))
    stats.step({}, (0, 1))
    stats.step({}, (1,))
    assert stats.boundary(1) == (3, 4)
    assert stats.boundary(3) == (5, None)


def test_boundary_of_a_drained_block():
    stats = Stats()
    stats.step({}, (0, 1))
    stats.step({3: Report(bit=1)})
    stats.step({}, (0, 1))
    stats.step({11: Report(bit=1)})
    stats.step(drained=True)
    assert stats.boundary(1) == (2, 4)
    assert stats.boundary(4) == (2, 4)
    stats.step({}, (0, 1))
    assert stats.boundary(3) == (2, 4)


def test_lag_limit_loses_shots_beyond_sixteen():
    stats = Stats()
    for _ in range(LAG_DEPTH + 3):
        stats.step({0: Report(i=5, q=-1)}, (0,))
    for _ in range(LAG_DEPTH + 3):
        stats.step({8: Report(i=2)}, (1,))
    assert stats.lost == set(range(LAG_DEPTH, LAG_DEPTH + 3))
    expected = stats.snapshot(stats.cycle, LAG_DEPTH + 3)
    assert expected.counted == LAG_DEPTH and expected.lost == 3
    # the lost shots' windows are left out of the IQ sums
    assert (expected.windows[0], expected.sum_i[0]) == (LAG_DEPTH, 5 * LAG_DEPTH)
    assert expected.sum_q[0] == -LAG_DEPTH & (2**64 - 1)
    assert (expected.windows[8], expected.sum_i[8]) == (LAG_DEPTH, 2 * LAG_DEPTH)


def test_core_reset_drops_one_sided_and_open_shots():
    stats = Stats()
    stats.step({}, (0, 1))
    stats.step({1: Report(bit=1)}, (0,))
    stats.step({2: Report(bit=1)})
    stats.core_reset()
    assert stats.line_count == [1, 1] and stats.open_bits == [0, 0]
    stats.step({}, (0, 1))
    assert [bits for bits, _ in stats.closed] == [0, 0]


def test_core_reset_leaves_no_sum_of_a_dropped_shot():
    stats = Stats()
    stats.configure([1], 1)
    stats.step({0: Report(i=3, q=4), 8: Report(i=1, q=1)}, (0, 1))
    stats.step({1: Report(bit=1, i=100, q=-100)}, (0,))
    stats.core_reset()
    stats.step({1: Report(bit=0, i=7, q=8), 9: Report(i=2, q=2)}, (0, 1))
    first = stats.snapshot(stats.cycle, 1)
    second = stats.snapshot(stats.cycle, 2)
    assert (first.sum_i[0], first.sum_i[8], first.windows[1]) == (3, 1, 0)
    assert (second.sum_i[1], second.sum_q[1], second.windows[1]) == (7, 8, 1)
    assert second.excited[1] == 0 and (second.bin(0), second.bin(1)) == (1, 0)


def test_core_reset_drops_every_shot_of_a_lead():
    for lead in (2, 3):
        stats = Stats()
        stats.configure([1], 1)
        stats.step({1: Report(bit=1, i=3, q=4), 9: Report(i=1, q=1)}, (0, 1))
        for shot in range(1, lead + 1):
            stats.step({1: Report(bit=1, i=100 * shot, q=-shot)}, (0,))
        stats.step({9: Report(bit=1, i=50, q=50)})
        stats.core_reset()
        assert stats.line_count == [1, 1]
        stats.step({1: Report(bit=0, i=7, q=8), 9: Report(i=2, q=2)}, (0, 1))
        first = stats.snapshot(stats.cycle, 1)
        second = stats.snapshot(stats.cycle, 2)
        assert (first.sum_i[1], first.windows[1], first.excited[1]) == (3, 1, 1)
        assert (second.counted, second.lost, second.excited[1], second.excited[9]) == (1, 0, 0, 0)
        assert (second.sum_i[1], second.sum_q[1], second.windows[1]) == (7, 8, 1)
        assert (second.sum_i[9], second.windows[9]) == (2, 1)
        assert (second.bin(0), second.bin(1)) == (1, 0)


def states_of(pairs):
    states = [0] * 16
    for qubit, state in pairs.items():
        states[qubit] = state
    return states


def test_ternary_bin_examples_of_the_specification():
    select = [3, 9]
    assert hist_bin_ternary(states_of({3: 2, 9: 1}), select, 2) == 5
    assert hist_bin_ternary(states_of({3: 2, 9: 2}), select, 2) == 8
    # a leaked qubit has shot bit 0 in binary mode
    assert HistConfig(0, tuple(select) + (0,) * 8, 2).bin(states_of({3: 2, 9: 1})) == 2
    assert hist_cfg_word(select, 2, ternary=True) == 1 << int(defines()["RQC_RES_HIST_TERNARY"]) | 2 << 40 | 9 << 4 | 3


def test_ternary_count_above_six_acts_as_six():
    select = list(range(10))
    every = [2] * 16
    for count in (6, 7, 10, 15):
        assert hist_bin_ternary(every, select, count) == 728 == TERNARY_BINS - 1
    assert hist_bin_ternary(states_of({9: 1}), select, 10) == 0
    assert hist_bin_ternary(states_of({5: 1}), select, 10) == 243
    assert TERNARY_BINS == int(defines()["RQC_HIST_TERNARY_BINS"])


def test_report_is_one_state():
    assert [Report().state, Report(bit=1).state, Report(leaked=1).state] == [0, 1, 2]
    with pytest.raises(ValueError):
        Report(bit=1, leaked=1).state


def test_shot_states_take_the_last_window_of_each_tone():
    # the example of the specification: state 1, then 0 with the marker, then 1 again
    stats = Stats()
    stats.step({2: Report(bit=1)})
    stats.step({2: Report(bit=0)}, (0,))
    stats.step({2: Report(bit=1)})
    stats.step({}, (1,))
    stats.step({}, (0, 1))
    assert stats.shot_states[0][2] == 0 and stats.shot_states[1][2] == 1
    stats = Stats()
    stats.step({2: Report(bit=1)})
    stats.step({2: Report(bit=0)}, (0,))
    stats.step({2: Report(leaked=1)}, (1,))
    stats.step({10: Report(leaked=1)}, (0, 1))
    assert stats.shot_states[0][2] == 0 and stats.shot_states[1][2] == 2 and stats.shot_states[1][10] == 2


def test_leaked_and_excited_counts_by_state():
    stats = Stats()
    stats.configure([0, 1, 8], 3, ternary=True)
    stats.step({0: Report(leaked=1), 1: Report(bit=1), 8: Report(leaked=1)}, (0, 1))
    stats.step({0: Report(bit=1), 9: Report(leaked=1)}, (0, 1))
    stats.step({0: Report(leaked=1, late=1)}, (0, 1))
    snapshot = stats.snapshot(stats.cycle, 3)
    assert snapshot.leaked[:2] == [2, 0] and snapshot.excited[:2] == [1, 1]
    assert (snapshot.leaked[8], snapshot.leaked[9]) == (1, 1)
    assert snapshot.bins == {2 + 3 + 18: 1, 1: 1, 2: 1}


def test_hist_cfg_switch_applies_whole_from_one_shot():
    stats = Stats()
    stats.configure([0, 1], 2)
    for shot in range(6):
        stats.step({0: Report(leaked=1), 1: Report(bit=1)}, (0, 1))
    stats.configure([1, 0], 2, ternary=True, first_shot=4)
    assert [number for _, number in stats.closed] == [2, 2, 2, 2, 7, 7]
    assert stats.histogram(0, 6) == {2: 4, 7: 2}
    stats.configure([0], 1, first_shot=1)
    assert stats.histogram(0, 6) == {2: 1, 0: 5}
