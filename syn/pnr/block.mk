# =============================================================================
# block.mk : OpenROAD flow configuration of one block, ASAP7
# =============================================================================
# The flow's hierarchical mode reads this file for every block of a unit
# without a folder of its own, with DESIGN_NAME and DESIGN_NICKNAME set.

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
