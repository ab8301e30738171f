# =============================================================================
# block.mk : OpenROAD flow configuration of one block, ASAP7
# =============================================================================
# The flow's hierarchical mode reads this file for every block of a unit
# without a folder of its own, with DESIGN_NAME and DESIGN_NICKNAME set.

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Power pins on M5, where the unit's grid (the platform's grid for designs
# with BLOCKS) connects to them from M6
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
