TESTS += host_port
host_port_TOP := rqc_host_port
host_port_FILES := rtl/rqc_host_port.f dv/checkers/rqc_axi_chk.sv dv/checkers/rqc_host_port_cover.sv \
	dv/checkers/rqc_host_gate_twin.sv dv/checkers/rqc_gate_group_chk.sv dv/checkers/rqc_gated_clock_chk.sv
host_port_MODULE := test_host_port
host_port_PARAMS := AXI_ID_WIDTH=4
