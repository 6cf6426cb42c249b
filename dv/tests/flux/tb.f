dv/tests/flux/rqc_flux_tb.v
