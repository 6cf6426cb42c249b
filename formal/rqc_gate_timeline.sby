# Clock gates of the timeline's queue storage, arm slots and lane counters, run from the repository root

[tasks]
storage
tone
acq
cover

[options]
timeout 600
storage: mode prove
storage: depth 3
tone: mode prove
tone: depth 3
acq: mode prove
acq: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
storage: read_slang -D SYNTHESIS -D RQC_FORMAL_STORAGE ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_1r1w.v rqc_event_queue.v rqc_arm_stage.v rqc_lane_counters.v rqc_gate_timeline_formal.sv --top rqc_gate_timeline_formal
tone: read_slang -D SYNTHESIS -D RQC_FORMAL_SLOTS -D RQC_FORMAL_TONE ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_1r1w.v rqc_event_queue.v rqc_arm_stage.v rqc_lane_counters.v rqc_gate_timeline_formal.sv --top rqc_gate_timeline_formal
acq: read_slang -D SYNTHESIS -D RQC_FORMAL_SLOTS -D RQC_FORMAL_ACQ ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_1r1w.v rqc_event_queue.v rqc_arm_stage.v rqc_lane_counters.v rqc_gate_timeline_formal.sv --top rqc_gate_timeline_formal
cover: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_1r1w.v rqc_event_queue.v rqc_arm_stage.v rqc_lane_counters.v rqc_gate_timeline_formal.sv --top rqc_gate_timeline_formal
prep -top rqc_gate_timeline_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_ram_1r1w.v
rtl/rqc_event_queue.v
rtl/rqc_arm_stage.v
rtl/rqc_lane_counters.v
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_gate_timeline_formal.sv
