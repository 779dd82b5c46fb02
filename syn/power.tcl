foreach lib $::env(KFEC_POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KFEC_NETLIST)
link_design $::env(KFEC_TOP)
read_sdc $::env(KFEC_ROOT)/syn/constraint.sdc
puts "clock period [get_property [get_clocks clk_i] period] ns"

# A clock port that is itself gated, as the LDPC decoder's is when its netlist runs alone,
# would carry the ideal clock's rate on every pin it drives, since OpenSTA takes no
# annotation on a clock's own net. The clock is removed once its period is known, and
# the port's net keeps the activity of the SAIF like any other.
if {[info exists ::env(KFEC_GATED_CLOCK)] && $::env(KFEC_GATED_CLOCK)} {
  delete_clock [get_clocks clk_i]
}

read_saif -scope $::env(KFEC_SCOPE) $::env(KFEC_ACTIVITY)
report_activity_annotation -report_unannotated

# GATED CLOCKS
# OpenSTA holds the toggle rate of a pin under one per slew. Before the clock tree is
# built, one gate drives every clock pin of its unit, with a slew of tens to hundreds of
# ns, so the rate annotated on the gated net was cut to a few percent of the clock. The
# gated nets get the slew of the ideal clock at clk_i instead, as a clock tree gives them.
set gates [get_cells -hierarchical -filter "ref_name =~ sg13g2_*lgcp*"]
foreach cell $gates {
  set net [get_nets -of_objects [get_pins -of_objects $cell -filter "lib_pin_name == GCLK"]]
  set_assigned_transition -rise -fall 0.0 [get_pins -of_objects $net]
}

# ACTIVITY OF THE GATED NETS
proc activity_differs {first second} {
  foreach index {0 1} {
    set a [lindex $first $index]
    set b [lindex $second $index]
    if {abs($a - $b) > 1e-4 * max(abs($a), abs($b))} {
      return 1
    }
  }
  return 0
}

foreach cell $gates {
  set pin [get_pins -of_objects $cell -filter "lib_pin_name == GCLK"]
  set net [get_nets -of_objects $pin]
  set gated [get_property $pin activity]
  set loads [get_pins -of_objects $net -filter "direction == input"]
  set differing 0
  foreach load $loads {
    set load_activity [get_property $load activity]
    if {[activity_differs $gated $load_activity]} {
      incr differing
      if {$differing <= 3} {
        puts "gated clock load [get_full_name $load] activity $load_activity"
      }
    }
  }
  puts "gated clock [get_full_name $cell] net [get_full_name $net] activity $gated\
    loads [llength $loads] differing $differing"
}

# ROOT CLOCK
# The clock port and the clock pins it drives directly, for a design whose clock port is
# itself gated, as the LDPC decoder's is when its netlist runs alone.
set root_activity [get_property [get_ports clk_i] activity]
set root_loads [get_pins -of_objects [get_nets clk_i] -filter "direction == input"]
set differing 0
foreach load $root_loads {
  if {[activity_differs $root_activity [get_property $load activity]]} {
    incr differing
  }
}
puts "root clock clk_i activity $root_activity loads [llength $root_loads] differing $differing"

# UNUSED ACTIVITY
# Output pins that OpenSTA runs below their simulated rate, with the toggles lost. It
# holds a pin under one toggle per slew, and it takes no activity on the outputs of the
# SRAM macros, whose libraries model no flop, so the nets those drive lose their
# switching power. Their loads keep the activity annotated on their own pins.
set file [open $::env(KFEC_PINS)]
set window [lindex [split [gets $file]] 1]
set limited {}
set lost 0.0
set missing 0
set on_macros 0
while {[gets $file line] >= 0} {
  lassign [split $line] name toggles
  set pin [get_pins -quiet $name]
  if {$pin eq ""} {
    incr missing
    continue
  }
  set density [lindex [get_property $pin activity] 0]
  set expected [expr {$toggles / $window}]
  if {$density < 0.99 * $expected} {
    if {[string match RM_IHPSG13_* [get_property [get_cells -of_objects $pin] ref_name]]} {
      incr on_macros
    }
    lappend limited [list $name $expected $density]
    set lost [expr {$lost + $expected - $density}]
  }
}
close $file
puts "unused activity: [llength $limited] output pins below their simulated rate\
  ($on_macros on SRAM macro outputs), [format %.4g $lost] toggles per second lost, $missing not found"
foreach entry [lrange [lsort -real -decreasing -index 1 $limited] 0 9] {
  lassign $entry name expected density
  puts "unused activity: $name [format %.4g $expected] simulated, [format %.4g $density] used"
}

report_power -digits 6

# POWER BY INSTANCE
if {[info exists ::env(KFEC_INSTANCE_POWER)]} {
  array set keys {}
  set scene [sta::parse_scene keys]
  set file [open $::env(KFEC_INSTANCE_POWER) w]
  foreach cell [get_cells *] {
    puts $file "[get_full_name $cell] [lindex [sta::instance_power $cell $scene] 3]"
  }
  close $file
}
