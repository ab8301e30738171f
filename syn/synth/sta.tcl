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
set link_lists [expr {[info exists ::env(SYNTH_LINK_NETLISTS)] ? $::env(SYNTH_LINK_NETLISTS) : ""}]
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
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
foreach netlist $link_lists {
  read_verilog $netlist
}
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
report_worst_slack -max -digits 1 > $out_dir/timing.txt
report_tns -max -digits 1 >> $out_dir/timing.txt

report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -unique_paths_to_endpoint -fields {fanout} -digits 1 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt
