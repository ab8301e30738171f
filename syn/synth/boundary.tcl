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
set clock_period  [get_property [get_clocks clk] period]
set output_limit  $port_budget
set skipped_ports {i_clk i_rst_n}

set unit_names {}
foreach model $models {
  lappend unit_names [file tail [file dirname $model]]
}

# OpenSTA gives an unconstrained pin an infinite arrival or slack
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# Worst value over rise and fall, or "" where the pin carries no timing
proc pin_worst {pin kind} {
  set worst ""
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {![finite $arrival] || ![finite $slack]} {
      continue
    }
    if {$kind eq "arrival"} {
      set value $arrival
      if {$worst eq "" || $value > $worst} {
        set worst $value
      }
    } else {
      set value [expr {$arrival + $slack}]
      if {$worst eq "" || $value < $worst} {
        set worst $value
      }
    }
  }
  return $worst
}

# =============================================================================
# Boundary pins
# =============================================================================
set report [open $out_dir/boundary.txt w]
puts $report "clock period $clock_period port budget $port_budget output limit $output_limit"
set late_inputs 0
set early_outputs 0
set untimed_pins 0

foreach cell [get_cells *] {
  set unit [get_property $cell ref_name]
  if {[lsearch -exact $unit_names $unit] < 0} {
    continue
  }
  set inputs 0
  set outputs 0
  set in_worst ""
  set in_pin "none"
  set out_worst ""
  set out_pin "none"
  foreach pin [get_pins -of_objects $cell] {
    set port [get_property $pin lib_pin_name]
    if {[lsearch -exact $skipped_ports [regsub {\[\d+\]$} $port ""]] >= 0} {
      continue
    }
    if {[get_property $pin direction] eq "input"} {
      set value [pin_worst $pin arrival]
      incr inputs
      if {$value eq ""} {
        incr untimed_pins
      } else {
        if {$value > $port_budget} {
          incr late_inputs
        }
        if {$in_worst eq "" || $value > $in_worst} {
          set in_worst $value
          set in_pin $port
        }
      }
    } else {
      set value [pin_worst $pin required]
      incr outputs
      if {$value eq ""} {
        incr untimed_pins
      } else {
        if {$value < $output_limit} {
          incr early_outputs
        }
        if {$out_worst eq "" || $value < $out_worst} {
          set out_worst $value
          set out_pin $port
        }
      }
    }
  }
  set in_text [expr {$in_worst eq "" ? "none" : [format %.1f $in_worst]}]
  set out_text [expr {$out_worst eq "" ? "none" : [format %.1f $out_worst]}]
  puts $report [format "instance %s unit %s inputs %d arrival %s at %s outputs %d required %s at %s" \
    [get_full_name $cell] $unit $inputs $in_text $in_pin $outputs $out_text $out_pin]
}

puts $report "inputs later than budget $late_inputs"
puts $report "outputs required before limit $early_outputs"
puts $report "pins without timing $untimed_pins"
close $report
