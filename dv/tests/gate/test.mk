# The reset check on the RTL, started from unknown values
TESTS += gate_x_start
gate_x_start_TOP := rqc_top
gate_x_start_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
gate_x_start_MODULE := test_gate
gate_x_start_START := x
