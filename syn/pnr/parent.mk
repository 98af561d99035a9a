# ============================================================================
# parent.mk : layout settings of a block built around hard blocks
# ============================================================================
# The caller sets HARD_BLOCKS to the result stem of each hard block's layout
# (folder and top module), where the block's abstract views were written.

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# ============================================================================
# Hard blocks
# ============================================================================
export ADDITIONAL_LEFS += $(addsuffix .lef,$(HARD_BLOCKS))
export WC_LIB_FILES    += $(addsuffix _WC.lib,$(HARD_BLOCKS))
export BC_LIB_FILES    += $(addsuffix _BC.lib,$(HARD_BLOCKS))
export ADDITIONAL_GDS   = $(foreach block,$(HARD_BLOCKS),$(dir $(block))6_final.gds)

# Each hard block has hundreds of pins along its edges, so a ring around it is
# kept free of cells for the wires that reach them
export MACRO_PLACE_HALO = 6 6

# The platform's grid for a parent of blocks, which joins M6 straps to the
# blocks' M5 power pins
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
