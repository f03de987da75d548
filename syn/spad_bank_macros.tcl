# Macros of a scratchpad bank block

# Place the six RAM macros in three columns and two rows at the bottom of the core, and leave the
# strip below the top edge, where the ports are, to the bank's logic. Each macro has its pins on
# its left edge, so each column keeps 11.7 um on its left for their wires, and nothing more, to
# keep the bank narrow.
set column_pitch 32.0
set row_gap 6.0
set left_space 11.0
set bottom_space 2.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

# Collect the macros in name order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if {[llength $macros] != 6} {
  error "spad_bank_macros: expected 6 macros, found [llength $macros]"
}

# Check that the grid fits the core
set master [[$block findInst [lindex $macros 0]] getMaster]
set macro_width [ord::dbu_to_microns [$master getWidth]]
set macro_height [ord::dbu_to_microns [$master getHeight]]
set need_x [expr {$left_space + 2 * $column_pitch + $macro_width + 2.0}]
set need_y [expr {$bottom_space + 2 * $macro_height + $row_gap + 20.0}]
if {$need_x > $core_ux - $core_lx || $need_y > $core_uy - $core_ly} {
  error [format "spad_bank_macros: the grid needs %.1f x %.1f um, the core is %.1f x %.1f um" \
    $need_x $need_y [expr {$core_ux - $core_lx}] [expr {$core_uy - $core_ly}]]
}

# Place and fix each macro
set index 0
foreach name $macros {
  set x [expr {$core_lx + $left_space + ($index % 3) * $column_pitch}]
  set y [expr {$core_ly + $bottom_space + ($index / 3) * ($macro_height + $row_gap)}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  [$block findInst $name] setPlacementStatus FIRM
  puts [format "spad_bank_macros: %s at (%.1f, %.1f)" $name $x $y]
  incr index
}
