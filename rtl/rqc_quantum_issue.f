rtl/rqc_ram_1r1w.v
rtl/rqc_clock_gate.v
rtl/rqc_issue_fifo.v
rtl/rqc_issue_group.v
rtl/rqc_issue_expand.v
rtl/rqc_quantum_issue.v
