# Lane clock gating safety in the power manager, run from the repository root

[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R.v rqc_clock_gate.v rqc_lane_counters.v rqc_power.v rqc_power_formal.sv --top rqc_power_formal
# The lane counters are outside this proof and have gates of their own
blackbox rqc_lane_counters*
prep -top rqc_power_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_lane_counters.v
rtl/rqc_power.v
formal/ICGx1_ASAP7_75t_R.v
formal/rqc_power_formal.sv
