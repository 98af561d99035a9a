# ============================================================================
# hard_block.mk : layout settings of a block placed whole by its parent
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# The block's power grid ends at M5, where the parent's M6 straps meet its
# pins, so it takes the platform's grid for blocks.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# The parent's M6 straps run over the block, so its signals stay at M5 and
# below, where its abstract view leaves M6 free
export MAX_ROUTING_LAYER = M5
