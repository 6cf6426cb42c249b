# Quantum issue against the commit copy, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# The bank's clock-gate wrappers are read as built around the pass-every-edge
# cell, and the RAMs as flop arrays
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_clock_gate.v --top rqc_clock_gate --top rqc_ram_clock_gate
read_slang -U SYNTHESIS rqc_ram_sp.v rqc_ram_1r1w.v rqc_calib_regs.v rqc_calib_derive.v rqc_calib_filter_channel.v rqc_calib_filter.v rqc_calib_table.v rqc_calib_bank.v rqc_issue_fifo.v rqc_issue_group.v rqc_issue_expand.v rqc_quantum_issue.v rqc_commit_issue_formal.sv --top rqc_commit_issue_formal
hierarchy -top rqc_commit_issue_formal
flatten
prep -top rqc_commit_issue_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_ram_clock_gate.v
formal/ICGx1_ASAP7_75t_R_open.v
rtl/rqc_ram_sp.v
rtl/rqc_ram_1r1w.v
rtl/rqc_calib_regs.v
rtl/rqc_calib_derive.v
rtl/rqc_calib_filter_channel.v
rtl/rqc_calib_filter.v
rtl/rqc_calib_table.v
rtl/rqc_calib_bank.v
rtl/rqc_issue_fifo.v
rtl/rqc_issue_group.v
rtl/rqc_issue_expand.v
rtl/rqc_quantum_issue.v
formal/rqc_commit_issue_formal.sv
