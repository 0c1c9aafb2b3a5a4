# Lower the core utilization where the unit has more port bits than the edge
# of a die sized by its cells can hold. Units carry wide job and descriptor
# buses, so a small unit can be limited by its pins alone.

set block [ord::get_db_block]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * \
    [ord::dbu_to_microns [$master getHeight]]}]
}
set pins 0
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] eq "SIGNAL"} {
    incr pins
  }
}

# Half a micron of edge per pin leaves room beside the two pin layers' tracks.
set die_side [expr {$pins * 0.5 / 4.0}]
set core_side [expr {$die_side - 2.0 * $::env(CORE_MARGIN)}]
if {$core_side > 0} {
  set pin_utilization [expr {100.0 * $area / ($core_side * $core_side)}]
  if {$pin_utilization < $::env(CORE_UTILIZATION)} {
    puts [format "Floorplan: %d pins need a core of %.0f um, utilization %.1f%%" \
      $pins $core_side $pin_utilization]
    set ::env(CORE_UTILIZATION) [format "%.2f" $pin_utilization]
  }
}
