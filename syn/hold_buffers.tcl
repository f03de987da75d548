# Hold buffer cap of timing repair

# Pass HOLD_BUFFER_PERCENT to every timing repair of the step as its cap on hold buffers. The stock
# flow has no setting for the cap and leaves it at 20 % of the cells.
rename ::repair_timing_helper ::repair_timing_helper_stock

proc ::repair_timing_helper {args} {
  ::repair_timing_helper_stock -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args

  # Pad the hold ends that the joint repair left short, down to a setup margin of its own
  # Hold repair keeps every path's setup slack above the setup margin, so a build that keeps a
  # large setup margin in hand leaves short the hold ends whose setup slack is below it.
  if {[info exists ::env(HOLD_SETUP_MARGIN)] && $::env(HOLD_SETUP_MARGIN) ne ""} {
    puts "hold_buffers: hold repair again, keeping $::env(HOLD_SETUP_MARGIN) ps of setup slack"
    ::repair_timing_helper_stock -hold -setup_margin $::env(HOLD_SETUP_MARGIN) \
      -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) {*}$args
  }
}

puts "hold_buffers: hold repair may add buffers up to $::env(HOLD_BUFFER_PERCENT) % of the cells"
