# OpenROAD flow configuration for Krump-LOD and the texture sampler on ASAP7

KRL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = krl_top
export DESIGN_NICKNAME = krl_top

# Sources
# The simulation models of the register files stay out, because the flow takes
# the macros from their LEF and Liberty views.
# The sampler's modules come from its own file list.
KRL_FILE_LIST = $(if $(filter krl_smp_%,$(DESIGN_NAME)),rtl/krl_smp.f,rtl/krl.f)
export VERILOG_FILES = $(addprefix $(KRL_ROOT)/, \
    $(filter-out rtl/macros/%,$(shell cat $(KRL_ROOT)/$(KRL_FILE_LIST)))) \
    $(KRL_ROOT)/syn/macro_stubs.sv
export SDC_FILE = $(KRL_ROOT)/syn/constraints.sdc

# Synthesis
# The slang frontend defines SYNTHESIS and ignores assertions, so every
# `ifndef SYNTHESIS block is left out.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_CANONICALIZE_TCL = $(KRL_ROOT)/syn/canonicalize.tcl

# Register-file macros
export ADDITIONAL_LEFS = \
    $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
    $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = \
    $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
    $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# The macros have one Liberty view, so it serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair
# Repair leaves 20 ps of hold slack, because detailed routing can still take
# a few ps from a clock-to-macro path that global routing left just met.
export PRE_CTS_TCL = $(KRL_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KRL_ROOT)/syn/hold_repair.tcl
export HOLD_SLACK_MARGIN = 20

# Global routing
# A little overflow can remain next to the macros' pins after global routing.
# Detailed routing must clear it, and make pnr fails on any violation left.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 \
    -verbose -allow_congestion

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
