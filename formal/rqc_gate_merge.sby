# Clock gates of the timeline's phase and pulse merge stages, run from the repository root

[tasks]
readout
xy
flux
cover

[options]
timeout 600
readout: mode prove
readout: depth 5
xy: mode prove
xy: depth 5
flux: mode prove
flux: depth 5
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
readout: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_phase_merge.v rqc_pulse_merge.v rqc_gate_merge_formal.sv --top rqc_gate_merge_formal -G TONES=8
xy: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_phase_merge.v rqc_pulse_merge.v rqc_gate_merge_formal.sv --top rqc_gate_merge_formal -G TONES=4
flux: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_phase_merge.v rqc_pulse_merge.v rqc_gate_merge_formal.sv --top rqc_gate_merge_formal -G TONES=1
cover: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_phase_merge.v rqc_pulse_merge.v rqc_gate_merge_formal.sv --top rqc_gate_merge_formal -G TONES=8
prep -top rqc_gate_merge_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_phase_merge.v
rtl/rqc_pulse_merge.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_gate_merge_formal.sv
