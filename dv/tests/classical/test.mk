TESTS += classical
classical_TOP := rqc_classical
classical_FILES := rtl/rqc_classical.f dv/checkers/rqc_classical_chk.sv dv/checkers/rqc_classical_cover.sv \
	dv/checkers/rqc_classical_gate_twin.sv dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv
classical_MODULE := test_classical
classical_TIMEOUT := 1200
