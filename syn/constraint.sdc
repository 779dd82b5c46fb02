set clk_period 15.6
set clk_port [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

# PORT DELAYS
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk_i -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk_i -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk_i -min -0.2 [all_outputs]

# RESET
# The reset port feeds only the two flops of the reset synchronizer, which it clears
# at once and which release a clock edge apart, so the port is a false path to them.
# The synchronized reset is timed like any other signal: recovery and removal at
# every flop it clears start at the second synchronizer flop. A unit laid out on its
# own has no synchronizer, and its reset port is timed with the input delays above.
set reset_ports [get_ports -quiet rst_ni]
set reset_sync_cells [get_cells -quiet {u_reset_sync.*}]
if {[llength $reset_ports] > 0 && [llength $reset_sync_cells] > 0} {
  set_false_path -from $reset_ports -to $reset_sync_cells
}
