dv/checkers/rqc_tone_synth_chk.sv
