# Clock gates of the flux filter registers on two channels, run from the
# repository root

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
read_slang -G CHANNELS=2 -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_calib_derive.v rqc_calib_filter_channel.v rqc_calib_filter.v rqc_gate_calib_filter_formal.sv --top rqc_gate_calib_filter_formal
prep -top rqc_gate_calib_filter_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_calib_derive.v
rtl/rqc_calib_filter_channel.v
rtl/rqc_calib_filter.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_gate_calib_filter_formal.sv
