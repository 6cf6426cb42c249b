rtl/rqc_ram_1r1w.v
rtl/rqc_record_stage.v
rtl/rqc_record_fifo.v
rtl/rqc_results.v
