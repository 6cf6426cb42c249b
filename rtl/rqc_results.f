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
