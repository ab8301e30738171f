# =============================================================================
# power_check.tcl : supply connectivity after the power grid
# =============================================================================
# Sourced by the flow after pdngen (POST_PDN_TCL). Cells are not yet placed,
# so only fixed instances (macros, tap cells) are checked, and any of them
# off the grid stops the flow.

set macros 0
set others 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [$inst isFixed] } {
    if { [$inst isBlock] } {
      incr macros
    } else {
      incr others
    }
  }
}

foreach net {VDD VSS} {
  check_power_grid -floorplanning -net $net \
    -error_file $::env(REPORTS_DIR)/2_4_power_check_$net.rpt
  puts "power_check: $macros macros and $others other fixed instances connected on $net"
}
