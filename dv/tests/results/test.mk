TESTS += results
results_TOP := rqc_results
results_FILES := rtl/rqc_results.f dv/checkers/rqc_results_chk.sv
results_MODULE := test_results

# The same tests from unknown register values, four-state
TESTS += results_x_start
results_x_start_TOP := rqc_results
results_x_start_FILES := rtl/rqc_results.f dv/checkers/rqc_results_chk.sv
results_x_start_MODULE := test_results
results_x_start_START := x
