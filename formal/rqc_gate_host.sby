# Clock gates of the host port, run from the repository root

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
smtbmc yices

[script]
read_slang -D SYNTHESIS ICGx1_ASAP7_75t_R_open.v rqc_clock_gate.v rqc_ram_clock_gate.v rqc_ram_sp.v rqc_host_fifo.v rqc_host_lmem.v rqc_host_regbus.v rqc_host_mem.v rqc_csr.v rqc_gate_host_formal.sv fakeram7_2048x39.sv fakeram7_256x32.sv rqc_sram_macro_model_free.v --top rqc_gate_host_formal
prep -top rqc_gate_host_formal

[files]
rtl/rqc_defs.vh
rtl/rqc_clock_gate.v
rtl/rqc_ram_clock_gate.v
rtl/rqc_ram_sp.v
rtl/rqc_host_fifo.v
rtl/rqc_host_lmem.v
rtl/rqc_host_regbus.v
rtl/rqc_host_mem.v
rtl/rqc_csr.v
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x32.sv
formal/ICGx1_ASAP7_75t_R_open.v
formal/rqc_sram_macro_model_free.v
formal/rqc_gate_host_formal.sv
