TESTS += flux
flux_TOP := rqc_flux_tb
flux_FILES := rtl/rqc_flux.f dv/checkers/rqc_flux_chk.f dv/checkers/rqc_flux_cover.sv dv/tests/flux/tb.f \
	dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv dv/checkers/rqc_flux_gate_twin.sv
flux_MODULE := test_flux
flux_DUT := rqc_flux
flux_TIMEOUT := 900

TESTS += flux_filtered
flux_filtered_TOP := rqc_flux_tb
flux_filtered_FILES := $(flux_FILES)
flux_filtered_MODULE := test_flux_filtered
flux_filtered_DUT := rqc_flux
flux_filtered_TIMEOUT := 900
