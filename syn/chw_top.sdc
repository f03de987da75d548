# Chindwin-NPU timing constraints, ASAP7 (times in ps)

# Core clock at 600 MHz
create_clock -name clk -period 1667 [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Keep 20 ps of uncertainty for hold. A hold check compares an edge with itself, so the jitter in
# the setup figure does not apply, and the tree's skew is timed once the tree is built. With 50 ps
# every short path between registers needed padding at BC, and hold repair ran into its buffer
# limit before it had padded them all.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Time the ports against the clock as the SoC delivers it. The SoC balances its clock tree to the
# insertion delay of this block, so the flip-flops beyond the ports switch with the ones inside,
# not with the ideal edge at i_clk, which the tree delays by 100 ps to 1 ns. The virtual clocks
# are ideal until the tree is built, and layout then sets their source latency to the tree's
# insertion delay (syn/soc_clock.tcl). Inputs and outputs take separate clocks, because an
# output's hold check at BC reads the late latency, which for inputs is the one of WC.
create_clock -name clk_soc_in -period 1667
create_clock -name clk_soc_out -period 1667
set_clock_uncertainty -setup 50 [get_clocks {clk_soc_in clk_soc_out}]
set_clock_uncertainty -hold 20 [get_clocks {clk_soc_in clk_soc_out}]

# Port budgets, maximum and minimum separately
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max 500 -clock clk_soc_in $data_inputs
set_input_delay -min 50 -clock clk_soc_in $data_inputs
set_output_delay -max 500 -clock clk_soc_out [all_outputs]
set_output_delay -min 50 -clock clk_soc_out [all_outputs]

# Give the reset a tighter maximum budget than other inputs. It comes from the SoC's reset
# synchronizer flip-flop on this clock, and it gates the AXI ready and valid, interrupt and error
# outputs combinationally, so that they are low in every cycle of reset, which with the general
# budget leaves too little time for its buffer tree.
set_input_delay -max 100 -clock clk_soc_in [get_ports i_rst_n]

# The radiation alert is asynchronous and enters through a two-flop synchronizer. Only that
# asynchronous port is named i_rad_alert: the units behind the synchronizer take the level on
# i_rad_alert_sync, which is timed like any other input.
set alert_port [get_ports -quiet i_rad_alert]
if {[llength $alert_port] > 0} {
  set_false_path -from $alert_port
}

# Time the reset in layout only, because synthesis sees its fan-out unbuffered
if {[info exists before_placement]} {
  set_false_path -from [get_ports i_rst_n]
}
