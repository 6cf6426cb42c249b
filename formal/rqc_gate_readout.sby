# Clock gates of the readout on one feedline, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_acq_tone_free.v rqc_feedline.v rqc_readout.v rqc_gate_held_formal.sv rqc_gate_readout_formal.sv --top rqc_gate_readout_formal
prep -top rqc_gate_readout_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_feedline.v
rtl/rqc_readout.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_acq_tone_free.v
formal/rqc_gate_held_formal.sv
formal/rqc_gate_readout_formal.sv
