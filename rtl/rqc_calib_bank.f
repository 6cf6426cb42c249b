rtl/rqc_ram_sp.v
rtl/rqc_clock_gate.v
rtl/rqc_ram_clock_gate.v
rtl/rqc_calib_regs.v
rtl/rqc_calib_derive.v
rtl/rqc_calib_filter_channel.v
rtl/rqc_calib_filter.v
rtl/rqc_calib_table.v
rtl/rqc_calib_bank.v
