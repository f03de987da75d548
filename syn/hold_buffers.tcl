# Hold buffer cap of timing repair

# Pass HOLD_BUFFER_PERCENT to every timing repair of the step as its cap on hold buffers. The stock
# flow has no setting for the cap and leaves it at 20 % of the cells.
rename ::repair_timing_helper ::repair_timing_helper_stock

proc ::repair_timing_helper {args} {
  ::repair_timing_helper_stock -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
}

puts "hold_buffers: hold repair may add buffers up to $::env(HOLD_BUFFER_PERCENT) % of the cells"
