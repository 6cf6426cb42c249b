# Clock gates of the flux filter at TAPS=8 and SECTIONS=1, the FIR and output
# proofs at TAPS=2, run from the repository root

[tasks]
words
fir
delay
section
output
cover

[options]
timeout 600
words: mode prove
words: depth 9
fir: mode prove
fir: depth 4
delay: mode prove
delay: depth 6
section: mode prove
section: depth 9
output: mode prove
output: depth 9
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
words: read_slang -D SYNTHESIS -D RQC_FORMAL_WORDS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_flux_section.v rqc_flux_filter.v rqc_gate_filter_formal.sv --top rqc_gate_filter_formal
fir: read_slang -G TAPS=2 -D SYNTHESIS -D RQC_FORMAL_FIR ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_flux_section.v rqc_flux_filter.v rqc_gate_filter_formal.sv --top rqc_gate_filter_formal
delay: read_slang -D SYNTHESIS -D RQC_FORMAL_DELAY ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_flux_section.v rqc_flux_filter.v rqc_gate_filter_formal.sv --top rqc_gate_filter_formal
section: read_slang -D SYNTHESIS -D RQC_FORMAL_SECTION ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_flux_section.v rqc_flux_filter.v rqc_gate_filter_formal.sv --top rqc_gate_filter_formal
output: read_slang -G TAPS=2 -D SYNTHESIS -D RQC_FORMAL_OUTPUT ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_flux_section.v rqc_flux_filter.v rqc_gate_filter_formal.sv --top rqc_gate_filter_formal
cover: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_flux_section.v rqc_flux_filter.v rqc_gate_filter_formal.sv --top rqc_gate_filter_formal
prep -top rqc_gate_filter_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_flux_section.v
rtl/rqc_flux_filter.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_gate_filter_formal.sv
