TESTS += top_filter
top_filter_TOP := rqc_top
top_filter_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_filter_MODULE := test_top_filter
top_filter_TIMEOUT := 1800
