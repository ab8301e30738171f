# =============================================================================
# boundary.tcl : unit boundary timing of the top run
# =============================================================================

# =============================================================================
# Settings
# =============================================================================
# A unit output is valid 556 ps after the clock edge, and an input reaches
# its first register in the rest of the period (syn/pnr/constraint.sdc), so
# an input pin must see its arrival by 556 ps and an output pin its required
# time no earlier than 556 ps
set port_budget   556.0
set clock_period  [get_property [get_clocks core_clock] period]
set output_limit  $port_budget
set skipped_ports {i_clk}

# Moves the top ports out of reach in the second pass (ps)
set port_offset   100000.0

set unit_names {}
foreach model $models {
  lappend unit_names [file tail [file dirname $model]]
}

# OpenSTA gives an unconstrained pin an infinite arrival or slack
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# Worst arrival or required time over rise and fall, or "" where the pin has
# none. An input needs only its arrival, an output also a path to a check.
proc pin_worst {pin kind} {
  set worst ""
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {![finite $arrival]} {
      continue
    }
    if {$kind eq "arrival"} {
      if {$worst eq "" || $arrival > $worst} {
        set worst $arrival
      }
    } elseif {[finite $slack]} {
      set value [expr {$arrival + $slack}]
      if {$worst eq "" || $value < $worst} {
        set worst $value
      }
    }
  }
  return $worst
}

# Latest arrival over rise and fall, or "" where the pin has none
proc pin_arrival {pin} {
  set worst ""
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    if {[finite $arrival] && ($worst eq "" || $arrival > $worst)} {
      set worst $arrival
    }
  }
  return $worst
}

# Whether a pin has an arc of its own cell or model, wires aside
proc has_cell_arc {pin} {
  foreach edge [concat [get_timing_edges -from $pin] [get_timing_edges -to $pin]] {
    set from [get_full_name [$edge from_pin]]
    set to [get_full_name [$edge to_pin]]
    if {[string range $from 0 [string last / $from]] eq [string range $to 0 [string last / $to]]} {
      return 1
    }
  }
  return 0
}

# Why a pin has no timing: no net to another pin, a constant, no arc of the
# unit model on it, no timed start point before it, or no check after an
# output that has an arrival. Any other pin is untimed
# for no known reason. The fan-in and fan-out searches are flat, stop at
# start and end points, and do not pass constants (OpenSTA's all_fanin and
# all_fanout are not in OpenROAD).
proc untimed_reason {pin} {
  set net [$pin net]
  if {$net eq "NULL" || [llength [get_pins -quiet -of_objects $net]] + \
      [llength [get_ports -quiet -of_objects $net]] < 2} {
    return unconnected
  }
  if {[sta::pin_sim_logic_value $pin] in {0 1}} {
    return constant
  }
  if {![has_cell_arc $pin]} {
    return no_model_arc
  }
  if {[pin_arrival $pin] eq ""} {
    foreach start [sta::find_fanin_pins [list $pin] 1 1 0 0 0 0] {
      if {[pin_arrival $start] ne ""} {
        return unknown
      }
    }
    return no_source
  }
  foreach end [sta::find_fanout_pins [list $pin] 1 1 0 0 0 0] {
    if {[$end is_top_level_port] || ([get_property $end direction] eq "input" && [has_cell_arc $end])} {
      return unknown
    }
  }
  return no_check
}

# Boundary pins of every unit instance
set cells {}
foreach cell [get_cells *] {
  if {[lsearch -exact $unit_names [get_property $cell ref_name]] < 0} {
    continue
  }
  set pins {}
  foreach pin [get_pins -of_objects $cell] {
    set port [get_property $pin lib_pin_name]
    if {[lsearch -exact $skipped_ports [regsub {\[\d+\]$} $port ""]] < 0} {
      lappend pins $pin
    }
  }
  lappend cells $cell $pins
}

# =============================================================================
# Two passes
# =============================================================================
# The first pass takes every path. The second moves the top's own ports a
# long way out, so it sees only the paths between units and glue registers.
# A unit pin fed straight from a top input arrives after the port budget by
# the delay of the driving cell alone, and its unit run already times it.
set values [dict create]
foreach pass {all internal} {
  puts "boundary: pass $pass at [clock format [clock seconds] -format %T]"
  if {$pass eq "internal"} {
    set top_inputs [delete_from_list [all_inputs] [get_ports $skipped_ports]]
    set_input_delay [expr {-$port_offset}] -clock core_clock $top_inputs
    set_output_delay [expr {-$port_offset}] -clock core_clock [all_outputs]
  }
  foreach {cell pins} $cells {
    foreach pin $pins {
      set kind [expr {[get_property $pin direction] eq "input" ? "arrival" : "required"}]
      set value [pin_worst $pin $kind]
      if {$pass eq "internal" && $value ne "" && abs($value) > $port_offset / 2} {
        set value ""
      }
      dict set values $pass [get_full_name $pin] $value
    }
  }
}

# =============================================================================
# Report
# =============================================================================
puts "boundary: report at [clock format [clock seconds] -format %T]"
set report [open $out_dir/boundary.txt w]
puts $report "clock period $clock_period port budget $port_budget output limit $output_limit"
set counts [dict create]
set reasons {unconnected constant no_model_arc no_source no_check unknown}
foreach name [concat {late_all late_internal early_all early_internal} $reasons] {
  dict set counts $name 0
}
set untimed_pins {}

foreach {cell pins} $cells {
  set worst [dict create]
  foreach pin $pins {
    set name [get_full_name $pin]
    set port [get_property $pin lib_pin_name]
    set direction [expr {[get_property $pin direction] eq "input" ? "in" : "out"}]
    dict incr worst count_$direction
    if {[dict get $values all $name] eq ""} {
      set reason [untimed_reason $pin]
      dict incr counts $reason
      if {$reason ne "unconnected"} {
        lappend untimed_pins "$reason $name"
      }
      continue
    }
    foreach pass {all internal} {
      set value [dict get $values $pass $name]
      if {$value eq ""} {
        continue
      }
      set key ${direction}_$pass
      if {$direction eq "in"} {
        if {$value > $port_budget} {
          dict incr counts late_$pass
        }
        set worse [expr {![dict exists $worst $key] || $value > [lindex [dict get $worst $key] 0]}]
      } else {
        if {$value < $output_limit} {
          dict incr counts early_$pass
        }
        set worse [expr {![dict exists $worst $key] || $value < [lindex [dict get $worst $key] 0]}]
      }
      if {$worse} {
        dict set worst $key [list $value $port]
      }
    }
  }
  set fields {}
  foreach key {in_all in_internal out_all out_internal} {
    if {[dict exists $worst $key]} {
      lassign [dict get $worst $key] value port
      lappend fields [format %.1f $value] $port
    } else {
      lappend fields none none
    }
  }
  set inputs [expr {[dict exists $worst count_in] ? [dict get $worst count_in] : 0}]
  set outputs [expr {[dict exists $worst count_out] ? [dict get $worst count_out] : 0}]
  puts $report [format "instance %s unit %s inputs %d arrival %s at %s internal %s at %s\
outputs %d required %s at %s internal %s at %s" [get_full_name $cell] [get_property $cell ref_name] \
    $inputs {*}[lrange $fields 0 3] $outputs {*}[lrange $fields 4 7]]
}

puts $report "inputs later than budget [dict get $counts late_all]"
puts $report "inputs later than budget from units and glue [dict get $counts late_internal]"
puts $report "outputs required before limit [dict get $counts early_all]"
puts $report "outputs required before limit from units and glue [dict get $counts early_internal]"
foreach reason $reasons {
  puts $report "pins untimed $reason [dict get $counts $reason]"
}
foreach line $untimed_pins {
  puts $report "untimed $line"
}
close $report
