dv/tests/readout/rqc_readout_tb.v
