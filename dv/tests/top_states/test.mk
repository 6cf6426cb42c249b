TESTS += top_states
top_states_TOP := rqc_top
top_states_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_states_MODULE := test_top_states
top_states_TIMEOUT := 1800
