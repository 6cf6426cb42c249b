TESTS += top_stats
top_stats_TOP := rqc_top
top_stats_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_stats_MODULE := test_top_stats
top_stats_TIMEOUT := 1800
