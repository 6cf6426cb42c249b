TESTS += calib_bank
calib_bank_TOP := rqc_calib_bank
calib_bank_FILES := rtl/rqc_calib_bank.f dv/checkers/rqc_calib_chk.sv dv/checkers/rqc_calib_cover.sv dv/checkers/rqc_commit_formal_twin.sv \
	dv/checkers/rqc_calib_gate_twin.sv dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv
calib_bank_MODULE := test_calib_bank

TESTS += calib_filter
calib_filter_TOP := rqc_calib_bank
calib_filter_FILES := $(calib_bank_FILES)
calib_filter_MODULE := test_calib_filter

TESTS += calib_three_state
calib_three_state_TOP := rqc_calib_bank
calib_three_state_FILES := $(calib_bank_FILES)
calib_three_state_MODULE := test_calib_three_state
