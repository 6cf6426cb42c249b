# Clock gates of the results unit at a small size, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -G RECORD_DEPTH=4 -G STATS_QUBITS=2 -G HIST_BINS=8 -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_sp.v rqc_ram_1r1w.v rqc_record_stage.v rqc_record_fifo.v rqc_shot_fifo.v rqc_shot_stats.v rqc_histogram.v rqc_iq_step.v rqc_iq_acc.v rqc_iq_fold.v rqc_iq_lead_fifo.v rqc_iq_tone.v rqc_iq_sums.v rqc_snapshot_read.v rqc_results.v rqc_gate_held_formal.sv rqc_gate_results_formal.sv --top rqc_gate_results_formal
prep -top rqc_gate_results_formal
# Memories as flops, because the solver is far slower on the array form
memory_map

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_ram_sp.v
rtl/rqc_ram_1r1w.v
rtl/rqc_record_stage.v
rtl/rqc_record_fifo.v
rtl/rqc_shot_fifo.v
rtl/rqc_shot_stats.v
rtl/rqc_histogram.v
rtl/rqc_iq_step.v
rtl/rqc_iq_acc.v
rtl/rqc_iq_fold.v
rtl/rqc_iq_lead_fifo.v
rtl/rqc_iq_tone.v
rtl/rqc_iq_sums.v
rtl/rqc_snapshot_read.v
rtl/rqc_results.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_gate_results_formal.sv
formal/rqc_gate_held_formal.sv
