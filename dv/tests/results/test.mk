RESULTS_CHECKERS := dv/checkers/rqc_results_chk.sv dv/checkers/rqc_shot_stats_chk.sv dv/checkers/rqc_iq_sums_chk.sv \
	dv/checkers/rqc_histogram_chk.sv dv/checkers/rqc_results_cover.sv \
	dv/checkers/rqc_gated_clock_chk.sv dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gate_rows_chk.sv \
	dv/checkers/rqc_results_gate_twin.sv

TESTS += results
results_TOP := rqc_results
results_FILES := rtl/rqc_results.f $(RESULTS_CHECKERS)
results_MODULE := test_results

# The same tests from unknown register values, four-state
TESTS += results_x_start
results_x_start_TOP := rqc_results
results_x_start_FILES := rtl/rqc_results.f $(RESULTS_CHECKERS)
results_x_start_MODULE := test_results
results_x_start_START := x

# Shot statistics: counts, histogram, IQ sums and snapshots
TESTS += results_stats
results_stats_TOP := rqc_results
results_stats_FILES := rtl/rqc_results.f $(RESULTS_CHECKERS)
results_stats_MODULE := test_results_stats

TESTS += results_stats_x_start
results_stats_x_start_TOP := rqc_results
results_stats_x_start_FILES := rtl/rqc_results.f $(RESULTS_CHECKERS)
results_stats_x_start_MODULE := test_results_stats
results_stats_x_start_START := x

# Three-state results: the state in RESULT and result_reg, leaked bits in records
TESTS += results_states
results_states_TOP := rqc_results
results_states_FILES := rtl/rqc_results.f $(RESULTS_CHECKERS)
results_states_MODULE := test_results_states

# Three-state statistics: leaked counts, shot states and the ternary histogram
TESTS += results_ternary
results_ternary_TOP := rqc_results
results_ternary_FILES := rtl/rqc_results.f $(RESULTS_CHECKERS)
results_ternary_MODULE := test_results_ternary
