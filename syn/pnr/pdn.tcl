# Power grid of one unit: Metal1 rails and TopMetal stripes, and Metal5 stripes
# over the SRAM macros to reach their Metal4 pins.

set sram_cells {}
foreach lib [[ord::get_db] getLibs] {
  foreach master [$lib getMasters] {
    if {[string match RM_IHPSG13_* [$master getName]]} {
      lappend sram_cells [$master getName]
    }
  }
}

# GLOBAL CONNECTIONS
# The array supply VDDARRAY! is tied to VDD, since the unit has one domain.
add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VSS -pin_pattern {^VSS$} -ground
if {[llength $sram_cells] > 0} {
  add_global_connection -net VDD -pin_pattern {^VDD!$}
  add_global_connection -net VDD -pin_pattern {^VDDARRAY!$}
  add_global_connection -net VSS -pin_pattern {^VSS!$}
}
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# The stripes keep their pitch on large units and close up on small ones, so
# that every rail meets at least two stripes of each net.
set core [[ord::get_db_block] getCoreArea]
set core_width [ord::dbu_to_microns [$core dx]]
set core_height [ord::dbu_to_microns [$core dy]]
proc stripe_pitch {span} {
  set pitch 75.6
  while {$pitch > 12.0 && $span < 2.5 * $pitch} {
    set pitch [expr {$pitch / 2.0}]
  }
  return [on_grid $pitch]
}
proc on_grid {length} {
  return [format "%.2f" [expr {round($length / 0.01) * 0.01}]]
}
set pitch_x [stripe_pitch $core_width]
set pitch_y [stripe_pitch $core_height]

# STANDARD CELL GRID
define_pdn_grid -name core -voltage_domains CORE -pins {TopMetal1 TopMetal2}
add_pdn_stripe -grid core -layer Metal1 -width 0.44 -followpins
add_pdn_stripe -grid core -layer TopMetal1 -width 2.2 -pitch $pitch_x \
  -offset [on_grid [expr {$pitch_x / 4.0}]]
add_pdn_stripe -grid core -layer TopMetal2 -width 2.2 -pitch $pitch_y \
  -offset [on_grid [expr {$pitch_y / 4.0}]]
add_pdn_connect -grid core -layers {Metal1 TopMetal1}
add_pdn_connect -grid core -layers {TopMetal1 TopMetal2}

# MACRO GRID
if {[llength $sram_cells] > 0} {
  define_pdn_grid -name sram -macro -cells $sram_cells -voltage_domains CORE \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_stripe -grid sram -layer Metal5 -width 2.0 -pitch 15.0 -offset 5.0
  add_pdn_connect -grid sram -layers {Metal4 Metal5}
  add_pdn_connect -grid sram -layers {Metal5 TopMetal1}
}
