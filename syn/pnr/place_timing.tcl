# =============================================================================
# place_timing.tcl : Setup timing of a placed design at WC
# =============================================================================
# Run by the flow's run target with PLACE_ODB naming a result of the place
# steps. PLACE_THROUGH, when set, lists pin patterns, and the worst path
# through each is also reported with its wire share.

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PLACE_ODB) 2_floorplan.sdc
estimate_parasitics -placement
set corner [expr { [env_var_exists_and_non_empty CORNERS] ? {-corner WC} : {} }]

# =============================================================================
# Design
# =============================================================================
puts "place_timing: $::env(PLACE_ODB)"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max {*}$corner -group_path_count 5 -endpoint_path_count 1 \
  -format end -digits 1
report_checks -path_delay max {*}$corner -fields {input_pins fanout cap slew} -digits 1

# =============================================================================
# Wire share
# =============================================================================
# Output pins carry a fanout, and the increment of an input pin is the wire
# delay from its driver
proc report_wire_share { selection corner } {
  sta::redirect_string_begin
  report_checks -path_delay max {*}$corner {*}$selection \
    -fields {input_pins fanout} -digits 1
  set report [sta::redirect_string_end]
  puts $report

  set wire 0.0
  set cells 0
  foreach line [split $report "\n"] {
    if { [regexp {^\s*([-0-9.]+)\s+data arrival time} $line -> arrival] } {
      break
    }
    if { [regexp {^\s*([0-9]+)\s+[-0-9.]+\s+[-0-9.]+\s+[\^v]\s} $line] } {
      incr cells
    } elseif { [regexp {^\s*([-0-9.]+)\s+[-0-9.]+\s+[\^v]\s+\S+\s+\((\S+)\)} $line \
        -> increment cell] && $cells > 0 && $cell != "out" } {
      set wire [expr { $wire + $increment }]
    }
  }
  puts [format "place_timing: %d cells, %.1f ps of wire in a %.1f ps arrival (%.0f%%)" \
    $cells $wire $arrival [expr { 100.0 * $wire / $arrival }]]
}

foreach through [env_var_or_empty PLACE_THROUGH] {
  set pins [get_pins -quiet $through]
  if { [llength $pins] == 0 } {
    error "place_timing: no pin matches $through"
  }
  puts "place_timing: through $through"
  report_wire_share [list -through $pins] $corner
}

# A submodule placed alone (mi_sal) keeps the unit port budgets, although its
# ports face unregistered logic of its unit, so its worst path may be a port
# path that does not exist in the unit. The worst path between two flops is
# given for that reason.
puts "place_timing: between registers"
report_wire_share [list -from [all_registers -clock_pins] -to [all_registers -data_pins]] $corner
