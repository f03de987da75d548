# Floorplan of the scratchpad over its hardened blocks

# Line the 16 bank blocks up in two rows along the top and bottom edges of the core, with their
# ports facing a channel between the rows. The channel holds the lane buffers, arbiters,
# crossbar and read return, and the scrub block at its centre. Wires that cross a bank block
# cannot be buffered, because the unit places no cells over it, so no bank sits between the
# crossbar and the pins of another.
set bank_rows 2
set banks_per_row 8

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

# Find the banks by number and the scrub block
set banks {}
set scrub {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[regexp {^chw_spad_bank_bank([0-9]+)$} [$master getName] -> number]} {
    lappend banks [list $number $inst]
  } elseif {[$master getName] eq "chw_spad_scrub"} {
    set scrub $inst
  } else {
    error "spad_floorplan: no place for macro [$inst getName] of [$master getName]"
  }
}
set banks [lsort -integer -index 0 $banks]
if {[llength $banks] != $bank_rows * $banks_per_row || $scrub eq ""} {
  error "spad_floorplan: expected 16 banks and the scrub block, found [llength $banks] banks"
}

# Check that two rows and the channel fit the core
set bank_master [[lindex $banks 0 1] getMaster]
set bank_width [ord::dbu_to_microns [$bank_master getWidth]]
set bank_height [ord::dbu_to_microns [$bank_master getHeight]]
set pitch [expr {($core_ux - $core_lx) / $banks_per_row}]
set channel [expr {$core_uy - $core_ly - 2 * $bank_height - 1.0}]
if {$pitch < $bank_width || $channel < 100.0} {
  error [format "spad_floorplan: banks of %.1f x %.1f um leave a pitch of %.1f um and a channel of %.1f um" \
    $bank_width $bank_height $pitch $channel]
}
puts [format "spad_floorplan: bank pitch %.1f um, channel %.1f um high" $pitch $channel]

# Place banks 0 to 7 along the bottom, ports up, and banks 8 to 15 along the top, mirrored so
# that their ports face down
foreach entry $banks {
  lassign $entry number inst
  set column [expr {$number % $banks_per_row}]
  set x [expr {$core_lx + $column * $pitch + ($pitch - $bank_width) / 2.0}]
  if {$number < $banks_per_row} {
    set y $core_ly
    set orientation R0
  } else {
    # Keep a micron below the top edge, since the blocks differ in height by a few tracks and
    # the placer rounds the position to its grid
    set height [ord::dbu_to_microns [[$inst getMaster] getHeight]]
    set y [expr {$core_uy - $height - 1.0}]
    set orientation MX
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
  puts [format "spad_floorplan: bank %d at (%.1f, %.1f) %s" $number $x $y $orientation]
}

# Place the scrub block in the middle of the channel
set scrub_master [$scrub getMaster]
set x [expr {($core_lx + $core_ux - [ord::dbu_to_microns [$scrub_master getWidth]]) / 2.0}]
set y [expr {($core_ly + $core_uy - [ord::dbu_to_microns [$scrub_master getHeight]]) / 2.0}]
place_macro -macro_name [$scrub getName] -location [list $x $y] -orientation R0
$scrub setPlacementStatus FIRM
puts [format "spad_floorplan: scrub at (%.1f, %.1f)" $x $y]
