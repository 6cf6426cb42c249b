TESTS += quantum_issue
quantum_issue_TOP := rqc_quantum_issue
quantum_issue_FILES := rtl/rqc_quantum_issue.f dv/checkers/rqc_issue_chk.sv dv/checkers/rqc_issue_cover.sv dv/checkers/rqc_issue_formal_twin.sv \
	dv/checkers/rqc_issue_gate_twin.sv dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv
quantum_issue_MODULE := test_quantum_issue
quantum_issue_TIMEOUT := 1200

TESTS += cp_issue
cp_issue_TOP := rqc_cp_issue_tb
cp_issue_FILES := rtl/rqc_classical.f rtl/rqc_quantum_issue.f dv/checkers/rqc_classical_chk.sv dv/checkers/rqc_issue_chk.sv dv/checkers/rqc_classical_cover.sv dv/checkers/rqc_issue_cover.sv dv/tests/quantum_issue/tb.f \
	dv/checkers/rqc_issue_gate_twin.sv dv/checkers/rqc_classical_gate_twin.sv dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv
cp_issue_MODULE := test_cp_issue
cp_issue_DUT := rqc_cp_issue_tb

# COND_SET of the opcode entry in every pulse and phase update of the operation
TESTS += issue_states
issue_states_TOP := rqc_quantum_issue
issue_states_FILES := $(quantum_issue_FILES)
issue_states_MODULE := test_issue_states
