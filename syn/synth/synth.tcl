# =============================================================================
# synth.tcl : Yosys synthesis of one unit onto ASAP7
# =============================================================================

yosys -import

# =============================================================================
# Settings
# =============================================================================
set unit        $::env(SYNTH_UNIT)
set out_dir     $::env(SYNTH_OUT)
set file_list   $::env(SYNTH_FILE_LIST)
set cell_libs   $::env(SYNTH_CELL_LIBS)
set dff_lib     $::env(SYNTH_DFF_LIB)
set macro_libs  $::env(SYNTH_MACRO_LIBS)
set adder_map   $::env(SYNTH_ADDER_MAP)
set period_ps   $::env(SYNTH_PERIOD_PS)
set black_boxes [expr {[info exists ::env(SYNTH_BLACK_BOXES)] ? $::env(SYNTH_BLACK_BOXES) : ""}]
set part_lists  [expr {[info exists ::env(SYNTH_PART_NETLISTS)] ? $::env(SYNTH_PART_NETLISTS) : ""}]
set overrides   [expr {[info exists ::env(SYNTH_PARAMS)] ? $::env(SYNTH_PARAMS) : ""}]
set defines     [expr {[info exists ::env(SYNTH_DEFINES)] ? $::env(SYNTH_DEFINES) : ""}]

set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# =============================================================================
# Read
# =============================================================================
foreach lib $macro_libs {
  read_liberty -lib $lib
}
set box_args {}
foreach box $black_boxes {
  lappend box_args --blackboxed-module $box
}
foreach param $overrides {
  lappend box_args -G $param
}
set define_args {}
foreach define $defines {
  lappend define_args -D $define
}
read_slang --ignore-assertions -D MI_ASAP7_MACROS {*}$define_args -f $file_list --top $unit \
  {*}$box_args
hierarchy -check -top $unit

# Boxed modules are synthesized on their own and stay as instances. slang
# leaves every parameter and genvar of the instance on the box cell, which
# a netlist reader would take as overrides, so they are removed.
foreach box $black_boxes {
  tee -q -o $out_dir/box_params.txt dump t:$box
  set params {}
  foreach line [split [read [set dump [open $out_dir/box_params.txt]]] "\n"] {
    if {[regexp {^\s+parameter \\(\S+) } $line -> name]} {
      dict set params $name 1
    }
  }
  close $dump
  foreach name [dict keys $params] {
    setparam -unset $name t:$box
  }
}
file delete $out_dir/box_params.txt

# =============================================================================
# Generic synthesis
# =============================================================================
# These are the coarse steps of synth without its check passes. A check
# treats every pin of a box as feeding every output, and on mi_prs it had
# not finished after 16 minutes. make elab checks the design for loops
# instead. SAT-based sharing is skipped because it ran past 15 minutes on
# mi_dep.
yosys proc
flatten
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
opt
memory -nomap
opt_clean

# Generic abc is skipped because the Liberty mapping below replaces it
synth -top $unit -run fine:check -noabc -extra-map $adder_map
chformal -remove
delete t:\$print
opt -purge

# Name each flop after the register it holds, so timing paths can be read
yosys rename -wire -suffix _reg t:\$_*DFF*

# =============================================================================
# Cell mapping
# =============================================================================
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc {*}$lib_args {*}$dont_use_args -constr $out_dir/abc.constr -D $period_ps

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# =============================================================================
# Part netlists
# =============================================================================
# A unit synthesized by parts links the netlists of its boxed modules here.
# Yosys only warns when a box pin and the part port differ in width, so the
# link fails on that warning instead.
if {$part_lists ne ""} {
  foreach lib $cell_libs {
    read_liberty -lib $lib
  }
  foreach part $part_lists {
    read_verilog -overwrite $part
  }
  tee -q -o $out_dir/link.txt hierarchy -check -top $unit
  set link [open $out_dir/link.txt]
  set resized [regexp -all {Resizing cell port} [read $link]]
  close $link
  if {$resized > 0} {
    error "part ports differ in width from the box pins in $out_dir/link.txt"
  }
}

# =============================================================================
# Reports and netlist
# =============================================================================
set stat_args $lib_args
foreach lib $macro_libs {
  lappend stat_args -liberty $lib
}
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v

# Parts are counted once per instance
if {$part_lists ne ""} {
  flatten -noscopeinfo
}
tee -q -o $out_dir/stat.txt stat {*}$stat_args
