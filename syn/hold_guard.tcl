# SRAM INPUT HOLD GUARD
# The flow repairs hold after clock-tree synthesis and after global routing, both
# times on estimated wires, and never on the extracted wires of the routed design.
# Paths from flops into SRAM inputs lost up to 0.39 ns of hold slack between the
# global-route estimate and extraction, while other paths kept their margin. Both
# repair steps therefore see 0.5 ns of extra hold uncertainty at the macro clock
# pins, or the guard that config.mk gives a unit. The routed report times the design
# against the project SDC without it.
set sram_hold_guard 0.5
if {[info exists ::env(KFEC_SRAM_HOLD_GUARD)] && $::env(KFEC_SRAM_HOLD_GUARD) ne ""} {
  set sram_hold_guard $::env(KFEC_SRAM_HOLD_GUARD)
}
set sram_clock_pins [get_pins -quiet \
  -of_objects [get_cells -quiet -hierarchical -filter "is_memory == 1"] \
  -filter "is_clock == 1"]
if {[llength $sram_clock_pins] > 0} {
  set_clock_uncertainty -hold $sram_hold_guard $sram_clock_pins
}

# HOLD BUFFER LIMIT
# A unit whose inputs reach many SRAM pins through no logic pays its whole clock
# insertion delay as hold delay on every such input, which can take more buffers than
# the repair allows by default, so config.mk sets a higher share.
if {[info exists ::env(KFEC_HOLD_BUFFER_PERCENT)] && $::env(KFEC_HOLD_BUFFER_PERCENT) ne ""} {
  rename repair_timing_helper kfec_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    kfec_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(KFEC_HOLD_BUFFER_PERCENT)
  }
}
