# The routed design is timed against the project SDC as written, not the copy
# that the flow carries from stage to stage.
source $::env(SCRIPTS_DIR)/load.tcl
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/kfec_pnr.sdc
load_design 6_final.odb kfec_pnr.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

proc worst_path {args} {
  set paths [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return {}
  }
  return [lindex $paths 0]
}

proc path_line {check scene path} {
  if {$path eq {}} {
    return "$check $scene none"
  }
  set slack [format %.3f [get_property $path slack]]
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  return "$check $scene $slack $from $to"
}

# ROUTED NETS
# A signal net with two or more connections needs wires, and one without any is
# counted as unrouted.
set block [ord::get_db_block]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

# CELLS
# Fill cells are left out of the cell count and area.
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units / $units}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] ne "CORE_SPACER"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $units / $units}]

# WORST SLACK PER CORNER
# Setup and hold include the recovery and removal checks of asynchronous resets,
# which are listed again on their own so that their start points can be seen.
set async_pins [all_registers -async_pins]
set report [open $::env(REPORTS_DIR)/kfec_pnr.rpt w]
puts $report "nets routed $routed"
puts $report "nets unrouted $unrouted"
puts $report "cells $cells"
puts $report "cell_area [format %.1f $cell_area]"
puts $report "macros $macros"
puts $report "macro_area [format %.1f $macro_area]"
puts $report "die_area [format %.1f $die_area]"
puts $report "async_pins [llength $async_pins]"
foreach scene {slow fast} {
  puts $report [path_line setup $scene [worst_path -path_delay max -scenes $scene]]
  puts $report [path_line hold $scene [worst_path -path_delay min -scenes $scene]]
  # Hold at the unit boundary, against the minimum port delays
  puts $report [path_line input_hold $scene [worst_path -path_delay min -scenes $scene -from [all_inputs -no_clocks]]]
  puts $report [path_line output_hold $scene [worst_path -path_delay min -scenes $scene -to [all_outputs]]]
  # A unit without flops, such as the LDPC shifter, has no reset pin to time
  if {[llength $async_pins] == 0} {
    puts $report "recovery $scene none"
    puts $report "removal $scene none"
    continue
  }
  puts $report [path_line recovery $scene [worst_path -path_delay max -scenes $scene -to $async_pins]]
  puts $report [path_line removal $scene [worst_path -path_delay min -scenes $scene -to $async_pins]]
}
close $report

# WORST PATHS
report_checks -path_delay max -scenes slow -digits 3 -fields {fanout} > $::env(REPORTS_DIR)/kfec_pnr_setup_slow.rpt
report_checks -path_delay min -scenes fast -digits 3 -fields {fanout} > $::env(REPORTS_DIR)/kfec_pnr_hold_fast.rpt
