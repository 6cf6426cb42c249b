dv/checkers/rqc_flux_chk.sv
