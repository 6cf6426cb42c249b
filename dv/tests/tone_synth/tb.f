dv/tests/tone_synth/rqc_tone_synth_tb.v
