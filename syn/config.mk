# OpenROAD flow configuration for Plaster-WUS on ASAP7

PLW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# The whole design by default, or one unit top when the command line sets DESIGN_NAME
export PLATFORM = asap7
export DESIGN_NAME ?= plw_top
export DESIGN_NICKNAME = plw
export VERILOG_FILES = $(addprefix $(PLW_ROOT)/,$(shell sed -e 's/\#.*//' $(PLW_ROOT)/rtl/plw.f))
export SDC_FILE = $(PLW_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Keep the hierarchy through generic synthesis and mapping. A flat netlist of
# the whole block spends most of an hour in the coarse checks and optimizations,
# while identical submodules (the decoder's path banks) are mapped once here.
export SYNTH_HIERARCHICAL = 1

# Raise the flow's memory limit to the largest constant table. Every array over
# 4,096 bits that Yosys still infers here is a ROM (hashing powers, modulo spans,
# CRC remainders, polar reliability and rank), which maps to logic; every RAM of
# that size sits behind a wrapper and is a macro.
export SYNTH_MEMORY_MAX_BITS = 8192

# Map the decoder clock gate to the library cell instead of its latch model
export VERILOG_DEFINES = -D PLW_ASAP7_ICG

# List every shape the RAM wrappers can select, so that a new wrapper instance needs no
# change here. Synthesis reads them as black boxes from their Liberty.
include $(PLW_ROOT)/syn/macros.mk
export ADDITIONAL_LEFS = $(foreach macro,$(PLW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PLW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
# Repair hold to 20 ps of slack on the estimated wires, because the extracted
# parasitics of the routed design take a few picoseconds off the shortest paths.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(PLW_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PLW_ROOT)/syn/pnr_repair.tcl
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export NUM_CORES ?= $(shell nproc)
