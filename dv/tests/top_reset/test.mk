TESTS += top_reset
top_reset_TOP := rqc_top
top_reset_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_reset_MODULE := test_top_reset
top_reset_TIMEOUT := 1800
