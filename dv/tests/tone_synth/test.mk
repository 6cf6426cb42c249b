TESTS += tone_synth
tone_synth_TOP := rqc_tone_synth_tb
tone_synth_FILES := rtl/common.f rtl/rqc_tone_synth.f dv/checkers/rqc_tone_synth_chk.f dv/checkers/rqc_tone_synth_cover.sv dv/tests/tone_synth/tb.f
tone_synth_MODULE := test_tone_synth
tone_synth_PARAMS := TONES=4 TONE_BASE=4
tone_synth_DUT := rqc_tone_synth

TESTS += tone_synth8
tone_synth8_TOP := rqc_tone_synth_tb
tone_synth8_FILES := rtl/common.f rtl/rqc_tone_synth.f dv/checkers/rqc_tone_synth_chk.f dv/checkers/rqc_tone_synth_cover.sv dv/tests/tone_synth/tb.f
tone_synth8_MODULE := test_tone_synth
tone_synth8_PARAMS := TONES=8 TONE_BASE=16
tone_synth8_DUT := rqc_tone_synth
