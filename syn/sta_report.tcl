source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal are left to the layout report, because before placement the
# synchronized reset is one unbuffered net with a flop pin per controlled flop.
set sta_recovery_removal_checks_enabled 0

foreach scene {slow fast} {
  puts "Setup at the $scene corner, after synthesis:"
  report_checks -path_delay max -scenes $scene -format slack_only -digits 3
  puts "Hold at the $scene corner, after synthesis:"
  report_checks -path_delay min -scenes $scene -format slack_only -digits 3
}

# BUFFERED ESTIMATE
# Synthesis leaves high-fanout nets unbuffered and chains of single buffers from
# the mapper, which swamp the paths with real logic depth. As the floorplan step
# does, the mapper's buffers are removed, and the resizer's gain-based buffering
# for unplaced designs then drives every fanout. There is no placement and no wire
# load, so the figure below shows logic depth only and is no substitute for layout.
source $::env(PLATFORM_DIR)/setRC.tcl
remove_buffers
repair_design -pre_placement -buffer_gain 4.0
foreach scene {slow fast} {
  puts "Setup at the $scene corner, after fanout buffering:"
  report_checks -path_delay max -scenes $scene -format slack_only -digits 3
}

puts "Worst setup path at the slow corner, after fanout buffering:"
report_checks -path_delay max -scenes slow -digits 3 -fields {fanout}
puts "Worst hold path at the fast corner, after fanout buffering:"
report_checks -path_delay min -scenes fast -digits 3
