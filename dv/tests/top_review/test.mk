TESTS += top_review
top_review_TOP := rqc_top
top_review_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_review_MODULE := test_top_review
top_review_TIMEOUT := 1800

TESTS += top_faults
top_faults_TOP := rqc_top
top_faults_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_faults_MODULE := test_top_faults
top_faults_TIMEOUT := 1800
