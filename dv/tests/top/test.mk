TESTS += top
top_TOP := rqc_top
top_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_MODULE := test_top
top_TIMEOUT := 1800
