# Clock gate of a tone-synthesis line's frequency copy, run from the repository root

[tasks]
xy
readout
cover

[options]
timeout 600
xy: mode prove
xy: depth 3
readout: mode prove
readout: depth 3
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
# The envelope banks are read as macros, whose model may change only with
# its chip select
xy: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_sp.v fakeram_256x128.sv rqc_sram_macro_model_free.v rqc_sincos_rom.v rqc_sincos.v rqc_phase_acc.v rqc_tone_player.v rqc_tone_phase.v rqc_tone_mix.v rqc_tone_synth.v rqc_gate_tone_formal.sv --top rqc_gate_tone_formal -G TONES=4
readout: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_sp.v fakeram_256x128.sv rqc_sram_macro_model_free.v rqc_sincos_rom.v rqc_sincos.v rqc_phase_acc.v rqc_tone_player.v rqc_tone_phase.v rqc_tone_mix.v rqc_tone_synth.v rqc_gate_tone_formal.sv --top rqc_gate_tone_formal -G TONES=8
cover: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_sp.v fakeram_256x128.sv rqc_sram_macro_model_free.v rqc_sincos_rom.v rqc_sincos.v rqc_phase_acc.v rqc_tone_player.v rqc_tone_phase.v rqc_tone_mix.v rqc_tone_synth.v rqc_gate_tone_formal.sv --top rqc_gate_tone_formal -G TONES=4
prep -top rqc_gate_tone_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_flat_top.vh
rtl/rqc_clock_gate.v
rtl/rqc_ram_sp.v
rtl/rqc_sincos_rom.v
rtl/rqc_sincos.v
rtl/rqc_phase_acc.v
rtl/rqc_tone_player.v
rtl/rqc_tone_phase.v
rtl/rqc_tone_mix.v
rtl/rqc_tone_synth.v
dv/macros/fakeram_256x128.sv
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_sram_macro_model_free.v
formal/rqc_gate_tone_formal.sv
