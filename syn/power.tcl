foreach lib $::env(KFEC_POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KFEC_NETLIST)
link_design $::env(KFEC_TOP)
read_sdc $::env(KFEC_ROOT)/syn/constraint.sdc

set activity $::env(KFEC_ACTIVITY)
if {[file extension $activity] eq ".saif"} {
  read_saif -scope $::env(KFEC_SCOPE) $activity
} else {
  read_vcd -scope $::env(KFEC_SCOPE) $activity
}

report_activity_annotation

# TIE CELLS
# OpenSTA gives an output without activity the default input activity, even a tie.
foreach cell [get_cells -hierarchical -filter "ref_name =~ sg13g2_tie*"] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set high [expr {[get_property $pin lib_pin_name] eq "L_HI"}]
    set_power_activity -pins $pin -activity 0 -duty $high
    puts "tie [get_full_name $pin] activity [get_property $pin activity]"
  }
}

# GATED CLOCKS
foreach cell [get_cells -hierarchical -filter "ref_name == sg13g2_lgcp_1"] {
  set pin [get_pins -of_objects $cell -filter "lib_pin_name == GCLK"]
  puts "gated clock [get_full_name $cell] net [get_full_name [get_nets -of_objects $pin]]\
    activity [get_property $pin activity]"
}

report_power -digits 6
