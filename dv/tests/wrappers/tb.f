dv/tests/wrappers/rqc_wrappers_tb.v
