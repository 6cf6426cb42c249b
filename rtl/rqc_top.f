-f rtl/common.f
rtl/rqc_ram_clock_gate.v
rtl/rqc_host_fifo.v
rtl/rqc_axi_burst.v
rtl/rqc_host_decode.v
rtl/rqc_axi_write.v
rtl/rqc_axi_read.v
rtl/rqc_csr.v
rtl/rqc_host_mem.v
rtl/rqc_host_regbus.v
rtl/rqc_host_lmem.v
rtl/rqc_host_port.v
rtl/rqc_calib_regs.v
rtl/rqc_calib_derive.v
rtl/rqc_calib_filter_channel.v
rtl/rqc_calib_filter.v
rtl/rqc_calib_table.v
rtl/rqc_calib_bank.v
rtl/rqc_alu.v
rtl/rqc_decode.v
rtl/rqc_regfile.v
rtl/rqc_loop_counters.v
rtl/rqc_classical.v
rtl/rqc_issue_fifo.v
rtl/rqc_issue_group.v
rtl/rqc_issue_expand.v
rtl/rqc_quantum_issue.v
rtl/rqc_timebase.v
rtl/rqc_event_queue.v
rtl/rqc_arm_stage.v
rtl/rqc_pulse_merge.v
rtl/rqc_phase_merge.v
rtl/rqc_window_release.v
rtl/rqc_window_merge.v
rtl/rqc_lane_counters.v
rtl/rqc_timeline.v
rtl/rqc_sincos_rom.v
rtl/rqc_sincos.v
rtl/rqc_phase_acc.v
rtl/rqc_tone_player.v
rtl/rqc_tone_phase.v
rtl/rqc_tone_mix.v
rtl/rqc_tone_synth.v
rtl/rqc_flux_section.v
rtl/rqc_flux_filter.v
rtl/rqc_flux_channel.v
rtl/rqc_flux.v
rtl/rqc_acq_sample.v
rtl/rqc_discriminator.v
rtl/rqc_acq_tone.v
rtl/rqc_feedline.v
rtl/rqc_readout.v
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
rtl/rqc_power.v
rtl/rqc_err_info_select.v
rtl/rqc_top.v
