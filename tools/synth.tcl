# Synthesis script; every input comes from the environment set by tools/synth.sh.

proc list_words {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend words $line
    }
  }
  return $words
}

# LIBRARIES
read_liberty $::env(SYNTH_STD_LIB)
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
read_lef -tech $::env(SYNTH_TECH_LEF)
foreach lef $::env(SYNTH_CELL_LEFS) {
  read_lef -library $lef
}
set_dont_use {sg13g2_sighold sg13g2_lgcp_1 sg13g2_slgcp_1}
set_thread_count $::env(SYNTH_THREADS)
set_design_rules -same_polarity

# DESIGN
set sources {}
set includes {}
foreach word [list_words $::env(SYNTH_LIST)] {
  if {[regexp {^\+incdir\+(.*?)\+?$} $word -> dir]} {
    lappend includes $dir
  } else {
    lappend sources $word
  }
}
set options [list -top $::env(SYNTH_TOP) -ignore_assertions]
foreach dir $includes {
  lappend options -include $dir
}

# A unit laid out alone takes the parameters that its build's top gives it.
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach setting $::env(SYNTH_PARAMS) {
    lappend options -parameter $setting
  }
}
read_rtl {*}$options {*}$sources
link_design $::env(SYNTH_TOP)
read_sdc $::env(SYNTH_SDC)

# AIM
# The build aims at its own estimate of the layout and trades the time to
# spare for area, while report_checks loads each wire by the area of the whole
# die, which is heavier. Adders built to the estimate then missed the clock in
# that report by up to 1 ns. Twice the estimate's wire load and a 10% derate of
# register paths keep room for the difference, for about 1.5% of area. The
# reports still time against the constraints as written.
set_layout_estimate -figures {derate 0.10 wires 2.0}

# BUILD
# The stages guide the equivalence check of the layout.
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -effort medium -stages $::env(SYNTH_STAGES)
} else {
  synthesize -effort medium
}

# REPORTS
set out $::env(SYNTH_OUT)
report_results > $out/results.rpt
report_results
report_checks -path_count 20 > $out/timing.rpt
report_checks -path_count 20 -format end > $out/timing_summary.rpt
report_cell_usage > $out/area.rpt
report_memories > $out/memories.rpt
report_estimate > $out/estimate.rpt
write_netlist $out/$::env(SYNTH_TOP).v
