rtl/rqc_clock_gate.v
rtl/rqc_ram_sp.v
rtl/rqc_sincos_rom.v
rtl/rqc_sincos.v
rtl/rqc_phase_acc.v
rtl/rqc_tone_player.v
rtl/rqc_tone_phase.v
rtl/rqc_tone_mix.v
rtl/rqc_tone_synth.v
