# One unit of the LQ or LB build, 64 MHz on clk, SG13G2.

set period 15.625

# The LB gradient port has its ready flop on the ungated clock (clk_free) and
# the rest on the accumulator's gated clock, both from the one clock of the top.
create_clock -name clk -period $period [get_ports -quiet {clk clk_free}]

# Jitter only, since the layout times the clock tree it builds
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# PORT DELAYS
# A unit's ports meet the registers of its neighbours, so each side of a
# boundary is given 30% of the period for its logic and the top-level wires.
# A path from an input straight to an output keeps 40%. Paths between units
# are timed whole by the full-size synthesis.
# The power controller's gated unit clocks (outputs clk_*) carry a clock, so
# like clk they take no port delays. The gate cell's own checks time them.
set data_in [all_inputs -no_clocks]
set data_out [get_ports -quiet -filter "direction == output && name !~ clk_*" *]
set_input_delay -clock clk -max [expr {0.30 * $period}] $data_in
set_output_delay -clock clk -max [expr {0.30 * $period}] $data_out

# The earliest input change is a neighbour's clock-to-output at the fast
# corner, taken from an ideal clock edge. The negative minimum at outputs is
# the receiver's hold time and the skew between the trees of two units.
set_input_delay -clock clk -min 0.20 $data_in
set_output_delay -clock clk -min -0.30 $data_out

# The AHB-Lite responses come through the slave and the interconnect's
# response mux in the same data phase, as in the constraints of the LQ top.
set ahb_in [get_ports -quiet {hrdata* hready hresp}]
if {[llength $ahb_in] > 0} {
  set_input_delay -clock clk -max [expr {0.60 * $period}] $ahb_in
}

# The LB adapters take the AXI4, AXI4-Lite and AXI4-Stream inputs of the LB
# top, where a partner may drive ready, valid and the response from logic
# behind its own flops, so they keep the LB top's budget as well.
set lb_bus_in [get_ports -quiet -filter "direction == input" {m_axi_* s_axil_* s_axis_* m_axis_*}]
if {[llength $lb_bus_in] > 0} {
  set_input_delay -clock clk -max [expr {0.60 * $period}] $lb_bus_in
}

# RESET
# rst_n fans out unbuffered until placement has buffered it, so only data pins
# are timed before then. The layout removes this exception from clock tree
# synthesis on, where recovery and removal at the reset pins are signed off.
set_false_path -to [get_pins -hierarchical */RESET_B]

# ELECTRICAL
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_in
set_load 0.02 [all_outputs]
