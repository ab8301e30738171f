# =============================================================================
# power_check.tcl : supply connectivity after the power grid
# =============================================================================
# Sourced by the flow after pdngen (POST_PDN_TCL). Cells are not yet placed,
# so only placed instances (macros, tap cells) are checked, and any of them
# off the grid stops the flow.

foreach net {VDD VSS} {
  check_power_grid -floorplanning -net $net \
    -error_file $::env(REPORTS_DIR)/2_4_power_check_$net.rpt
  puts "power_check: every placed instance on $net is connected"
}
