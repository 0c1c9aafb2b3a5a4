# Sign-off figures of the routed unit, one line each, for check_reports.py.
# Runs after the flow's final report has read the extracted parasitics.

set out [open $::env(REPORTS_DIR)/signoff.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -corner $corner]
    puts $out [format "slack %s %s %.4f" $corner $check $slack]
    set paths [find_timing_paths -corner $corner -path_delay $min_max \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] > 0} {
      set path [lindex $paths 0]
      puts $out [format "path %s %s %.4f %s %s" $corner $check \
        [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# RESET PINS
# Every reset pin that a tie cell does not hold must have a timed recovery
# check by now. Registers without a reset are flops with the pin tied high.
set reset_pins {}
set tied 0
array set net_tied {}
foreach pin [get_pins -quiet -hierarchical */RESET_B] {
  set net [get_nets -quiet -of_objects $pin]
  set name [get_full_name $net]
  if {![info exists net_tied($name)]} {
    set net_tied($name) 0
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      set cell [get_property [get_cells -of_objects $driver] ref_name]
      if {[string match {*tie[hl]*} $cell]} {
        set net_tied($name) 1
      }
    }
  }
  if {$net_tied($name)} {
    incr tied
  } else {
    lappend reset_pins $pin
  }
}
set timed 0
if {[llength $reset_pins] > 0} {
  set ends [find_timing_paths -to $reset_pins -path_delay max \
    -endpoint_path_count 1 -group_path_count [llength $reset_pins]]
  set timed [llength $ends]
}
puts $out "reset_pins [llength $reset_pins] timed $timed tied $tied"

# ROUTING
# A signal net with more than one pin and no wire is left unrouted.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $signal_nets unrouted $unrouted"

# SIZE
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller]} {
    incr cells
  }
}
puts $out "cells $cells macros $macros"

close $out
