# Pins of the depthwise line buffer block

# Put the read bytes of each lane on its own stretch of the block's edge, eight lanes to an edge in
# rising order of x or y, as syn/dw_place.tcl places the lane blocks around this block facing them. With
# the pins spread over all four edges the words of a lane ran round the block, and the read path from
# the RAMs to the lane registers missed setup by more than a period.
set lanes 32
set lane_width 8
set slots 4
set word [expr {$lanes * $lane_width * $slots}]
set die [[ord::get_db_block] getDieArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set edge [expr {double([$die dx]) / $dbu}]
set stretch [expr {$edge / 8.0}]
set sides {top right bottom left}

for {set lane 0} {$lane < $lanes} {incr lane} {
  set side [lindex $sides [expr {$lane / 8}]]
  set place [expr {$lane % 8}]

  set begin [expr {$place * $stretch + 2.0}]
  set end [expr {($place + 1) * $stretch - 2.0}]

  # Gather both parities and every slot of the lane
  set pins {}
  for {set parity 0} {$parity < 2} {incr parity} {
    for {set slot 0} {$slot < $slots} {incr slot} {
      for {set bit 0} {$bit < $lane_width} {incr bit} {
        set index [expr {$parity * $word + $slot * $lanes * $lane_width + $lane * $lane_width + $bit}]
        lappend pins "o_rdata\[$index\]"
      }
    }
  }
  set_io_pin_constraint -pin_names $pins -region [format "%s:%.3f-%.3f" $side $begin $end]
}

# Take the writes at the lower left corner, next to the fetch block
set pins {}
foreach term [[ord::get_db_block] getBTerms] {
  if {[regexp {^i_w(e|addr|slot|data)\[} [$term getName]]} {
    lappend pins [$term getName]
  }
}
set_io_pin_constraint -pin_names $pins -region [format "left:2.000-%.3f" [expr {$edge / 4.0}]]
