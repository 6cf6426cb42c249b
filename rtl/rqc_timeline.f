rtl/rqc_ram_1r1w.v
rtl/rqc_clock_gate.v
rtl/rqc_timebase.v
rtl/rqc_event_queue.v
rtl/rqc_arm_stage.v
rtl/rqc_pulse_merge.v
rtl/rqc_phase_merge.v
rtl/rqc_window_release.v
rtl/rqc_window_merge.v
rtl/rqc_lane_counters.v
rtl/rqc_timeline.v
