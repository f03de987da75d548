# SoC clock of the port budgets

# Read the midpoint of the tree's insertion delay at one corner
proc tree_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clock clk -corner $corner -digits 1
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $text -> early late]} {
    error "soc_clock: no latency of clk at corner $corner in:\n$text"
  }
  return [expr {($early + $late) / 2.0}]
}

# Give the input clock the late latency of WC, where setup is judged, and the early latency of
# BC, where hold is judged. An output is captured by its clock, so its hold check takes the late
# value and its setup check the early one. The output clock takes the latency of BC for both,
# which times output setup at WC early by the gap between the corners.
set late [tree_latency WC]
set early [tree_latency BC]
set_clock_latency -source -max $late [get_clocks clk_soc_in]
set_clock_latency -source -min $early [get_clocks clk_soc_in]
set_clock_latency -source $early [get_clocks clk_soc_out]
puts [format "soc_clock: clk_soc_in source latency %.1f ps late (WC), %.1f ps early (BC), clk_soc_out %.1f ps" $late $early $early]
