TESTS += flux
flux_TOP := rqc_flux_tb
flux_FILES := rtl/rqc_flux.f rtl/rqc_clock_gate.v dv/checkers/rqc_flux_chk.f dv/checkers/rqc_flux_cover.sv dv/tests/flux/tb.f
flux_MODULE := test_flux
flux_DUT := rqc_flux
flux_TIMEOUT := 900
