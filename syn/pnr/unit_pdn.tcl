# =============================================================================
# unit_pdn.tcl : power grid of a unit around its blocks
# =============================================================================
# The platform's grid for designs with blocks joins every macro from M5 to
# M6. That fits the block abstracts, whose supply pins are M5 stripes, but
# RAM macros left in the unit have their supply pins on M4 and were left
# unpowered. Their pins are joined to the M5 stripes that cross them, as
# block_pdn.tcl does inside a block. A block abstract has no M4 supply shape,
# so the added connection leaves the blocks as they were.

source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl

add_pdn_connect -grid {ElementGrid} -layers {M4 M5}
