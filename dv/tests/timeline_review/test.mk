TESTS += timeline_review
timeline_review_TOP := rqc_timeline
timeline_review_FILES := rtl/rqc_timeline.f dv/checkers/rqc_timeline_chk.f dv/checkers/rqc_timeline_cover.sv
timeline_review_MODULE := test_timeline_review
