TESTS += flux_filter
flux_filter_TOP := rqc_flux_filter
flux_filter_FILES := rtl/rqc_flux.f dv/tests/flux_filter/rqc_flux_filter_cover.sv dv/checkers/rqc_flux_filter_chk.sv \
	dv/checkers/rqc_flux_filter_gate_twin.sv dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv
flux_filter_MODULE := test_flux_filter
flux_filter_DUT := rqc_flux_filter
flux_filter_TIMEOUT := 900
