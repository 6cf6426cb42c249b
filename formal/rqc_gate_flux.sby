# Flux read word gate and the channel's envelope path gate, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v --top rqc_clock_gate
read_slang -U SYNTHESIS rqc_ram_sp.v rqc_flux_section.v rqc_flux_filter.v rqc_flux_channel.v rqc_flux.v rqc_gate_flux_formal.sv --top rqc_gate_flux_formal
hierarchy -top rqc_gate_flux_formal
flatten
prep -top rqc_gate_flux_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_flat_top.vh
rtl/rqc_clock_gate.v
formal/ICGx1_ASAP7_75t_R_open.v
rtl/rqc_ram_sp.v
rtl/rqc_flux_section.v
rtl/rqc_flux_filter.v
rtl/rqc_flux_channel.v
rtl/rqc_flux.v
formal/rqc_gate_flux_formal.sv
