# Roanoke-QCP build, test and elaboration

.DEFAULT_GOAL := help
SHELL := bash

BUILD ?= build
VENV ?= $(BUILD)/venv
PYTHON := $(VENV)/bin/python
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 900

# A make under a parallel parent takes its job slots from the parent's pool,
# and one started alone opens a pool of JOBS slots.
SUB_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

include tools/tools.mk

# Shipped file lists
# A list rtl/NAME.f has the top NAME unless NAME_TOPS says otherwise.
RTL_LISTS := $(sort $(wildcard rtl/*.f))
common_TOPS := rqc_ram_sp rqc_ram_1r1w rqc_clock_gate
MACRO_MODELS := $(shell cat dv/macros/macros.f)
list_tops = $(or $($(1)_TOPS),$(1))

# slang waivers per list, each with its reason
# The top leaves unit outputs open: the XY phase accumulators (readout uses
# the readout-drive ones), halt_pulse (ERR.HALT carries it), lane_en (the
# lanes gate their chip selects from their own state) and the timeline's
# lane_wake (the power manager registers lane_wake_next itself).
rqc_top_SLANG_WAIVERS := -Wno-empty-output-connection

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

.PHONY: help ci lint test test-report test-model run-model mutants mutants-prove elab venv tool-versions clean
.PHONY: $(addprefix test-,$(TESTS)) $(addprefix test-verilator-,$(TESTS))
.PHONY: $(addprefix run-sim-,$(TESTS)) $(addprefix run-verilator-,$(TESTS))

# SIM=verilator runs the same tests under Verilator
RUN_PREFIX := $(if $(filter verilator,$(SIM)),run-verilator-,run-sim-)

help:
	@echo "make ci                   every check of CI in one pool of JOBS job slots"
	@echo "make lint                 lint every rtl/*.f list"
	@echo "make test                 run every test on the simulator"
	@echo "make test-NAME            run one test"
	@echo "make test-verilator-NAME  run one test under Verilator"
	@echo "make test SIM=verilator   run every test under Verilator"
	@echo "make test-report          totals of the last test runs"
	@echo "make test-model           the reference model's own tests"
	@echo "make test-random-long     random programs over SEEDS seeds, outside CI"
	@echo "make test-commit-full     all 2,000 random commits, outside CI"
	@echo "make coverage             every test under Verilator, line, branch and cover-point coverage"
	@echo "make coverage-report      coverage report of the last coverage runs"
	@echo "make mutants              run the mutant table against its tests"
	@echo "make formal               run the formal proofs in formal/"
	@echo "make mutants-prove        prove the survivors marked equivalent with eqy"
	@echo "make elab                 elaborate ELAB_TOPS with chip rules"
	@echo "make synth                synthesize and time the full-size design"
	@echo "make pnr [UNIT=name]      lay out every unit, or one, and prove it equal"
	@echo "make gate-sim             run the reset check and the Bell-state test on the synthesized netlist"
	@echo "make gate-sim-reduced     synthesize the reduced top and run the reset check and the pulse test on it"
	@echo "make gate-sim-bell        synthesize the Bell-state size of the top and run the Bell-state test on it"
	@echo "make flop-domains         regenerate the flop table of the idle-activity test"
	@echo "make tool-versions        print the installed tool versions"
	@echo "make venv                 install the Python packages into build/venv"
	@echo "make clean                remove build/"
	@echo "tests: $(TESTS)"

# Continuous integration
# Every check shares one pool of JOBS job slots, so no check waits for the
# slowest job of another. Coverage, whose top-level model takes longest to
# build, goes first.
CI_CHECKS := coverage test mutants formal lint elab

ci: $(VENV)/.installed
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(CI_CHECKS)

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
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(LINT_STAMPS)
	@echo "lint the bound checkers with rqc_top"
	@$(call lint_checkers,rqc_top,-f rtl/rqc_top.f,$(sort $(wildcard dv/checkers/*.sv)))
	@echo "lint clean: $(notdir $(RTL_LISTS)) and the checkers"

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
	@$(call lint_slang,$(call list_tops,$*),$($*_SLANG_WAIVERS) -f rtl/$*.f)
	@$(call lint_slang,$(call list_tops,$*),$($*_SLANG_WAIVERS) -f rtl/$*.f,$(MACRO_MODELS),SYNTHESIS)
	@touch $@

# Elaboration
ELAB_STAMPS := $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(ELAB_TOPS)))

elab:
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(ELAB_STAMPS)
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

# Verilator models
# Tests with the same top, sources, defines and parameters share one model,
# built once per make call and named after the first of them in TESTS.
model_dir = $(BUILD)/verilator/$(1)
verilator_key = $(strip $($(1)_TOP) / $($(1)_FILES) / $($(1)_DEFINES) / $($(1)_PARAMS))
same_text = $(and $(findstring $(1),$(2)),$(findstring $(2),$(1)))
verilator_model = $(or $(firstword $(foreach other,$(TESTS), \
	$(if $(call same_text,$(call verilator_key,$(other)),$(call verilator_key,$(1))),$(other)))),$(1))

# A model that does not build fails every test that runs it, through build.rc.
define model_rules
$(call model_dir,$(1))/build.rc: $(VENV)/.installed FORCE
	@rm -rf $(call model_dir,$(1))
	@mkdir -p $(call model_dir,$(1))
	@echo "build $(1) on verilator"
	@( $$(call verilator_build,$($(1)_TOP),$$(call source_args,$($(1)_FILES)),$($(1)_DEFINES),$($(1)_PARAMS),$(call model_dir,$(1))/obj) ) \
	  > $(call model_dir,$(1))/build.log 2>&1; status=$$$$?; echo $$$$status > $$@; \
	  test $$$$status = 0 || cat $(call model_dir,$(1))/build.log
endef

define test_rules
run-sim-$(1): $(VENV)/.installed
	@rm -rf $(BUILD)/test/$(1)/$(SIM)
	@mkdir -p $(BUILD)/test/$(1)/$(SIM)
	@echo "test $(1) on $(SIM)"
	@$$(call cocotb_env,$(1),$(BUILD)/test/$(1)/$(SIM)) timeout $$(call test_timeout,$(1)) \
	  $$(call $(SIM)_run,$($(1)_TOP),$$(call source_args,$($(1)_FILES)),$($(1)_DEFINES),$($(1)_PARAMS),$$(call test_seed,$(1)),$$(call test_dut,$(1)),$($(1)_START)) \
	  > $(BUILD)/test/$(1)/$(SIM)/sim.log 2>&1; echo $$$$? > $(BUILD)/test/$(1)/$(SIM)/sim.rc

run-verilator-$(1): $(call model_dir,$(call verilator_model,$(1)))/build.rc
	@rm -rf $(BUILD)/test/$(1)/verilator
	@mkdir -p $(BUILD)/test/$(1)/verilator
	@echo "test $(1) on verilator"
	@test "$$$$(cat $$<)" = 0 \
	  || { echo "model $(call verilator_model,$(1)) did not build" > $(BUILD)/test/$(1)/verilator/sim.log; \
	       echo 1 > $(BUILD)/test/$(1)/verilator/sim.rc; exit 0; }; \
	  $$(call cocotb_env,$(1),$(BUILD)/test/$(1)/verilator) timeout $$(call test_timeout,$(1)) \
	  $$(call verilator_run,$(call model_dir,$(call verilator_model,$(1)))/obj,$$(call test_seed,$(1)),$(BUILD)/test/$(1)/verilator) \
	  > $(BUILD)/test/$(1)/verilator/sim.log 2>&1; echo $$$$? > $(BUILD)/test/$(1)/verilator/sim.rc

test-$(1): $(RUN_PREFIX)$(1)
	@$(CHECK_RESULTS) $(BUILD)/test/$(1)/$(SIM)

test-verilator-$(1): run-verilator-$(1)
	@$(CHECK_RESULTS) $(BUILD)/test/$(1)/verilator
endef
$(foreach test,$(TESTS),$(eval $(call test_rules,$(test))))
$(foreach model,$(sort $(foreach test,$(TESTS),$(call verilator_model,$(test)))),$(eval $(call model_rules,$(model))))

# Reference model self-checks, read like the simulator runs
MODEL_RUN := $(BUILD)/test/model/pytest

run-model: $(VENV)/.installed
	@rm -rf $(MODEL_RUN)
	@mkdir -p $(MODEL_RUN)
	@echo "test model with pytest"
	@PYTHONPATH=$(CURDIR)/dv/model PYTHONDONTWRITEBYTECODE=1 $(PYTHON) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(MODEL_RUN)/results.xml dv/model/tests > $(MODEL_RUN)/sim.log 2>&1; \
	  echo $$? > $(MODEL_RUN)/sim.rc

test-model: run-model
	@$(CHECK_RESULTS) $(MODEL_RUN)

# The longest tests start first
TEST_FIRST ?= top_stats top_random top_power top_random_host readout top_commit top_review \
	top_reset top_errors top top_latency tone_synth8
test_order = $(foreach test,$(TEST_FIRST),$(filter $(test),$(TESTS))) $(filter-out $(TEST_FIRST),$(TESTS))

test: $(VENV)/.installed
	@$(MAKE) --no-print-directory $(SUB_JOBS) $(addprefix $(RUN_PREFIX),$(test_order)) run-model
	@$(CHECK_RESULTS) $(MODEL_RUN) $(foreach test,$(TESTS),$(BUILD)/test/$(test)/$(SIM))

# Mutants
# Each mutant of dv/mutants/mutants.tsv is applied to a copy of the tree and
# run against the one test case that its row names, as a job of its own.
# Units listed in dv/mutants/enabled.txt take part, or only the ids in
# MUTANTS (make mutants MUTANTS="M34 M35").
MUTANTS ?=
MUTANT_ONLY = $(if $(strip $(MUTANTS)),--only $(MUTANTS))
# Each named case also runs once unmutated, and must pass there.
MUTANT_RUNS = $(shell python3 dv/mutants/run.py list $(MUTANT_ONLY))
MUTANT_BASES = $(shell python3 dv/mutants/run.py bases $(MUTANT_ONLY))

mutants: $(VENV)/.installed
	@$(PYTHON) dv/mutants/run.py clear
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(addprefix mutant-base-,$(MUTANT_BASES)) \
	  $(addprefix mutant-,$(MUTANT_RUNS))
	@$(PYTHON) dv/mutants/run.py report $(MUTANT_ONLY)

mutant-base-%: $(VENV)/.installed
	@$(PYTHON) dv/mutants/run.py base $*

mutant-%: $(VENV)/.installed
	@$(PYTHON) dv/mutants/run.py one $*

# Equivalence proofs of surviving mutants, outside CI (a few minutes each)
mutants-prove:
	@python3 dv/mutants/prove.py $(MUTANT_IDS)

# Totals of the last runs, without running anything
test-report: $(VENV)/.installed
	@$(CHECK_RESULTS) $(MODEL_RUN) $(foreach test,$(TESTS),$(BUILD)/test/$(test)/$(SIM))

# Coverage
# Every test runs again under Verilator with coverage, in a folder of its own,
# and only runs in which every test case passed are merged. A test that only
# changes the start state differs on the simulator alone, so it is not repeated.
# The longest runs start first, and the shared top-level model is built first.
# COVERAGE_MIN=0 reports without the 90% check, and COVERAGE_POINTS=0 without
# the check of the test plan's cover points.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_TESTS ?= $(foreach test,$(TESTS),$(if $(filter x,$($(test)_START)),,$(test)))
COVERAGE_FIRST ?= $(TEST_FIRST) timeline flux
coverage_order = $(foreach test,$(COVERAGE_FIRST),$(filter $(test),$(COVERAGE_TESTS))) \
	$(filter-out $(COVERAGE_FIRST),$(COVERAGE_TESTS))
COVERAGE_MIN ?= 90
COVERAGE_POINTS ?= 1
COVERAGE_CONFIG_FILE := $(COVERAGE_BUILD)/exclusions.vlt
COVERAGE_SCRIPT = $(PYTHON) dv/scripts/coverage_report.py

.PHONY: coverage coverage-report

coverage: $(VENV)/.installed
	@rm -rf $(COVERAGE_BUILD)
	@$(COVERAGE_SCRIPT) config $(COVERAGE_CONFIG_FILE)
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) BUILD=$(COVERAGE_BUILD) VENV=$(VENV) \
	  RTL_COVERAGE=1 COVERAGE_CONFIG=$(COVERAGE_CONFIG_FILE) $(COVERAGE_MAKE_FLAGS) \
	  $(addprefix run-verilator-,$(coverage_order))
	@$(MAKE) --no-print-directory coverage-report

# Report of the last coverage runs, without running anything
coverage-report: $(VENV)/.installed
	@$(COVERAGE_SCRIPT) report \
	  $(foreach test,$(COVERAGE_TESTS),$(COVERAGE_BUILD)/test/$(test)/verilator) \
	  --build $(COVERAGE_BUILD) --min $(COVERAGE_MIN) --require-points $(COVERAGE_POINTS)

# Synthesis and layout
# make synth builds the full-size design at the slow corner and reports it in
# build/syn. make pnr takes every unit through synthesis, layout and the
# equivalence check in build/pnr, or one unit with UNIT=name. Units past
# 40,000 cells are laid out at the sizes given here, as syn/README.rst says.
UNITS := rqc_host_port rqc_calib_bank rqc_classical rqc_quantum_issue \
	rqc_timeline rqc_tone_synth rqc_flux rqc_readout rqc_results rqc_power
SYNTH_TOPS ?= $(if $(wildcard rtl/rqc_top.f),rqc_top,$(UNITS))
rqc_top_KEEP := $(UNITS)

# SYNTH_PARAMS sets parameters of the tops built alone, for example
# make synth SYNTH_TOPS=rqc_tone_synth SYNTH_PARAMS=TONES=8 for a readout-drive
# line.
SYNTH_PARAMS ?=

# The full design is built on one thread, which peaked at 17.7 GB in 58.6
# minutes on the release 1.1 RTL and at 17.2 GB in 33.5 minutes, with the
# machine otherwise quiet, after its boundary paths were moved. An earlier
# run on two threads had passed 13 GB when it was stopped.
rqc_top_THREADS := 1

PNR_UNITS ?= rqc_host_port rqc_calib_bank rqc_classical rqc_quantum_issue \
	rqc_timeline rqc_event_queue rqc_tone_synth rqc_flux rqc_readout rqc_results rqc_power
rqc_calib_bank_PNR_PARAMS := FILTER_CHANNELS=1
rqc_flux_PNR_PARAMS := CHANNELS=1 TAPS=4 SECTIONS=1
rqc_tone_synth_PNR_PARAMS := TONES=4
rqc_timeline_PNR_PARAMS := XY_LINES=1 RO_LINES=0 FLUX_CHANNELS=1 ACQ_LINES=1 QUEUE_DEPTH=4
# One event queue alone at its full depth, since the timeline run has four
rqc_event_queue_PNR_LIST := rtl/rqc_timeline.f
rqc_readout_PNR_PARAMS := LINES=1 TONES=1
rqc_results_PNR_PARAMS := RECORD_DEPTH=16 STATS_QUBITS=4
pnr_list = $(or $($(1)_PNR_LIST),rtl/$(1).f)
PNR_DIR = $(BUILD)/pnr/$(1)

.PHONY: synth pnr

synth:
	@$(MAKE) --no-print-directory -k $(addprefix $(BUILD)/syn/,$(addsuffix .done,$(SYNTH_TOPS)))
	@python3 tools/report.py synth $(BUILD)/syn $(SYNTH_TOPS)

$(BUILD)/syn/%.done: FORCE
	@rm -rf $(BUILD)/syn/$* $@
	@mkdir -p $(BUILD)/syn
	@echo "synth $*"
	@$(call synth_run,$*,rtl/$*.f,$(SYNTH_PARAMS),$(BUILD)/syn/$*,$($*_KEEP),$($*_THREADS)) > $(BUILD)/syn/$*.log 2>&1 \
	  || { tail -20 $(BUILD)/syn/$*.log; exit 1; }
	@touch $@

pnr:
	@$(MAKE) --no-print-directory -k $(addprefix $(BUILD)/pnr/,$(addsuffix .done,$(or $(UNIT),$(PNR_UNITS)))); \
	  status=$$?; python3 tools/report.py pnr $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS)) && exit $$status

$(BUILD)/pnr/%.done: FORCE
	@rm -rf $(call PNR_DIR,$*) $@
	@mkdir -p $(call PNR_DIR,$*)/equivalence/in $(call pnr_results,$*,,$(call PNR_DIR,$*))
	@echo "$(strip $($*_PNR_PARAMS) $(if $($*_PNR_LIST),block of $($*_PNR_LIST)))" > $(call PNR_DIR,$*)/params.txt
	@echo "pnr $* synthesis"
	@start=$$(date +%s); \
	  $(call synth_run,$*,$(call pnr_list,$*),$($*_PNR_PARAMS),$(call PNR_DIR,$*)/synth,) \
	  > $(call PNR_DIR,$*)/synth.log 2>&1 || { tail -20 $(call PNR_DIR,$*)/synth.log; exit 1; }; \
	  echo "synth $$(( $$(date +%s) - start ))" >> $(call PNR_DIR,$*)/runtime.txt
	@cp $(call PNR_DIR,$*)/synth/netlist.v $(call pnr_results,$*,,$(call PNR_DIR,$*))/1_2_yosys.v
	@cp syn/rqc.sdc $(call pnr_results,$*,,$(call PNR_DIR,$*))/1_2_yosys.sdc
	@echo "pnr $* layout"
	@start=$$(date +%s); \
	  $(call pnr_run,$*,$($*_PNR_PARAMS),$(call PNR_DIR,$*),$(call pnr_list,$*)) \
	  > $(call PNR_DIR,$*)/layout.log 2>&1 || { tail -20 $(call PNR_DIR,$*)/layout.log; exit 1; }; \
	  echo "layout $$(( $$(date +%s) - start ))" >> $(call PNR_DIR,$*)/runtime.txt
	@echo "pnr $* equivalence"
	@cp $(call pnr_results,$*,,$(call PNR_DIR,$*))/6_final.v $(call PNR_DIR,$*)/equivalence/in/net.v
	@cp -r $(call PNR_DIR,$*)/synth/stages $(call PNR_DIR,$*)/equivalence/in/stages
	@$(call eq_ref,$*,$(call pnr_list,$*),$($*_PNR_PARAMS),$(call PNR_DIR,$*)/equivalence/in/ref.v) \
	  > $(call PNR_DIR,$*)/equivalence/ref.log 2>&1 || { cat $(call PNR_DIR,$*)/equivalence/ref.log; exit 1; }
	@$(call eq_job,$*,$(call PNR_DIR,$*)/equivalence/in/ref.v) > $(call PNR_DIR,$*)/equivalence/job.yaml
	@start=$$(date +%s); \
	  ( $(call eq_run,$(call PNR_DIR,$*)/equivalence) ) > $(call PNR_DIR,$*)/equivalence/equivalence.out 2>&1; \
	  echo $$? > $(call PNR_DIR,$*)/equivalence/rc; \
	  echo "equivalence $$(( $$(date +%s) - start ))" >> $(call PNR_DIR,$*)/runtime.txt
	@touch $@

# Gate-level check
# make gate-sim runs the reset check and the Bell-state test on the netlist of
# make synth, in four states from unknown values. The bench flags any output
# that is unknown in a cycle after reset.
GATE_NETLIST = $(BUILD)/syn/rqc_top/netlist.v
GATE_TESTCASE ?= outputs_known_after_reset|bell_state
gate_top_TOP := rqc_top
gate_top_MODULE := test_gate_netlist
gate_top_FILES = $(GATE_SIM_OPTIONS) $(GATE_NETLIST) $(ASAP7_CELL_MODELS) $(GATE_MACRO_MODELS)
gate_top_START := x
gate_top_TIMEOUT := 14400
$(eval $(call test_rules,gate_top))
$(eval $(call model_rules,gate_top))

.PHONY: gate-sim

gate-sim:
	@test -f $(GATE_NETLIST) || { echo "gate-sim: $(GATE_NETLIST) is missing, run make synth first"; exit 1; }
	@$(MAKE) --no-print-directory test-gate_top TESTCASE='$(GATE_TESTCASE)'

# make gate-sim-reduced synthesizes rqc_top at the size of GATE_PARAMS
# (dv/tests/gate/test.mk) without kept units, so logic that drives only absent
# tones is swept away. It then runs the reset check and the short pulse test
# on that netlist, each in a simulation of its own, so that both start from
# unknown values. They run one after the other because the run on the release
# 1.1 RTL peaked at 11.0 GB.
GATE_REDUCED_DIR = $(BUILD)/gate/syn
GATE_REDUCED_FILES = $(GATE_SIM_OPTIONS) $(GATE_REDUCED_DIR)/netlist.v $(ASAP7_CELL_MODELS) $(GATE_MACRO_MODELS)
gate_reduced_reset_TOP := rqc_top
gate_reduced_reset_MODULE := test_gate
gate_reduced_reset_FILES = $(GATE_REDUCED_FILES)
gate_reduced_reset_START := x
gate_reduced_reset_TIMEOUT := 14400
gate_reduced_pulses_TOP := rqc_top
gate_reduced_pulses_MODULE := test_gate_pulses
gate_reduced_pulses_FILES = $(GATE_REDUCED_FILES)
gate_reduced_pulses_START := x
gate_reduced_pulses_TIMEOUT := 14400
$(foreach test,gate_reduced_reset gate_reduced_pulses,$(eval $(call test_rules,$(test)))$(eval $(call model_rules,$(test))))

# make gate-sim-bell does the same at the size of GATE_BELL_PARAMS, which
# keeps every tone, channel and queue entry of the Bell-state program, and
# runs the Bell-state test with only the words it reads loaded
# (dv/tests/gate/test_gate_bell.py) on that netlist.
GATE_BELL_DIR = $(BUILD)/gate-bell/syn
gate_bell_netlist_TOP := rqc_top
gate_bell_netlist_MODULE := test_gate_bell
gate_bell_netlist_FILES = $(GATE_SIM_OPTIONS) $(GATE_BELL_DIR)/netlist.v $(ASAP7_CELL_MODELS) $(GATE_MACRO_MODELS)
gate_bell_netlist_START := x
gate_bell_netlist_TIMEOUT := 14400
$(eval $(call test_rules,gate_bell_netlist))
$(eval $(call model_rules,gate_bell_netlist))

# $(call gate_synth,parameters,output dir)
define gate_synth
	@rm -rf $(2)
	@mkdir -p $(2)
	@echo "synth rqc_top $(1)"
	@$(call synth_run,rqc_top,rtl/rqc_top.f,$(1),$(2),) > $(2)/synth.log 2>&1 \
	  || { tail -20 $(2)/synth.log; exit 1; }
endef

.PHONY: gate-sim-reduced gate-synth-reduced gate-sim-bell gate-synth-bell

gate-synth-reduced:
	$(call gate_synth,$(GATE_PARAMS),$(GATE_REDUCED_DIR))

gate-sim-reduced: gate-synth-reduced
	@$(MAKE) --no-print-directory -j1 run-sim-gate_reduced_reset run-sim-gate_reduced_pulses
	@$(CHECK_RESULTS) $(BUILD)/test/gate_reduced_reset/$(SIM) $(BUILD)/test/gate_reduced_pulses/$(SIM)

gate-synth-bell:
	$(call gate_synth,$(GATE_BELL_PARAMS),$(GATE_BELL_DIR))

gate-sim-bell: gate-synth-bell
	@$(MAKE) --no-print-directory run-sim-gate_bell_netlist
	@$(CHECK_RESULTS) $(BUILD)/test/gate_bell_netlist/$(SIM)

tool-versions:
	@for command in $(TOOL_VERSION_COMMANDS); do \
	  tool=$${command%% *}; \
	  command -v $$tool > /dev/null || { echo "$$tool: not found"; exit 1; }; \
	  echo "$$command: $$($$command 2>&1 | head -1)"; \
	done

# Formal proofs
# Each task of formal/NAME.sby runs as a job of its own, so that it holds a
# job slot of its own, and a file without tasks runs whole. sby exits non-zero
# unless the task proves or reaches every cover, so a failed, undecided or
# timed-out proof fails the target. Every task gets a work folder of its own,
# which also holds its status database, because tasks of one file that shared
# a prefix also shared that database and one crashed opening it. The depth-262
# cover of the commit proof takes longest and starts first.
FORMAL_PROOFS := $(patsubst formal/%.sby,%,$(sort $(wildcard formal/*.sby)))
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' formal/$(1).sby)
FORMAL_RUNS := $(foreach proof,$(FORMAL_PROOFS),$(or $(addprefix $(proof).,$(call formal_tasks,$(proof))),$(proof)))
FORMAL_FIRST ?= rqc_commit.cover
formal_order = $(filter $(FORMAL_FIRST),$(FORMAL_RUNS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_RUNS))
FORMAL_STAMPS = $(addprefix $(BUILD)/formal/,$(addsuffix .ok,$(formal_order)))

.PHONY: formal

formal:
	@$(MAKE) --no-print-directory -k $(SUB_JOBS) $(FORMAL_STAMPS)
	@echo "formal proved: $(FORMAL_RUNS)"

$(BUILD)/formal/%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "formal $*"
	@sby -f -d $(BUILD)/formal/$*.work formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  > $(BUILD)/formal/$*.log 2>&1 \
	  || { grep -E 'summary: (engine|  |unreached)|DONE|ERROR' $(BUILD)/formal/$*.log; exit 1; }
	@grep -h 'DONE' $(BUILD)/formal/$*.log
	@touch $@

clean:
	rm -rf $(BUILD)

FORCE:
