TESTS += top_edges
top_edges_TOP := rqc_top
top_edges_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_edges_MODULE := test_top_edges
top_edges_TIMEOUT := 1800

TESTS += top_edges_core
top_edges_core_TOP := rqc_top
top_edges_core_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_edges_core_MODULE := test_top_edges_core
top_edges_core_TIMEOUT := 1800
