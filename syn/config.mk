# Layout settings for OpenROAD-flow-scripts, shared by every unit
#
# UNIT names the top module, UNIT_LIST its file list (rtl/UNIT.f unless a
# block is taken from a larger unit's list), and UNIT_PARAMS the parameters of
# a reduced-size run as name value pairs (CHANNELS 2).

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RQC_HOME := $(abspath $(SYN_DIR)/..)

UNIT ?= rqc_classical
UNIT_LIST ?= rtl/$(UNIT).f
UNIT_PARAMS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Sources
list_files = $(foreach word,$(filter-out -f,$(shell cat $(1))),$(if $(filter %.f,$(word)),$(call list_files,$(RQC_HOME)/$(word)),$(RQC_HOME)/$(word)))

export VERILOG_FILES = $(sort $(call list_files,$(RQC_HOME)/$(UNIT_LIST)))
export VERILOG_INCLUDE_DIRS = $(RQC_HOME)/rtl
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE = $(SYN_DIR)/rqc.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros
# The RAM wrapper picks from these four, and a unit that uses none of them
# only gets a note that the masters are loaded and unused.
RQC_MACROS = fakeram7_256x256 fakeram_256x128 fakeram7_2048x39 fakeram7_256x32

export ADDITIONAL_LEFS = $(foreach macro,$(RQC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RQC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Per-corner timing and routing figures after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Clock tree
# The tree is balanced to the pins of the clock gates, and the ungated
# registers are not delayed to wait for the gated branches behind them. With
# that padding every register of the host port sat about 735 ps behind the
# clock port, so each path from an input port (56 ps minimum delay) needed
# about 700 ps of hold delay, more buffers than hold repair may add.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay

# Setup margin
# Repair aims 80 ps above zero setup slack, because detailed routing took 50
# to 66 ps off the tone synthesis paths from its ports that repair on the
# global routes had left just above zero.
export SETUP_SLACK_MARGIN ?= 80

# Hold margin
# Repair aims 20 ps above zero hold slack, because extraction after routing
# took a macro data pin fed from a port 1.4 ps below zero at the fast corner.
export HOLD_SLACK_MARGIN ?= 20

# Pins on every track
# Some units have several thousand port bits on a small die, more than pins
# on every second track can hold.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
