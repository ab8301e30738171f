# =============================================================================
# sta.tcl : OpenROAD setup timing of one synthesized unit
# =============================================================================

# =============================================================================
# Settings
# =============================================================================
set unit       $::env(SYNTH_UNIT)
set out_dir    $::env(SYNTH_OUT)
set cell_libs  $::env(SYNTH_CELL_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set sdc_file   $::env(SYNTH_SDC)
set models     [expr {[info exists ::env(SYNTH_MODELS)] ? $::env(SYNTH_MODELS) : ""}]
set platform   $::env(FLOW_HOME)/platforms/asap7
set path_count 200

# =============================================================================
# Design
# =============================================================================
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $macro_libs {
  read_lef $platform/lef/[file rootname [file tail $lib]].lef
}
foreach lib [concat $cell_libs $macro_libs $models] {
  read_liberty $lib
}

# The top links each unit as the cell of its model. OpenROAD wants a LEF
# master for every cell, so a pin-only abstract is written from the model.
if {$models ne ""} {
  set lef [open $out_dir/models.lef w]
  puts $lef "VERSION 5.8 ;"
  puts $lef "BUSBITCHARS \"\[\]\" ;"
  puts $lef "DIVIDERCHAR \"/\" ;"
  foreach model $models {
    set file [open $model]
    set text [read $file]
    close $file
    regexp {cell \("([^"]+)"\)} $text -> cell
    puts $lef "MACRO $cell"
    puts $lef "  CLASS BLOCK ;"
    puts $lef "  SIZE 1 BY 1 ;"
    foreach {match pin direction} [regexp -all -inline {pin\("([^"]+)"\) \{\s*direction : (\w+);} $text] {
      puts $lef "  PIN $pin"
      puts $lef "    DIRECTION [string toupper $direction] ;"
      puts $lef "  END $pin"
    }
    puts $lef "END $cell"
  }
  puts $lef "END LIBRARY"
  close $lef
  read_lef $out_dir/models.lef
}
read_verilog $out_dir/netlist.v
link_design $unit
read_sdc $sdc_file

# =============================================================================
# Electrical repair
# =============================================================================
# abc buffers only the nets it maps, so a net that leaves it for many flops or
# macro pins (a RAM address bus across 256 tiles) has no buffer tree. Such
# nets are buffered and sized here as the flow would before placement, and
# the slack before repair is kept for reference. Nothing is resized for
# timing. No placement exists, so wires carry no delay.
report_worst_slack -max -digits 1 > $out_dir/timing_raw.txt
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1 > $out_dir/paths_raw.txt
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design -pre_placement -buffer_gain 4.0
report_design_area > $out_dir/area_repaired.txt

# =============================================================================
# Reports
# =============================================================================
report_worst_slack -max -digits 1 > $out_dir/timing_part.txt
report_tns -max -digits 1 >> $out_dir/timing_part.txt

report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt

# Worst path from an input port to a register and worst path to an output port
report_checks -path_delay max -from [all_inputs] -to [all_registers -data_pins] \
  -group_path_count 1 -fields {fanout} -digits 1 > $out_dir/ports.txt
report_checks -path_delay max -to [all_outputs] -group_path_count 1 -fields {fanout} \
  -digits 1 >> $out_dir/ports.txt

# Slack of every output port, for the arrivals of the boundary exceptions
report_checks -path_delay max -to [all_outputs] -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 1 > $out_dir/outputs.txt

# =============================================================================
# Unit boundaries
# =============================================================================
# A unit writes a model of its repaired boundary, and the top, timed with
# those models in place of the units, reports the paths that cross them.
# The model holds the unit's own delays only, so the port delays of the SDC
# are set to zero before it is written, or the top would count them twice
if {$models eq ""} {
  set_input_delay 0.0 -clock core_clock [delete_from_list [all_inputs] [get_ports i_clk]]
  set_output_delay 0.0 -clock core_clock [all_outputs]
  write_timing_model -library_name ${unit}_model -cell_name $unit $out_dir/model.lib
} else {
  source [file join [file dirname [info script]] boundary.tcl]
}

# The make target is written last, so a run that stops early is run again
file rename -force $out_dir/timing_part.txt $out_dir/timing.txt
