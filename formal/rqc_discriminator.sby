# Three-state classifier of one tone at full width, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rqc_discriminator.v rqc_discriminator_formal.sv --top rqc_discriminator_formal
prep -top rqc_discriminator_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_discriminator.v
formal/rqc_discriminator_formal.sv
