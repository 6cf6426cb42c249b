# Clock-gate latch models against the single-clock view, run from the repository root

[options]
timeout 600
mode prove
depth 4
multiclock on

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS rqc_clock_gate.v ICGx1_ASAP7_75t_R.sv rqc_gate_formal.sv --top rqc_gate_formal
prep -top rqc_gate_formal
formalff -clk2ff

[files]
rtl/rqc_clock_gate.v
dv/macros/ICGx1_ASAP7_75t_R.sv
formal/rqc_gate_formal.sv
