TESTS += timeline
timeline_TOP := rqc_timeline
timeline_FILES := rtl/rqc_timeline.f dv/checkers/rqc_timeline_chk.f dv/checkers/rqc_timeline_cover.sv \
	dv/checkers/rqc_queue_formal_twin.sv dv/checkers/rqc_queue_gate_twin.sv dv/checkers/rqc_arm_gate_twin.sv \
	dv/checkers/rqc_counter_gate_twin.sv dv/checkers/rqc_window_gate_twin.sv dv/checkers/rqc_merge_gate_twin.sv \
	dv/checkers/rqc_gated_clock_chk.sv dv/checkers/rqc_gate_group_chk.sv
timeline_MODULE := test_timeline
timeline_TIMEOUT := 1500

TESTS += timeline_info
timeline_info_TOP := rqc_timeline
timeline_info_FILES := rtl/rqc_timeline.f dv/checkers/rqc_timeline_chk.f dv/checkers/rqc_timeline_cover.sv
timeline_info_MODULE := test_timeline_info
timeline_info_TIMEOUT := 900

# Conditions on three-state results: state sets, polarity and the deadline
TESTS += timeline_states
timeline_states_TOP := rqc_timeline
timeline_states_FILES := $(timeline_FILES)
timeline_states_MODULE := test_timeline_states
