dv/tests/quantum_issue/rqc_cp_issue_tb.sv
