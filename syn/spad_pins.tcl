# Pins of the scratchpad over its hardened blocks

# Put the inputs on the middle half of the bottom edge and the outputs on the middle half of the
# top edge, so that the lane buffers and the read return settle in the middle of the channel,
# where every bank is in reach. Wires from these pins cross a bank block unbuffered.
set die [[ord::get_db_block] getDieArea]
set die_lx [ord::dbu_to_microns [$die xMin]]
set die_ly [ord::dbu_to_microns [$die yMin]]
set die_ux [ord::dbu_to_microns [$die xMax]]
set die_uy [ord::dbu_to_microns [$die yMax]]
set quarter [expr {($die_ux - $die_lx) / 4.0}]
set from [expr {$die_lx + $quarter}]
set to [expr {$die_ux - $quarter}]

set input_names {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "i_clk"} {
    lappend input_names $name
  }
}
set output_names {}
foreach port [all_outputs] {
  lappend output_names [get_name $port]
}
set_io_pin_constraint -pin_names $input_names -region [format "bottom:%.1f-%.1f" $from $to]
set_io_pin_constraint -pin_names $output_names -region [format "top:%.1f-%.1f" $from $to]

# Bring the clock in at the middle of the left edge, level with the channel, so that its trunk
# runs along the channel to the tree's root
set middle [expr {($die_ly + $die_uy) / 2.0}]
set_io_pin_constraint -pin_names i_clk -region [format "left:%.1f-%.1f" [expr {$middle - 5.0}] [expr {$middle + 5.0}]]
puts [format "spad_pins: %d inputs on the bottom and %d outputs on the top from %.1f to %.1f um, the clock on the left at %.1f um" \
  [llength $input_names] [llength $output_names] $from $to $middle]
