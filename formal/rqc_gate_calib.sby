# Clock gates of the calibration bank, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_clock_gate.v rqc_ram_sp.v rqc_calib_regs.v rqc_calib_derive.v rqc_calib_filter_channel.v rqc_calib_filter.v rqc_calib_table.v rqc_calib_bank.v rqc_gate_calib_formal.sv fakeram7_256x256.sv rqc_sram_macro_model_free.v --top rqc_gate_calib_formal
prep -top rqc_gate_calib_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_ram_clock_gate.v
rtl/rqc_ram_sp.v
rtl/rqc_calib_regs.v
rtl/rqc_calib_derive.v
rtl/rqc_calib_filter_channel.v
rtl/rqc_calib_filter.v
rtl/rqc_calib_table.v
rtl/rqc_calib_bank.v
dv/macros/fakeram7_256x256.sv
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_sram_macro_model_free.v
formal/rqc_gate_calib_formal.sv
