TESTS += top_latency
top_latency_TOP := rqc_top
top_latency_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_latency_MODULE := test_top_latency
top_latency_TIMEOUT := 1800

TESTS += top_latency_states
top_latency_states_TOP := rqc_top
top_latency_states_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_latency_states_MODULE := test_top_latency_states
top_latency_states_TIMEOUT := 1800
