rtl/rqc_clock_gate.v
rtl/rqc_alu.v
rtl/rqc_decode.v
rtl/rqc_regfile.v
rtl/rqc_loop_counters.v
rtl/rqc_classical.v
