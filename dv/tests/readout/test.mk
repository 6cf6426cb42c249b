TESTS += readout
readout_TOP := rqc_readout_tb
readout_FILES := rtl/common.f rtl/rqc_readout.f dv/checkers/rqc_readout_chk.sv dv/checkers/rqc_readout_cover.sv \
	dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv dv/checkers/rqc_readout_gate_twin.sv dv/tests/readout/tb.f
readout_MODULE := test_readout
readout_DUT := rqc_readout
readout_TIMEOUT := 1800

TESTS += readout_three_state
readout_three_state_TOP := rqc_readout_tb
readout_three_state_FILES := $(readout_FILES)
readout_three_state_MODULE := test_readout_three_state
readout_three_state_DUT := rqc_readout

TESTS += readout_assignment
readout_assignment_TOP := rqc_readout_tb
readout_assignment_FILES := $(readout_FILES)
readout_assignment_MODULE := test_readout_assignment
readout_assignment_DUT := rqc_readout
