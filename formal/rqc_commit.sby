# Commit atomicity in the calibration bank, run from the repository root

[tasks]
bank
cover

[options]
timeout 600
bank: mode prove
bank: depth 4
cover: mode cover
cover: depth 262

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS rqc_ram_sp.v rqc_calib_regs.v rqc_calib_table.v rqc_calib_bank.v rqc_commit_formal.sv --top rqc_commit_formal
prep -top rqc_commit_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_ram_sp.v
rtl/rqc_calib_regs.v
rtl/rqc_calib_table.v
rtl/rqc_calib_bank.v
formal/rqc_commit_formal.sv
