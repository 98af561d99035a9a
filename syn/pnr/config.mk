# ============================================================================
# config.mk : layout settings of one block, ASAP7
# ============================================================================
# One file for every block. The caller sets DESIGN_NAME (the block's top
# module) and BLOCK_NETLIST (its synthesized netlist), and may set
# BLOCK_UTILIZATION for a block whose macros need more room.

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM    = asap7
export DESIGN_NAME ?= evn_rob

# ============================================================================
# Design inputs
# ============================================================================
export SYNTH_NETLIST_FILES = $(BLOCK_NETLIST)
export SDC_FILE            = $(abspath $(PNR_DIR)/../evn.sdc)

# ============================================================================
# Corners
# ============================================================================
# The macros have one timing library, used at both corners
RAM_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION  ?= $(if $(BLOCK_UTILIZATION),$(BLOCK_UTILIZATION),45)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# ============================================================================
# Timing repair
# ============================================================================
# A small positive margin keeps hold met after the router's detours
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100

# ============================================================================
# Routing
# ============================================================================
# Blocks that route clean converge in under ten iterations. The cap ends a
# block that does not converge in reasonable time, with its faults reported.
export DETAILED_ROUTE_END_ITERATION = 30

# ============================================================================
# Reports
# ============================================================================
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corner_report.tcl
