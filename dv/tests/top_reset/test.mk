TESTS += top_reset
top_reset_TOP := rqc_top
top_reset_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_reset_MODULE := test_top_reset
top_reset_TIMEOUT := 1800

TESTS += top_errors
top_errors_TOP := rqc_top
top_errors_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_errors_MODULE := test_top_errors
top_errors_TIMEOUT := 1800

TESTS += top_meet
top_meet_TOP := rqc_top
top_meet_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_meet_MODULE := test_top_meet
top_meet_TIMEOUT := 1800

# Both resets with three-state tones
TESTS += top_reset_states
top_reset_states_TOP := rqc_top
top_reset_states_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_reset_states_MODULE := test_top_reset_states
top_reset_states_TIMEOUT := 1800
