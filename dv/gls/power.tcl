# Power of the synthesized netlist over one simulated window; inputs come from the environment.

# LIBRARIES
foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}

# DESIGN
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# ACTIVITY
# A net's signal also covers the pins of cells that the simulator keeps no
# scope for (cells of primitives alone), so -nets is needed for full cover.
read_vcd -nets -scope $::env(POWER_SCOPE) $::env(POWER_VCD)

# REPORTS
set out $::env(POWER_OUT)
report_activity_annotation -report_unannotated > $out/annotation.rpt
report_power -digits 4 > $out/power.rpt
report_power -digits 4 -instances [get_cells *] > $out/instances.rpt
