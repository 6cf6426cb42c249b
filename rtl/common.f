rtl/rqc_ram_sp.v
rtl/rqc_ram_1r1w.v
rtl/rqc_clock_gate.v
