# =============================================================================
# macro_grid.tcl : Places the macros of a block on a grid
# =============================================================================
# Sourced by the flow as MACRO_PLACEMENT_TCL. The macros are taken in
# dictionary order of their names (so g_row[2] comes before g_row[10]) and
# fill two banks of MI_MACRO_COLUMNS columns at the left and right core
# edges, the first half of the list in the left bank, row by row from the
# bottom. The logic sits in the core between the banks. Columns are paired
# with their pin edges facing across a channel of MI_MACRO_CHANNEL um and
# their backs two halos apart. Every macro is left fixed, so the automatic
# macro placer finds none to place.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set back_gap [expr { round(2 * $halo_x * $dbu) }]
set row_gap [expr { round(2 * $halo_y * $dbu) }]
set channel [expr { round($::env(MI_MACRO_CHANNEL) * $dbu) }]

proc snap_up { value grid } {
  return [expr { ($value + $grid - 1) / $grid * $grid }]
}
set columns $::env(MI_MACRO_COLUMNS)

# =============================================================================
# Macros in name order
# =============================================================================
set macros {}
set width 0
set height 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    lappend macros [list [$inst getName] $inst]
    set width [expr { max($width, [$master getWidth]) }]
    set height [expr { max($height, [$master getHeight]) }]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
if { $count == 0 } {
  error "macro_grid: no macros in [$block getName]"
}
if { $columns < 2 } {
  error "macro_grid: MI_MACRO_COLUMNS must be at least 2"
}
if { $channel < $back_gap } {
  error "macro_grid: MI_MACRO_CHANNEL is narrower than two halos"
}

# =============================================================================
# Grid size
# =============================================================================
set rows [expr { ($count + $columns - 1) / $columns }]
set bank_columns(left) [expr { ($columns + 1) / 2 }]
set bank_columns(right) [expr { $columns - $bank_columns(left) }]

# Column offsets from the outer core edge. Even columns face inward.
set offsets {}
set x 0
for { set column 0 } { $column < $bank_columns(left) } { incr column } {
  lappend offsets $x
  set x [snap_up [expr { $x + $width + (($column % 2) == 0 ? $channel : $back_gap) }] $site_width]
}
set bank_width [expr { [lindex $offsets end] + $width }]
set pitch [snap_up [expr { $height + $row_gap }] $row_height]
set grid_height [expr { ($rows - 1) * $pitch + $height }]
set middle [expr { [$core dx] - $bank_width - [lindex $offsets [expr { $bank_columns(right) - 1 }]] - $width }]

puts "macro_grid: $count macros, $columns columns by $rows rows,\
  banks [expr { $bank_width / double($dbu) }] um wide,\
  [expr { $middle / double($dbu) }] um of logic between them,\
  [expr { $grid_height / double($dbu) }] um tall"
if { $middle < $channel || $grid_height > [$core dy] } {
  error "macro_grid: the grid does not fit the core\
    ([expr { [$core dx] / double($dbu) }] x [expr { [$core dy] / double($dbu) }] um)"
}

# =============================================================================
# Orientation
# =============================================================================
# Pins on the left half of the master face left at R0
set master [[lindex $macros 0 1] getMaster]
set pin_x 0
set pin_count 0
foreach mterm [$master getMTerms] {
  if { [$mterm getSigType] == "SIGNAL" } {
    set box [$mterm getBBox]
    set pin_x [expr { $pin_x + ([$box xMin] + [$box xMax]) / 2 }]
    incr pin_count
  }
}
set pins_left [expr { $pin_x < $pin_count * [$master getWidth] / 2 }]
set face(right) [expr { $pins_left ? "MY" : "R0" }]
set face(left) [expr { $pins_left ? "R0" : "MY" }]

# =============================================================================
# Placement
# =============================================================================
set bottom [expr { [$core yMin] + ([$core dy] - $grid_height) / 2 }]
set bottom [expr { [$core yMin] + ($bottom - [$core yMin]) / $row_height * $row_height }]
set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  if { $index < $rows * $bank_columns(left) } {
    set bank left
    set slot $index
  } else {
    set bank right
    set slot [expr { $index - $rows * $bank_columns(left) }]
  }
  set row [expr { $slot / $bank_columns($bank) }]
  set column [expr { $slot % $bank_columns($bank) }]
  set inward [expr { ($column % 2) == 0 }]
  set offset [lindex $offsets $column]

  if { $bank == "left" } {
    set x [expr { [$core xMin] + $offset }]
    set orient [expr { $inward ? $face(right) : $face(left) }]
  } else {
    set x [expr { [$core xMax] - $offset - $width }]
    set x [expr { [$core xMin] + ($x - [$core xMin]) / $site_width * $site_width }]
    set orient [expr { $inward ? $face(left) : $face(right) }]
  }
  set y [expr { $bottom + $row * $pitch }]

  # place_macro moves the macro onto the track grid of its pins and fixes it
  place_macro -macro_name [lindex $entry 0] -orientation $orient \
    -location [list [expr { $x / double($dbu) }] [expr { $y / double($dbu) }]]
  incr index
}
puts "macro_grid: placed $count macros"
