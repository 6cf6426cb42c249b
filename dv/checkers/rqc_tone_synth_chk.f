dv/checkers/rqc_tone_synth_chk.sv
dv/checkers/rqc_gate_group_chk.sv
dv/checkers/rqc_gated_clock_chk.sv
