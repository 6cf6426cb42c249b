TESTS += top_idle
top_idle_TOP := rqc_top
top_idle_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_idle_MODULE := test_top_idle
top_idle_TIMEOUT := 1800
