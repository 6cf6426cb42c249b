# Tool commands and options, included by the top Makefile

# Simulator
# cocotb reaches it through the VPI library that cocotb builds for Icarus.
SIM ?= poppy
SIM_TIMESCALE := 1ns/1ps
COCOTB_VPI_LIB = $(shell $(VENV)/bin/cocotb-config --lib-name-path vpi icarus)

# $(call poppy_run,top,sources,defines,params,seed,random-start module,start)
# A start of x runs four-state from unknown values. The two-state random start
# hides a clock gate that makes its edge a delta late, which only the
# four-state run shows.
poppy_run = poppy sim --timescale $(SIM_TIMESCALE) \
	-vpi $(COCOTB_VPI_LIB) \
	-I rtl --top $(1) $(2) \
	$(addprefix -D,$(3)) $(addprefix -G ,$(4)) --seed $(5) \
	$(if $(filter x,$(7)),,--two-state=random:$(5) --two-state-module $(6))

# Verilator under cocotb
VERILATOR_FLAGS := --timescale $(SIM_TIMESCALE) --assert \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--vpi --public-flat-rw --prefix Vtop -o Vtop
VERILATOR_COVERAGE_FLAGS = --coverage-line --coverage-user $(COVERAGE_CONFIG)
VERILATOR_MAKE_FLAGS = $(SUB_JOBS) OPT_FAST=-O2 OPT_SLOW=-O1

# $(call verilator_build,top,sources,defines,params,object dir)
verilator_build = verilator -cc --exe -Mdir $(5) --top-module $(1) \
	$(VERILATOR_FLAGS) $(if $(filter 1,$(RTL_COVERAGE)),$(VERILATOR_COVERAGE_FLAGS)) \
	-LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	-Irtl dv/verilator.vlt $(2) $(addprefix -D,$(3)) $(addprefix -G,$(4)) $(COCOTB_VERILATOR_CPP) \
	&& $(MAKE) -s -C $(5) -f Vtop.mk $(VERILATOR_MAKE_FLAGS)

# $(call verilator_run,object dir,seed,output dir)
verilator_run = $(1)/Vtop +verilator+seed+$(2) +verilator+rand+reset+2 \
	$(if $(filter 1,$(RTL_COVERAGE)),+verilator+coverage+file+$(3)/coverage.dat)

# Lint
# $(call lint_verilator,top,sources,defines)
lint_verilator = verilator --lint-only -Wall -Irtl rtl/lint_waivers.vlt \
	$(addprefix -D,$(3)) --top-module $(1) $(2)

# $(call lint_slang,tops,sources,library sources,defines)
# Macro models serve every list, so most go unused in the pass that reads them.
lint_slang = slang -q -Weverything -Werror --error-limit=0 -Irtl \
	$(addprefix -D,$(4)) $(addprefix --top ,$(1)) $(2) \
	$(if $(3),-Wno-unused-def $(addprefix -v ,$(3)))

# $(call lint_checkers,top,sources,checkers)
# A checker port connected to a name that the bound module lacks would become
# an implicit net and watch nothing, so such a net is an error here.
lint_checkers = slang -q -Irtl --top $(1) $(2) $(3) -Wunused-implicit-net -Werror=unused-implicit-net

# Elaboration with chip rules
# $(call elab_run,top,sources,trusted sources)
ELAB_GATE := rqc_clock_gate
elab_run = gatesyn lint --top $(1) --rules chip --no-latches \
	--blackbox $(ELAB_GATE) $(addprefix --ours ,$(3)) -I rtl $(2)

# Coverage
# Coverage builds leave out -j, so each Verilator build takes its compile jobs
# from the job slots of make coverage. They compile at -O1, and the run-once
# code at -O0, because the compile takes far longer than the Python side of
# the tests leaves to gain. COVERAGE_CONFIG names the configuration file,
# written from the exclusions list, that turns coverage off on the excluded
# lines.
COVERAGE_MAKE_FLAGS := VERILATOR_MAKE_FLAGS='OPT_FAST=-O1 OPT_SLOW=-O0'

# Versions
TOOL_VERSION_COMMANDS := "poppy --version" "gatesyn --version" \
	"laypnr -version" "eqcheck --version" \
	"verilator --version" "slang --version" "verilator_coverage --version" \
	"yosys -V" "sby --version"

# Synthesis
# gatesyn takes its time unit from the first library, so the cell libraries in
# picoseconds come before the SRAM macros, whose Liberty files are in
# nanoseconds. Only the slow corner is read.
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib, \
	fakeram7_256x256 fakeram_256x128 fakeram7_2048x39 fakeram7_256x32))
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call synth_run,top,file lists,parameters,output dir,kept modules,threads)
synth_run = SYNTH_TOP=$(1) SYNTH_LISTS='$(2)' SYNTH_PARAMS='$(3)' \
	SYNTH_OUT=$(4) SYNTH_KEEP='$(5)' SYNTH_LIBS='$(SYNTH_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_SDC=syn/rqc.sdc \
	SYNTH_THREADS=$(or $(6),$(JOBS)) gatesyn tools/synth.tcl

# Layout
# The stock flow runs on laypnr and starts from the gatesyn netlist. Naming
# 1_2_yosys.v and its SDC with -o keeps make from redoing synthesis.
# $(call pnr_run,unit,parameters,work dir,file list)
pnr_results = $(3)/results/asap7/$(1)/base
pnr_run = env MAKEFLAGS= make -C $(3) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(1) UNIT_LIST=$(4) \
	UNIT_PARAMS='$(subst =, ,$(2))' \
	WORK_HOME=$(abspath $(3)) NUM_CORES=$(JOBS) \
	OPENROAD_EXE=$(shell command -v laypnr) \
	SYNTH_NETLIST_FILES=$(abspath $(call pnr_results,$(1),$(2),$(3)))/1_2_yosys.v \
	-o $(abspath $(call pnr_results,$(1),$(2),$(3)))/1_2_yosys.v \
	-o $(abspath $(call pnr_results,$(1),$(2),$(3)))/1_2_yosys.sdc finish

# Equivalence
# eqcheck refuses inputs in its working folder and paths through links, so it
# runs in the real folder with its inputs one level below. The reference is the
# RTL as gatesyn reads it, and the synthesis stages only guide the search.
# $(call eq_ref,top,file lists,parameters,reference file)
eq_ref = gatesyn ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) \
	$(addprefix -G ,$(3)) -I rtl $(addprefix -f ,$(2)) \
	--findings $(4).findings -o $(4)

# $(call eq_job,top,reference) prints the job for in/ref.v, in/net.v and
# in/stages
EQ_BUDGET ?= 3600
eq_job = python3 tools/eq_job.py $(1) $(2) $(EQ_BUDGET) $(SYNTH_LIBS)

# $(call eq_run,dir)
eq_run = cd $(1) && eqcheck --config job.yaml

# Gate-level simulation
# The kit's cell models run with their timing checks off. Their clock-gate
# model stands in for the project's own, which serves the RTL tests.
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_OPTIONS := -nospecify
GATE_MACRO_MODELS = $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(MACRO_MODELS))

# One module of a file list synthesized alone, for example
# make synth-module MODULE=rqc_flux_filter MODULE_LIST=rtl/rqc_flux.f
.PHONY: synth-module

synth-module:
	@rm -rf $(BUILD)/syn/$(MODULE) $(BUILD)/syn/$(MODULE).log
	@mkdir -p $(BUILD)/syn
	@echo "synth $(MODULE) from $(MODULE_LIST)"
	@$(call synth_run,$(MODULE),$(MODULE_LIST),$(SYNTH_PARAMS),$(BUILD)/syn/$(MODULE),,) \
	  > $(BUILD)/syn/$(MODULE).log 2>&1 || { tail -20 $(BUILD)/syn/$(MODULE).log; exit 1; }
	@python3 tools/report.py synth $(BUILD)/syn $(MODULE)
