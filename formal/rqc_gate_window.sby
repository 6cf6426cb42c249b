# Clock gates of an acquisition lane's window release and window merge, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_window_release.v rqc_window_merge.v rqc_gate_window_formal.sv --top rqc_gate_window_formal
prep -top rqc_gate_window_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_window_release.v
rtl/rqc_window_merge.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_gate_window_formal.sv
