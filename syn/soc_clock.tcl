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

# Give clk_soc the insertion delay of the built tree. Setup is judged at WC and hold at BC, so
# the late value comes from WC and the early value from BC.
set late [tree_latency WC]
set early [tree_latency BC]
set_clock_latency -source -max $late [get_clocks clk_soc]
set_clock_latency -source -min $early [get_clocks clk_soc]
puts [format "soc_clock: clk_soc source latency %.1f ps late (WC), %.1f ps early (BC)" $late $early]
