TESTS += power
power_TOP := rqc_power
power_FILES := rtl/rqc_power.f dv/checkers/rqc_power_chk.sv dv/checkers/rqc_power_cover.sv \
	dv/checkers/rqc_power_formal_twin.sv dv/checkers/rqc_counter_gate_twin.sv \
	dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv
power_MODULE := test_power
