set clk_period 15.6

# CLOCK
# A combinational unit has no clock port, so its ports are timed against a virtual
# clock of the same name and period.
set clk_port [get_ports -quiet clk_i]
if {[llength $clk_port] > 0} {
  create_clock -name clk_i -period $clk_period $clk_port
} else {
  create_clock -name clk_i -period $clk_period
}

# PORT DELAYS
# The logic outside a unit takes 0.30 of the period before its inputs and after its
# outputs, so a unit may itself take 0.70 of the period on either side of a port. A
# path between two units meets the clock only where the driving unit's part stays
# within the 0.30 that the receiving unit leaves for it, wire and clock skew included,
# as a flop at the output does. A unit cut from a known path sets its own shares in
# config.mk, with the reason there.
set input_share 0.30
set output_share 0.30
if {[info exists ::env(KFEC_INPUT_SHARE)] && $::env(KFEC_INPUT_SHARE) ne ""} {
  set input_share $::env(KFEC_INPUT_SHARE)
}
if {[info exists ::env(KFEC_OUTPUT_SHARE)] && $::env(KFEC_OUTPUT_SHARE) ne ""} {
  set output_share $::env(KFEC_OUTPUT_SHARE)
}

# HOLD AT UNIT BOUNDARIES
# Each unit is laid out alone behind its own clock gate, so the minimum delays of one
# unit's outputs must cover the minimum delays that another unit's inputs assume. An
# output holds its value for output_hold after the edge at its own clock port, and an
# input may change input_hold after the edge at its own. The difference is the skew
# allowed between the clock ports of two units, which the clock tree above the units
# must meet.
set output_hold 0.40
set unit_clock_skew 0.30
set input_hold [expr {$output_hold - $unit_clock_skew}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max [expr {$input_share * $clk_period}] $data_inputs
set_input_delay -clock clk_i -min $input_hold $data_inputs
set_output_delay -clock clk_i -max [expr {$output_share * $clk_period}] [all_outputs]
set_output_delay -clock clk_i -min [expr {-$output_hold}] [all_outputs]

# PORT LOADS
# An input is driven as from the port buffer of the unit before it, and an output
# drives about 100 um of wire into the next unit's port buffer. Longer wires between
# units are buffered above the units.
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]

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
