rtl/rqc_ram_sp.v
rtl/rqc_clock_gate.v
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
