rtl/rqc_clock_gate.v
rtl/rqc_lane_counters.v
rtl/rqc_power.v
