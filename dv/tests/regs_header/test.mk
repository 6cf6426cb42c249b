TESTS += regs_header
regs_header_TOP := rqc_regs_tb
regs_header_FILES := dv/tests/regs_header/rqc_regs_tb.sv
regs_header_MODULE := test_regs_header
