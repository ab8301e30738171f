# =============================================================================
# final_report.tcl : per-corner slack, route status, cells and area
# =============================================================================
# Sourced by the flow after its final report (POST_FINAL_REPORT_TCL), with
# the routed design and its parasitics loaded.

set report_path [file join $::env(REPORTS_DIR) 6_mi_signoff.rpt]
set report [open $report_path w]

# =============================================================================
# Worst slack per corner
# =============================================================================
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack]
    if {[llength $path_ends] == 0} {
      puts $report "slack $corner $check none"
    } else {
      set slack [sta::format_time [[lindex $path_ends 0] slack] 1]
      puts $report "slack $corner $check $slack"
    }
  }
}

# =============================================================================
# Cells and area
# =============================================================================
set block [ord::get_db_block]
set microns [[$block getTech] getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]

set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# =============================================================================
# Route status
# =============================================================================
# A signal net with two or more pins and no wire is counted as unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

close $report
