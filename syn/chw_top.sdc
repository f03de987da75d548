# Chindwin-NPU timing constraints, ASAP7 (times in ps)

# Core clock at 600 MHz
create_clock -name clk -period 1667 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets, maximum and minimum separately
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max 500 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# Give the reset a tighter maximum budget than other inputs. It comes from the SoC's reset
# synchronizer flip-flop on this clock, and it gates the AXI ready and valid, interrupt and error
# outputs combinationally, so that they are low in every cycle of reset, which with the general
# budget leaves too little time for its buffer tree.
set_input_delay -max 100 -clock clk [get_ports i_rst_n]

# The radiation alert is asynchronous and enters through a two-flop synchronizer
set alert_port [get_ports -quiet i_rad_alert]
if {[llength $alert_port] > 0} {
  set_false_path -from $alert_port
}

# Time the reset in layout only, because synthesis sees its fan-out unbuffered
if {[info exists before_placement]} {
  set_false_path -from [get_ports i_rst_n]
}
