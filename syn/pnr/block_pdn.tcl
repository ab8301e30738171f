# =============================================================================
# block_pdn.tcl : power grid of a block, RAM macros included
# =============================================================================
# The platform's grid for blocks has no macro grid, and the RAM macros have
# their supply pins on M4, so they were left unpowered. A grid for every
# macro joins those pins to the M5 stripes that cross it, as the platform's
# grid for whole designs does.

source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# =============================================================================
# Macro grid
# =============================================================================
define_pdn_grid -name {macro} -voltage_domains {CORE} -macro -default \
  -halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
add_pdn_connect -grid {macro} -layers {M4 M5}
