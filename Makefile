# Roanoke-QCP build, test and elaboration

.DEFAULT_GOAL := help
SHELL := bash

BUILD ?= build
VENV ?= $(BUILD)/venv
PYTHON := $(VENV)/bin/python
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 900

include tools/tools.mk

# Shipped file lists
# A list rtl/NAME.f has the top NAME unless NAME_TOPS says otherwise.
RTL_LISTS := $(sort $(wildcard rtl/*.f))
common_TOPS := rqc_ram_sp rqc_ram_1r1w rqc_clock_gate
MACRO_MODELS := $(shell cat dv/macros/macros.f)
list_tops = $(or $($(1)_TOPS),$(1))

# Elaboration tops
ELAB_TOPS ?= rqc_ram_sp rqc_ram_1r1w rqc_wrappers_tb rqc_top
rqc_ram_sp_ELAB_FILES := rtl/common.f
rqc_ram_1r1w_ELAB_FILES := rtl/common.f
rqc_wrappers_tb_ELAB_FILES := rtl/common.f dv/tests/wrappers/tb.f
elab_files = $(or $($(1)_ELAB_FILES),rtl/$(1).f)

# Tests
# Each dv/tests/*/test.mk adds names to TESTS and sets NAME_TOP, NAME_FILES
# and NAME_MODULE, and may set NAME_PARAMS, NAME_DEFINES, NAME_DUT, NAME_SEED,
# NAME_TIMEOUT and NAME_START (random, the default, or x).
# A module name must be unique across dv/tests, because it also finds the
# folder. TESTS="a b" on the command line runs a subset.
TESTS :=
include $(sort $(wildcard dv/tests/*/test.mk))

source_args = $(foreach item,$(1),$(if $(filter %.f,$(item)),-f $(item),$(item)))
test_seed = $(or $($(1)_SEED),$(SEED))
test_dut = $(or $($(1)_DUT),$($(1)_TOP))
test_timeout = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))
test_dir = $(patsubst %/,%,$(dir $(firstword $(wildcard dv/tests/*/$($(1)_MODULE).py))))

.PHONY: help lint test test-report elab venv tool-versions clean
.PHONY: $(addprefix test-,$(TESTS)) $(addprefix test-verilator-,$(TESTS))
.PHONY: $(addprefix run-sim-,$(TESTS)) $(addprefix run-verilator-,$(TESTS))

# SIM=verilator runs the same tests under Verilator
RUN_PREFIX := $(if $(filter verilator,$(SIM)),run-verilator-,run-sim-)

help:
	@echo "make lint                 lint every rtl/*.f list"
	@echo "make test                 run every test on the simulator"
	@echo "make test-NAME            run one test"
	@echo "make test-verilator-NAME  run one test under Verilator"
	@echo "make test SIM=verilator   run every test under Verilator"
	@echo "make test-report          totals of the last test runs"
	@echo "make elab                 elaborate ELAB_TOPS with chip rules"
	@echo "tests: $(TESTS)"

# Python environment
$(VENV)/.installed: dv/requirements.txt
	rm -rf $(VENV)
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check --no-input -r dv/requirements.txt
	touch $@

venv: $(VENV)/.installed

# Lint
LINT_STAMPS := $(patsubst rtl/%.f,$(BUILD)/lint/%.ok,$(RTL_LISTS))

lint:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_STAMPS)
	@echo "lint clean: $(notdir $(RTL_LISTS))"

$(BUILD)/lint/%.ok: rtl/%.f rtl/lint_waivers.vlt FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@set -e; for top in $(call list_tops,$*); do \
	  echo "lint $*.f $$top"; \
	  $(call lint_verilator,$$top,-f rtl/$*.f) > $(BUILD)/lint/$*.$$top.verilator.log 2>&1 \
	    || { cat $(BUILD)/lint/$*.$$top.verilator.log; exit 1; }; \
	  echo "lint $*.f $$top with macro mapping"; \
	  $(call lint_verilator,$$top,-f rtl/$*.f -f dv/macros/macros.f,SYNTHESIS) \
	    > $(BUILD)/lint/$*.$$top.verilator-synthesis.log 2>&1 \
	    || { cat $(BUILD)/lint/$*.$$top.verilator-synthesis.log; exit 1; }; \
	done
	@echo "lint $*.f with slang"
	@$(call lint_slang,$(call list_tops,$*),-f rtl/$*.f)
	@$(call lint_slang,$(call list_tops,$*),-f rtl/$*.f,$(MACRO_MODELS),SYNTHESIS)
	@touch $@

# Elaboration
ELAB_STAMPS := $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(ELAB_TOPS)))

elab:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(ELAB_STAMPS)
	@echo "elab clean: $(ELAB_TOPS)"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "elab $*"
	@$(call elab_run,$*,$(call source_args,$(call elab_files,$*)),$(MACRO_MODELS)) \
	  > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@touch $@

# Simulation
COCOTB_CONFIG = $(PYTHON) -m cocotb_tools.config
COCOTB_LIB_DIR = $(shell $(COCOTB_CONFIG) --lib-dir)
COCOTB_VERILATOR_CPP = $(shell $(COCOTB_CONFIG) --share)/lib/verilator/verilator.cpp
GPI_USERS = $(shell $(COCOTB_CONFIG) --libpython);$(shell $(COCOTB_CONFIG) --pygpi-entry-point)
CHECK_RESULTS := $(PYTHON) dv/scripts/check_results.py

# $(call cocotb_env,test,output dir)
cocotb_env = COCOTB_TEST_MODULES=$($(1)_MODULE) COCOTB_TOPLEVEL=$($(1)_TOP) \
	COCOTB_RESULTS_FILE=$(CURDIR)/$(2)/results.xml COCOTB_RANDOM_SEED=$(call test_seed,$(1)) \
	$(if $(TESTCASE),COCOTB_TEST_FILTER='$(TESTCASE)') \
	PYGPI_PYTHON_BIN=$(abspath $(PYTHON)) GPI_USERS='$(GPI_USERS)' \
	PYTHONPATH=$(CURDIR)/$(call test_dir,$(1)):$(CURDIR)/dv/model:$(CURDIR)/dv/tests/common \
	PYTHONDONTWRITEBYTECODE=1 PATH=$(abspath $(VENV))/bin:$$PATH

define test_rules
run-sim-$(1): $(VENV)/.installed
	@rm -rf $(BUILD)/test/$(1)/$(SIM)
	@mkdir -p $(BUILD)/test/$(1)/$(SIM)
	@echo "test $(1) on $(SIM)"
	@$$(call cocotb_env,$(1),$(BUILD)/test/$(1)/$(SIM)) timeout $$(call test_timeout,$(1)) \
	  $$(call $(SIM)_run,$($(1)_TOP),$$(call source_args,$($(1)_FILES)),$($(1)_DEFINES),$($(1)_PARAMS),$$(call test_seed,$(1)),$$(call test_dut,$(1)),$($(1)_START)) \
	  > $(BUILD)/test/$(1)/$(SIM)/sim.log 2>&1; echo $$$$? > $(BUILD)/test/$(1)/$(SIM)/sim.rc

run-verilator-$(1): $(VENV)/.installed
	@rm -rf $(BUILD)/test/$(1)/verilator
	@mkdir -p $(BUILD)/test/$(1)/verilator
	@echo "test $(1) on verilator"
	@( $$(call verilator_build,$($(1)_TOP),$$(call source_args,$($(1)_FILES)),$($(1)_DEFINES),$($(1)_PARAMS),$(BUILD)/test/$(1)/verilator/obj) ) \
	  > $(BUILD)/test/$(1)/verilator/build.log 2>&1 \
	  || { echo 1 > $(BUILD)/test/$(1)/verilator/sim.rc; cat $(BUILD)/test/$(1)/verilator/build.log; exit 0; }
	@$$(call cocotb_env,$(1),$(BUILD)/test/$(1)/verilator) timeout $$(call test_timeout,$(1)) \
	  $$(call verilator_run,$(BUILD)/test/$(1)/verilator/obj,$$(call test_seed,$(1)),$(BUILD)/test/$(1)/verilator) \
	  > $(BUILD)/test/$(1)/verilator/sim.log 2>&1; echo $$$$? > $(BUILD)/test/$(1)/verilator/sim.rc

test-$(1): $(RUN_PREFIX)$(1)
	@$(CHECK_RESULTS) $(BUILD)/test/$(1)/$(SIM)

test-verilator-$(1): run-verilator-$(1)
	@$(CHECK_RESULTS) $(BUILD)/test/$(1)/verilator
endef
$(foreach test,$(TESTS),$(eval $(call test_rules,$(test))))

test: $(VENV)/.installed
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix $(RUN_PREFIX),$(TESTS))
	@$(CHECK_RESULTS) $(foreach test,$(TESTS),$(BUILD)/test/$(test)/$(SIM))

# Totals of the last runs, without running anything
test-report: $(VENV)/.installed
	@$(CHECK_RESULTS) $(foreach test,$(TESTS),$(BUILD)/test/$(test)/$(SIM))

tool-versions:
	@for command in $(TOOL_VERSION_COMMANDS); do \
	  tool=$${command%% *}; \
	  command -v $$tool > /dev/null || { echo "$$tool: not found"; exit 1; }; \
	  echo "$$command: $$($$command 2>&1 | head -1)"; \
	done

clean:
	rm -rf $(BUILD)

FORCE:
