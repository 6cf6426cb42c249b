TESTS += timeline
timeline_TOP := rqc_timeline
timeline_FILES := rtl/rqc_timeline.f dv/checkers/rqc_timeline_chk.f
timeline_MODULE := test_timeline
timeline_TIMEOUT := 1500
