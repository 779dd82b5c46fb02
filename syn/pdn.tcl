# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDD!$}
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSS!$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STRAP PITCH
# A core narrower than the platform strap pitch of 75.6 um fails with PDN-0185, so the
# pitch is cut to the core size and the offset to the room left for a strap pair.
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set core [[ord::get_db_block] getCoreArea]
proc strap_pitch {size} {
  return [expr {min(75.6, $size)}]
}
proc strap_offset {size pitch} {
  return [expr {max(0.0, min(13.6, ($size - $pitch / 2.0 - 2.2) / 2.0))}]
}
set core_width [expr {double([$core dx]) / $units}]
set core_height [expr {double([$core dy]) / $units}]
set vertical_pitch [strap_pitch $core_width]
set vertical_offset [strap_offset $core_width $vertical_pitch]
set horizontal_pitch [strap_pitch $core_height]
set horizontal_offset [strap_offset $core_height $horizontal_pitch]

# STANDARD CELL GRID
define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
  -core_offsets {4.5} -connect_to_pads
add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} -followpins \
  -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch $vertical_pitch \
  -offset $vertical_offset -extend_to_core_ring
add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch $horizontal_pitch \
  -offset $horizontal_offset -extend_to_core_ring
add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}

# SRAM MACRO GRID
# The macros bring VDD!, VDDARRAY! and VSS! out as Metal4 stripes. Metal5 stripes
# across each macro join them to the TopMetal1 stripes of the core grid.
define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -default -halo {2.0}
# Sparse, because Metal5 is the only open horizontal routing layer over a macro
add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {40.0} -offset {5.0}
add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}

cut_rows

# ROWS THE GRID DOES NOT REACH
# In a pocket between macros that only one strap of a TopMetal1 pair crosses, or
# none, a Metal1 rail gets no via, and every cell or fill cell on it would float.
# The grid is built once here, each row on such a rail is removed, and the grid is
# torn up again for the flow's own pdngen to rebuild without those rows.
proc rail_vias {block} {
  set vias {}
  foreach net_name {VDD VSS} {
    foreach swire [[$block findNet $net_name] getSWires] {
      foreach box [$swire getWires] {
        if {![$box isVia]} {
          continue
        }
        set via [$box getTechVia]
        if {$via eq "NULL"} {
          set via [$box getBlockVia]
        }
        if {[[$via getBottomLayer] getName] eq "Metal1"} {
          lappend vias [list [expr {([$box xMin] + [$box xMax]) / 2}] \
            [expr {([$box yMin] + [$box yMax]) / 2}]]
        }
      }
    }
  }
  return $vias
}

proc floating_rails {block} {
  set vias [rail_vias $block]
  set floating {}
  foreach net_name {VDD VSS} {
    foreach swire [[$block findNet $net_name] getSWires] {
      foreach box [$swire getWires] {
        if {[$box isVia] || [[$box getTechLayer] getName] ne "Metal1"} {
          continue
        }
        set reached 0
        foreach via $vias {
          lassign $via x y
          if {$x >= [$box xMin] && $x <= [$box xMax] && $y >= [$box yMin] && $y <= [$box yMax]} {
            set reached 1
            break
          }
        }
        if {!$reached} {
          lappend floating [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
        }
      }
    }
  }
  return $floating
}

proc on_rail {row rail} {
  lassign $rail x0 y0 x1 y1
  set box [$row getBBox]
  if {[$box xMin] < $x0 || [$box xMax] > $x1} {
    return 0
  }
  foreach edge [list [$box yMin] [$box yMax]] {
    if {$edge >= $y0 && $edge <= $y1} {
      return 1
    }
  }
  return 0
}

pdngen
set block [ord::get_db_block]
set rails [floating_rails $block]
set removed 0
foreach row [$block getRows] {
  foreach rail $rails {
    if {[on_rail $row $rail]} {
      odb::dbRow_destroy $row
      incr removed
      break
    }
  }
}
puts "pdn: [llength $rails] rails without a via, $removed rows removed"
pdngen -ripup
