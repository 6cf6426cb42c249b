# Clock gates of the classical pipeline, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_alu.v rqc_decode.v rqc_regfile.v rqc_loop_counters.v rqc_classical.v rqc_gate_classical_formal.sv --top rqc_gate_classical_formal
prep -top rqc_gate_classical_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_alu.v
rtl/rqc_decode.v
rtl/rqc_regfile.v
rtl/rqc_loop_counters.v
rtl/rqc_classical.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_gate_classical_formal.sv
