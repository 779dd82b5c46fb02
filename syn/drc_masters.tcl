proc fail {message} {
  puts "drc-masters: FAILED, $message"
  exit 1
}

proc percent {part whole} {
  if {$whole == 0} {
    return "-"
  }
  return [format "%.1f %%" [expr {100.0 * $part / $whole}]]
}

# Highest counts first, then by name
proc most {counts rows} {
  set sorted [lsort -stride 2 -index 1 -integer -decreasing [lsort -stride 2 -index 0 $counts]]
  return [lrange $sorted 0 [expr {2 * $rows - 1}]]
}

# SETTINGS
foreach name {DRC_ODB DRC_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    fail "no $name given"
  }
  if {![file isfile $::env($name)]} {
    fail "no file $::env($name)"
  }
}
set layer Metal2
if {[info exists ::env(DRC_LAYER)] && $::env(DRC_LAYER) ne ""} {
  set layer $::env(DRC_LAYER)
}
set kinds {Short}
if {[info exists ::env(DRC_KINDS)] && $::env(DRC_KINDS) ne ""} {
  set kinds {}
  foreach kind [split $::env(DRC_KINDS) ,] {
    lappend kinds [string trim $kind]
  }
}
set rows 25

read_db $::env(DRC_ODB)
set block [ord::get_db_block]
if {[[ord::get_db_tech] findLayer $layer] eq "NULL"} {
  fail "no layer $layer in the technology"
}
set units [$block getDbUnitsPerMicron]

# VIOLATIONS
# A record is a type line, a source line, an optional comment and a box line. A
# record cut short means the router was still writing the file, so it fails.
set point {\(\s*(-?[0-9]+(?:\.[0-9]+)?),\s*(-?[0-9]+(?:\.[0-9]+)?)\s*\)}
set box_pattern "^\\s*bbox = $point - $point on Layer (\\S+)\\s*\$"
set report [open $::env(DRC_REPORT) r]
set line_number 0
set expect type
set records 0
set violations {}
while {[gets $report line] >= 0} {
  incr line_number
  if {[string trim $line] eq ""} {
    continue
  }
  if {$expect eq "type" && [regexp {^\s*violation type: (.+?)\s*$} $line -> type]} {
    set nets {}
    set expect srcs
  } elseif {$expect eq "srcs" && [regexp {^\s*srcs:(.*)$} $line -> sources]} {
    foreach source [regexp -all -inline {\S+} $sources] {
      if {[regexp {^net:(.+)$} $source -> net]} {
        lappend nets $net
      } elseif {![regexp {^((inst|iterm|bterm):.+|obstruction:)$} $source]} {
        fail "$::env(DRC_REPORT) line $line_number, unknown source $source"
      }
    }
    set expect box
  } elseif {$expect eq "box" && [regexp {^\s*comment: } $line]} {
    continue
  } elseif {$expect eq "box" && [regexp $box_pattern $line -> x1 y1 x2 y2 on_layer]} {
    incr records
    if {$on_layer eq $layer && $type in $kinds} {
      set box {}
      foreach value [list $x1 $y1 $x2 $y2] {
        lappend box [expr {round($value * $units)}]
      }
      lappend violations [list $box [lsort -unique $nets]]
    }
    set expect type
  } else {
    fail "$::env(DRC_REPORT) line $line_number, cannot read: $line"
  }
}
close $report
if {$expect ne "type"} {
  fail "$::env(DRC_REPORT) ends inside a violation record"
}
if {$records > 0 && [llength $violations] == 0} {
  fail "none of the $records violations is [join $kinds {, }] on $layer"
}

# CELL BINS
# Fill cells are left out, because in a filled database they would cover every
# gap between the cells.
set bin_size [expr {20 * $units}]
set cells 0
set master_cells [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[string match CORE_SPACER* [$master getType]]} {
    continue
  }
  set cell_box [$inst getBBox]
  set x1 [$cell_box xMin]
  set y1 [$cell_box yMin]
  set x2 [$cell_box xMax]
  set y2 [$cell_box yMax]
  set cell_x1($cells) $x1
  set cell_y1($cells) $y1
  set cell_x2($cells) $x2
  set cell_y2($cells) $y2
  set cell_master($cells) [$master getName]
  dict incr master_cells [$master getName]
  for {set bin_x [expr {$x1 / $bin_size}]} {$bin_x <= $x2 / $bin_size} {incr bin_x} {
    for {set bin_y [expr {$y1 / $bin_size}]} {$bin_y <= $y2 / $bin_size} {incr bin_y} {
      lappend bin($bin_x,$bin_y) $cells
    }
  }
  incr cells
}

# CELLS UNDER EACH VIOLATION
# A cell counts when its box overlaps or touches the violation box.
set master_violations [dict create]
set net_violations [dict create]
set touched [dict create]
set over_routing 0
foreach violation $violations {
  lassign $violation box nets
  lassign $box x1 y1 x2 y2
  set masters [dict create]
  for {set bin_x [expr {max(0, $x1) / $bin_size}]} {$bin_x <= $x2 / $bin_size} {incr bin_x} {
    for {set bin_y [expr {max(0, $y1) / $bin_size}]} {$bin_y <= $y2 / $bin_size} {incr bin_y} {
      if {![info exists bin($bin_x,$bin_y)]} {
        continue
      }
      foreach cell $bin($bin_x,$bin_y) {
        if {$cell_x1($cell) <= $x2 && $cell_x2($cell) >= $x1
            && $cell_y1($cell) <= $y2 && $cell_y2($cell) >= $y1} {
          dict set masters $cell_master($cell) 1
          dict set touched $cell 1
        }
      }
    }
  }
  if {[dict size $masters] == 0} {
    incr over_routing
  }
  foreach master [dict keys $masters] {
    dict incr master_violations $master
  }
  foreach net $nets {
    dict incr net_violations $net
  }
}
set master_touched [dict create]
foreach cell [dict keys $touched] {
  dict incr master_touched $cell_master($cell)
}

# REPORT
set count [llength $violations]
puts "drc-masters: [join $kinds {, }] on $layer in $::env(DRC_REPORT)"
puts "cells from $::env(DRC_ODB)"
puts "violations in the report $records, [join $kinds {, }] on $layer $count"
puts "touching no cell $over_routing ([percent $over_routing $count])"
puts "cells touched [dict size $touched] of $cells ([percent [dict size $touched] $cells])"
puts ""
puts [format "%-28s %10s %8s %9s %8s %8s" master violations share instances touched share]
foreach {master hits} [most $master_violations $rows] {
  set instances [dict get $master_cells $master]
  set hit_cells [dict get $master_touched $master]
  puts [format "%-28s %10d %8s %9d %8d %8s" $master $hits [percent $hits $count] \
    $instances $hit_cells [percent $hit_cells $instances]]
}
puts ""
puts [format "%10s %8s  %s" violations share net]
foreach {net hits} [most $net_violations $rows] {
  puts [format "%10d %8s  %s" $hits [percent $hits $count] $net]
}
