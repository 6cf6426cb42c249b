dv/checkers/rqc_event_queue_chk.sv
dv/checkers/rqc_arm_stage_chk.sv
dv/checkers/rqc_timeline_chk.sv
dv/checkers/rqc_merge_gate_chk.sv
