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

# RECURSION LOOPS
# Each state-metric recursion is one register that feeds itself through the compare
# trees, so its loop is the worst path from that register back to it. A loop takes
# the period minus that path's slack, which counts the setup time of the register.
# With ideal wires a loop should take at most two thirds of the period, so that
# placement, which added about half again, leaves it inside the period.
# Each loop sits in a unit of the engine (forward or backward) that is synthesized
# alone or inside a design that holds whole engines, which the window LIFO marks. Its
# register drives nothing but its own loop, so it keeps its own name. A design that
# holds the unit and lacks the register fails the report.
set metric_loops {
  forward kfec_siso_fwd u_fwd alpha_q
  backward kfec_siso_bwd u_bwd beta_q
}
set clock_period [get_property [get_clocks clk_i] period]
set loop_guide [expr {2.0 * $clock_period / 3.0}]
set all_register_cells [all_registers -cells]
set engine_present 0
set foreign_found 0
foreach cell $all_register_cells {
  if {[string match {*u_win.u_lifo.u_window_ram*} [get_full_name $cell]]} {
    set engine_present 1
    break
  }
}
foreach {loop unit instance register} $metric_loops {
  if {$::env(DESIGN_NAME) eq $unit} {
    set pattern "$register*"
  } elseif {$engine_present} {
    set pattern "*$instance.$register*"
  } else {
    continue
  }
  set loop_registers {}
  foreach cell $all_register_cells {
    if {[string match $pattern [get_full_name $cell]]} {
      lappend loop_registers $cell
    }
  }
  if {[llength $loop_registers] == 0} {
    puts "Error: no register of the $loop recursion matches $pattern"
    exit 1
  }
  set loop_paths [find_timing_paths -path_delay max -scenes slow \
    -from $loop_registers -to $loop_registers -group_path_count 1]
  if {[llength $loop_paths] == 0} {
    puts "Error: no timed path closes the $loop recursion ($pattern)"
    exit 1
  }
  set loop_slack [sta::format_time [[lindex $loop_paths 0] slack] 3]
  set loop_time [expr {$clock_period - $loop_slack}]
  set verdict [expr {$loop_time <= $loop_guide ? "within" : "OVER"}]
  puts [format "Recursion loop %s (%s, %d registers) at the slow corner, after fanout\
    buffering: %.3f ns of the %.3f ns period, slack %.3f ns, %s the guide of %.3f ns" \
    $loop $pattern [llength $loop_registers] $loop_time $clock_period $loop_slack \
    $verdict $loop_guide]
  report_checks -path_delay max -scenes slow -from $loop_registers -to $loop_registers \
    -digits 3

  # Paths out of the loop, which end at its copy and the other registers of the unit
  set other_registers {}
  foreach cell $all_register_cells {
    if {![string match $pattern [get_full_name $cell]]} {
      lappend other_registers $cell
    }
  }
  set exit_paths [find_timing_paths -path_delay max -scenes slow \
    -from $loop_registers -to $other_registers -group_path_count 1]
  if {[llength $exit_paths] > 0} {
    set exit_slack [sta::format_time [[lindex $exit_paths 0] slack] 3]
    set exit_time [expr {$clock_period - $exit_slack}]
    set verdict [expr {$exit_time <= $loop_guide ? "within" : "OVER"}]
    puts [format "Worst path out of the %s recursion: %.3f ns to %s, %s the guide" \
      $loop $exit_time [get_full_name [[lindex $exit_paths 0] pin]] $verdict]
  }

  # Paths into other units. Every signal between units leaves a flop, so there must be
  # none. One shows that synthesis has shared logic between units, as it does when
  # their mode registers are merged (see the synthesis configuration).
  set unit_prefixes {}
  foreach cell $loop_registers {
    set name [get_full_name $cell]
    lappend unit_prefixes [string range $name 0 [string last ".$register\[" $name]]
  }
  foreach prefix [lsort -unique $unit_prefixes] {
    if {$prefix eq ""} {
      continue
    }
    set unit_loop_registers {}
    foreach cell $loop_registers {
      if {[string first $prefix [get_full_name $cell]] == 0} {
        lappend unit_loop_registers $cell
      }
    }
    set foreign_registers {}
    foreach cell $all_register_cells {
      if {[string first $prefix [get_full_name $cell]] != 0} {
        lappend foreign_registers $cell
      }
    }
    set foreign_paths [find_timing_paths -path_delay max -scenes slow \
      -from $unit_loop_registers -to $foreign_registers -group_path_count 1]
    if {[llength $foreign_paths] > 0} {
      set foreign_slack [sta::format_time [[lindex $foreign_paths 0] slack] 3]
      puts [format "Error: the %s recursion of %s reaches another unit, %.3f ns to %s" \
        $loop [string trimright $prefix .] [expr {$clock_period - $foreign_slack}] \
        [get_full_name [[lindex $foreign_paths 0] pin]]]
      set foreign_found 1
    } else {
      puts "No path from the $loop recursion of [string trimright $prefix .] into another unit"
    }
  }
}
if {$foreign_found} {
  exit 1
}
