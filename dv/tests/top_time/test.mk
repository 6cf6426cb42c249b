TESTS += top_time
top_time_TOP := rqc_top
top_time_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_time_MODULE := test_top_time
top_time_TIMEOUT := 1800

TESTS += top_time_reserve
top_time_reserve_TOP := rqc_top
top_time_reserve_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_time_reserve_MODULE := test_top_time_reserve
top_time_reserve_TIMEOUT := 1800
