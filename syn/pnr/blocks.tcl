# =============================================================================
# blocks.tcl : swap laid-out blocks for their macros
# =============================================================================
# Sourced by the flow's synthesis after reading the RTL (SYNTH_CANONICALIZE_TCL)
# of a unit laid out around blocks. The front end names the module of every
# instance <module>$<path>, so each instance of a block is retyped to the
# block's macro, whose ports come from its abstract Liberty. Slang's own
# blackboxing is not used, because it keeps the instance parameters, which the
# macro lacks.

proc port_widths { module } {
  set widths [dict create]
  foreach line [split [tee -q -s result.string dump "=$module/x:*"] "\n"] {
    if { [regexp {^\s*wire\s(.*\s)?(input|output|inout) \d+ .*?\\(\S+)$} $line -> options dir name] } {
      set width 1
      regexp {width (\d+)} $options -> width
      dict set widths $name [list $dir $width]
    }
  }
  return $widths
}

set modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]

foreach block $::env(MI_BLOCKS) lib $::env(MI_BLOCK_LIBS) {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
  set macro_ports [port_widths $block]

  set instances [lsearch -all -inline -glob $modules "$block\$*"]
  if { $instances eq "" } {
    error "blocks.tcl: no instance of block $block in $::env(DESIGN_NAME)"
  }

  # Ports must match by name and direction. A narrower port (the last slice
  # of a bit-sliced FIFO) is padded by hierarchy, inputs tied low. The
  # abstract also lists the supply pins, which the power grid connects.
  set signal_ports [lsort [lsearch -all -inline -not -regexp [dict keys $macro_ports] {^(VDD|VSS)$}]]
  foreach module $instances {
    set ports [port_widths $module]
    if { [lsort [dict keys $ports]] ne $signal_ports } {
      error "blocks.tcl: ports of $module differ from macro $block"
    }
    dict for {name port} $ports {
      lassign $port dir width
      lassign [dict get $macro_ports $name] macro_dir macro_width
      if { $dir ne $macro_dir || $width > $macro_width } {
        error "blocks.tcl: port $name of $module ($dir $width) does not fit macro $block ($macro_dir $macro_width)"
      }
      if { $width < $macro_width } {
        puts "blocks.tcl: $module port $name padded from $width to $macro_width bits"
      }
    }
    chtype -map $module $block
    puts "blocks.tcl: $module placed as macro $block"
  }
}

# Drop the modules that the macros replace
hierarchy -top $::env(DESIGN_NAME)
