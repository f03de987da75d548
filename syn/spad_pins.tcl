# Clock pin of the scratchpad over its hardened blocks

# Bring the clock in at the middle of the left edge, level with the channel, so that its trunk
# runs along the channel to the tree's root
set die [[ord::get_db_block] getDieArea]
set middle [ord::dbu_to_microns [expr {([$die yMin] + [$die yMax]) / 2}]]
set_io_pin_constraint -pin_names i_clk -region [format "left:%.1f-%.1f" [expr {$middle - 5.0}] [expr {$middle + 5.0}]]
puts [format "spad_pins: the clock on the left edge at %.1f um" $middle]
