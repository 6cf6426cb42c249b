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
VERILATOR_COVERAGE_FLAGS := --coverage-line --coverage-user
VERILATOR_MAKE_FLAGS := -j$(JOBS) OPT_FAST=-O2 OPT_SLOW=-O1

# $(call verilator_build,top,sources,defines,params,object dir)
verilator_build = verilator -cc --exe -Mdir $(5) --top-module $(1) \
	$(VERILATOR_FLAGS) $(if $(filter 1,$(RTL_COVERAGE)),$(VERILATOR_COVERAGE_FLAGS)) \
	-LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	-Irtl $(2) $(addprefix -D,$(3)) $(addprefix -G,$(4)) $(COCOTB_VERILATOR_CPP) \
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

# Elaboration with chip rules
# $(call elab_run,top,sources,trusted sources)
ELAB_GATE := rqc_clock_gate
elab_run = gatesyn lint --top $(1) --rules chip --no-latches \
	--blackbox $(ELAB_GATE) $(addprefix --ours ,$(3)) -I rtl $(2)

# Versions
TOOL_VERSION_COMMANDS := "poppy --version" "gatesyn --version" \
	"laypnr -version" "eqcheck --version" \
	"verilator --version" "slang --version"
