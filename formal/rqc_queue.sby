# Event queue order, no loss and release timing, run from the repository root

[tasks]
order
release
cover

[options]
timeout 600
order: mode prove
order: depth 4
release: mode prove
release: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_1r1w.v rqc_event_queue.v rqc_queue_formal.sv --top rqc_queue_formal
~order: read_slang -D SYNTHESIS -D RQC_FORMAL_RELEASE ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_1r1w.v rqc_event_queue.v rqc_queue_formal.sv --top rqc_queue_formal
prep -top rqc_queue_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_ram_1r1w.v
rtl/rqc_clock_gate.v
formal/ICGx1_ASAP7_75t_R_open.v
rtl/rqc_event_queue.v
formal/rqc_queue_formal.sv
