TESTS += top_review
top_review_TOP := rqc_top
top_review_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_review_MODULE := test_top_review
top_review_TIMEOUT := 1800
