TESTS += top_power
top_power_TOP := rqc_top
top_power_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_power_MODULE := test_top_power
top_power_TIMEOUT := 1800
# The idle tests check the flop table's digest against the sources of this build
run-sim-top_power run-verilator-top_power: export TEST_SOURCES = $(top_power_FILES)
run-sim-top_power run-verilator-top_power: export TEST_PARAMS = $(top_power_PARAMS)

# The idle case with every readout tone in three-state mode
TESTS += top_power_states
top_power_states_TOP := rqc_top
top_power_states_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_power_states_MODULE := test_top_power_states
top_power_states_TIMEOUT := 1800
run-sim-top_power_states run-verilator-top_power_states: export TEST_SOURCES = $(top_power_states_FILES)
run-sim-top_power_states run-verilator-top_power_states: export TEST_PARAMS = $(top_power_states_PARAMS)

TESTS += top_test_mode
top_test_mode_TOP := rqc_top
top_test_mode_FILES := rtl/rqc_top.f $(sort $(wildcard dv/checkers/*.sv))
top_test_mode_MODULE := test_top_test_mode
top_test_mode_TIMEOUT := 1800

# Flip-flop table of the idle-activity test, from Yosys on the RTL (a few minutes)
.PHONY: flop-domains
flop-domains:
	python3 dv/scripts/flop_domains.py
