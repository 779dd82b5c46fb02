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
