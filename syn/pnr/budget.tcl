# =============================================================================
# budget.tcl : block port budgets of the hierarchical layouts
# =============================================================================
# Run once per design and corner (BUDGET_MODE block or unit, BUDGET_CORNER
# WC then BC). The WC run buffers the netlist and writes it, and the BC run
# times that same netlist.

# =============================================================================
# Settings
# =============================================================================
set mode       $::env(BUDGET_MODE)
set design     $::env(BUDGET_DESIGN)
set corner     $::env(BUDGET_CORNER)
set out_dir    $::env(BUDGET_OUT)
set blocks     [expr {[info exists ::env(BUDGET_BLOCKS)] ? $::env(BUDGET_BLOCKS) : ""}]
set macro_libs $::env(SYNTH_MACRO_LIBS)
set sdc_file   $::env(SYNTH_SDC)
set platform   $::env(FLOW_HOME)/platforms/asap7
set lib_dir    $platform/lib/NLDM

set port_budget  556.0
set input_limit  $port_budget
set skipped      {i_clk i_rst_n}

# Moves the unit ports far out of reach or far ahead (ps)
set offset       100000.0

set corner_tag [dict get {WC SS BC FF} $corner]
set cell_libs [concat \
  [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_${corner_tag}_nldm_*.lib.gz] \
  [glob $lib_dir/asap7sc7p5t_SEQ_RVT_${corner_tag}_nldm_*.lib]]

# =============================================================================
# Design
# =============================================================================
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $macro_libs {
  read_lef $platform/lef/[file rootname [file tail $lib]].lef
}
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}

# Each block of the unit is a cell of its boundary model, with a pin-only
# LEF master for OpenROAD's netlist reader
if {$mode eq "unit"} {
  set lef [open $out_dir/models.lef w]
  puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;"
  foreach block $blocks {
    set model $out_dir/$block/model_$corner.lib
    read_liberty $model
    set file [open $model]
    set text [read $file]
    close $file
    puts $lef "MACRO $block\n  CLASS BLOCK ;\n  SIZE 1 BY 1 ;"
    foreach {match pin direction} [regexp -all -inline {pin\("([^"]+)"\) \{\s*direction : (\w+);} $text] {
      puts $lef "  PIN $pin\n    DIRECTION [string toupper $direction] ;\n  END $pin"
    }
    puts $lef "END $block"
  }
  puts $lef "END LIBRARY"
  close $lef
  read_lef $out_dir/models.lef
}

if {$corner eq "WC"} {
  read_verilog $out_dir/netlist.v
} else {
  read_verilog $out_dir/repaired.v
}
link_design $design
read_sdc $sdc_file

# Buffering as in syn/synth/sta.tcl, at WC only
if {$corner eq "WC"} {
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  repair_design -pre_placement -buffer_gain 4.0
  write_verilog $out_dir/repaired.v
}

set period      [get_property [get_clocks core_clock] period]
set data_inputs [delete_from_list [all_inputs] [get_ports $skipped]]

# =============================================================================
# Pin values
# =============================================================================
# OpenSTA gives an unconstrained pin an infinite arrival or slack
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# Latest (max) or earliest (min) arrival over rise and fall, or ""
proc pin_arrival {pin min_max} {
  set worst ""
  foreach edge {rise fall} {
    set value [get_property $pin arrival_${min_max}_$edge]
    if {![finite $value]} {
      continue
    }
    if {$worst eq "" || ($min_max eq "max" ? $value > $worst : $value < $worst)} {
      set worst $value
    }
  }
  return $worst
}

# Earliest setup (max) or latest hold (min) required time, or ""
proc pin_required {pin min_max} {
  set worst ""
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_${min_max}_$edge]
    set slack [get_property $pin slack_${min_max}_$edge]
    if {![finite $arrival] || ![finite $slack]} {
      continue
    }
    set value [expr {$min_max eq "max" ? $arrival + $slack : $arrival - $slack}]
    if {$worst eq "" || ($min_max eq "max" ? $value < $worst : $value > $worst)} {
      set worst $value
    }
  }
  return $worst
}

# Keeps the worst value of a port over its bits (max or min)
proc keep {dict_name key value min_max} {
  upvar $dict_name values
  if {$value eq ""} {
    return
  }
  if {![dict exists $values $key]} {
    dict set values $key $value
    return
  }
  set old [dict get $values $key]
  if {($min_max eq "max" && $value > $old) || ($min_max eq "min" && $value < $old)} {
    dict set values $key $value
  }
}

# Bus name of a pin of a block instance, or of a top port
proc port_name {pin} {
  return [regsub {\[\d+\]$} [get_property $pin lib_pin_name] ""]
}

proc top_port_name {port} {
  return [regsub {\[\d+\]$} [get_full_name $port] ""]
}

# =============================================================================
# Block alone
# =============================================================================
# The model holds the block's own delays only, so the port delays are zero
# when it is written. The WC run also gives the delay from an input through
# to each output that has such a path, the worst bit of the port.
if {$mode eq "block"} {
  set_input_delay 0.0 -clock core_clock $data_inputs
  set_output_delay 0.0 -clock core_clock [all_outputs]
  write_timing_model -library_name ${design}_$corner -cell_name $design $out_dir/model_$corner.lib
  if {$corner eq "BC"} {
    exit
  }

  set through [dict create]
  set_input_delay $offset -clock core_clock $data_inputs
  foreach port [all_outputs] {
    set arrival [pin_arrival [sta::get_port_pin $port] max]
    if {$arrival ne "" && $arrival > $offset / 2} {
      keep through [top_port_name $port] [expr {$arrival - $offset}] max
    }
  }
  set file [open $out_dir/through.txt w]
  dict for {port value} $through {
    puts $file "$port [format %.1f $value]"
  }
  close $file
  exit
}

# =============================================================================
# Unit with its blocks as models
# =============================================================================
set block_pins [dict create]
foreach cell [get_cells *] {
  set block [get_property $cell ref_name]
  if {[lsearch -exact $blocks $block] < 0} {
    continue
  }
  foreach pin [get_pins -of_objects $cell] {
    if {[lsearch -exact $skipped [port_name $pin]] < 0} {
      dict lappend block_pins $block $pin
    }
  }
}
foreach block $blocks {
  if {![dict exists $block_pins $block]} {
    error "budget.tcl: no instance of block $block in $design"
  }
}

# WC: two passes. The first moves the unit ports out of reach, so it sees
# only paths from and to registers. The second moves them far ahead, so it
# sees only paths from and to the unit ports, which are taken back to the
# unit rule (inputs at the port budget, outputs required at it).
if {$corner eq "WC"} {
  report_worst_slack -max -digits 1 > $out_dir/slack.txt

  set far [dict create registers [expr {-$offset}] ports $offset]
  set values [dict create]
  foreach pass {registers ports} {
    set delay [dict get $far $pass]
    set_input_delay -max $delay -clock core_clock $data_inputs
    set_output_delay -max $delay -clock core_clock [all_outputs]
    dict for {block pins} $block_pins {
      foreach pin $pins {
        set key $block,[port_name $pin]
        if {[get_property $pin direction] eq "input"} {
          set value [pin_arrival $pin max]
          if {$value eq ""} {
            continue
          }
          if {$pass eq "registers" && $value > -$offset / 2} {
            keep values $key,in,registers $value max
          } elseif {$pass eq "ports" && $value > $offset / 2} {
            keep values $key,in,ports [expr {$value - $offset + $input_limit}] max
          }
        } else {
          set value [pin_required $pin max]
          if {$value eq ""} {
            continue
          }
          if {$pass eq "registers" && $value < $offset / 2} {
            keep values $key,out,registers $value min
          } elseif {$pass eq "ports" && $value < -$offset / 2} {
            keep values $key,out,ports [expr {$value + $offset - $period + $port_budget}] min
          }
        }
      }
    }
  }
  # Own delays under the unit's own port delays: the period less the
  # required time at an input, and the arrival at an output. Where a path
  # runs through a block from an input to an output, these hold the rest of
  # that path, so both of its ports split the whole path in proportion.
  set_input_delay -max $input_limit -clock core_clock $data_inputs
  set_output_delay -max [expr {$period - $port_budget}] -clock core_clock [all_outputs]
  dict for {block pins} $block_pins {
    foreach pin $pins {
      set key $block,[port_name $pin]
      if {[get_property $pin direction] eq "input"} {
        set value [pin_required $pin max]
        if {$value ne ""} {
          keep values $key,in,own [expr {$period - $value}] max
        }
      } else {
        keep values $key,out,own [pin_arrival $pin max] max
      }
    }
  }

  set file [open $out_dir/max.txt w]
  dict for {key value} $values {
    puts $file "[split $key ,] [format %.1f $value]"
  }
  close $file
  exit
}

# BC: earliest arrival at each input, and latest hold required time at each
# output, under the unit's own minimum port delays. The report also builds
# the timing graph, which the pin queries need.
report_worst_slack -min -digits 1 > $out_dir/hold.txt
set values [dict create]
set all_ports [dict create]
dict for {block pins} $block_pins {
  foreach pin $pins {
    set key $block,[port_name $pin]
    dict set all_ports $block [port_name $pin] 1
    if {[get_property $pin direction] eq "input"} {
      keep values $key,in [pin_arrival $pin min] min
    } else {
      keep values $key,out [pin_required $pin min] max
    }
  }
}

# =============================================================================
# Budgets
# =============================================================================
# The period of a path, less the unit port budget where the path also
# crosses a unit port, is split between the block and the rest of the unit
# in proportion to their delays. A port met by both kinds of path takes the
# larger delay, which leaves the block the smaller share.
proc read_values {path} {
  set values [dict create]
  set file [open $path]
  foreach line [split [string trim [read $file]] "\n"] {
    set fields [split $line]
    if {$fields eq ""} {
      continue
    }
    dict set values [join [lrange $fields 0 end-1] ,] [lindex $fields end]
  }
  close $file
  return $values
}

set max [read_values $out_dir/max.txt]
set rows [open $out_dir/budget.txt w]
set detail [open $out_dir/budget_detail.txt w]
puts $detail [format "%-14s %-16s %-4s %9s %9s %9s %9s %9s %9s %9s" block port dir outside \
  own through max min share margin]
puts $detail [format "%-14s %-16s %-4s %9s %9s %9s %9s %9s %9s %9s" "" "" "" ps ps ps ps ps ps ps]
foreach block $blocks {
  set through_delays [read_values $out_dir/$block/through.txt]
  puts $rows "dict set block_budgets ${design}_$block \{"
  foreach port [lsort [dict keys [dict get $all_ports $block]]] {
    set dir [expr {[dict exists $max $block,$port,in,own] ? "in" : "out"}]
    set own_key $block,$port,$dir,own
    set own_delay [expr {[dict exists $max $own_key] ? [dict get $max $own_key] : 0.0}]
    set through [expr {[dict exists $through_delays $port] ? [dict get $through_delays $port] : ""}]
    set candidates {}
    set outside ""
    foreach kind {registers ports} {
      if {![dict exists $max $block,$port,$dir,$kind]} {
        continue
      }
      set value [dict get $max $block,$port,$dir,$kind]
      if {$dir eq "in"} {
        set start [expr {$kind eq "ports" ? $input_limit : 0.0}]
        set window [expr {$period - $start}]
        set delay [expr {$value - $start}]
        set total [expr {$delay + $own_delay}]
        lappend candidates [expr {$total > 0 ? $start + $window * $delay / $total : $start}]
      } else {
        set window [expr {$kind eq "ports" ? $port_budget : $period}]
        set delay [expr {$window - $value}]
        set total [expr {$delay + $own_delay}]
        set share [expr {$total > 0 ? $window * $own_delay / $total : $window}]
        lappend candidates [expr {$period - $share}]
      }
      if {$outside eq "" || $delay > $outside} {
        set outside $delay
      }
    }
    if {$candidates eq "" || ![dict exists $max $block,$port,$dir,own] ||
        ![dict exists $values $block,$port,$dir]} {
      puts $detail [format "%-14s %-16s untimed, keeps the unit rule" $block $port]
      continue
    }
    set delay_max [tcl::mathfunc::max {*}$candidates]
    set bound [dict get $values $block,$port,$dir]
    set delay_min [expr {$dir eq "in" ? $bound : -$bound}]
    set share [expr {$period - $delay_max}]
    puts $rows [format "  %-15s %5d %5d" $port [expr {round($delay_max)}] [expr {round($delay_min)}]]
    puts $detail [format "%-14s %-16s %-4s %9.1f %9.1f %9s %9.1f %9.1f %9.1f %9.1f" $block $port $dir \
      $outside $own_delay [expr {$through eq "" ? "-" : [format %.1f $through]}] $delay_max \
      $delay_min $share [expr {$share - $own_delay}]]
  }
  puts $rows "\}"
}
close $rows
close $detail
