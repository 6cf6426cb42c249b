TESTS += top_held
top_held_TOP := rqc_top
top_held_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_held_MODULE := test_top_held
top_held_TIMEOUT := 1800
