# =============================================================================
# block.mk : OpenROAD flow configuration of one block, ASAP7
# =============================================================================
# The flow's hierarchical mode reads this file for every block of a unit
# without a folder of its own, with DESIGN_NAME and DESIGN_NICKNAME set.

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Power pins on M5, where the unit's grid (the platform's grid for designs
# with BLOCKS) connects to them from M6. The RAM macros inside a block are
# joined to its grid, and the floorplan stops if an instance is left off it.
export PDN_TCL      = $(MI_ROOT)/syn/pnr/block_pdn.tcl
export POST_PDN_TCL = $(MI_ROOT)/syn/pnr/power_check.tcl
