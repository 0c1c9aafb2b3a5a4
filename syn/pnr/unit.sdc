# One unit of the LQ or LB build, 64 MHz on clk, SG13G2.

set period 15.625

# The LB gradient port has its ready flop on the ungated clock (clk_free) and
# the rest on the accumulator's gated clock, both from the one clock of the top.
create_clock -name clk -period $period [get_ports -quiet {clk clk_free}]

# Jitter only, since the layout times the clock tree it builds
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# PORT DELAYS
# A port between two units meets the registers of a neighbour, so each side of
# a boundary is given 30% of the period for its logic and the top-level wires.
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

# TOP-LEVEL PORTS
# A unit port wired straight to a port of the LQ or LB top takes the delays of
# the top's own constraints. Each group below bears the name and the delays of
# a port group of the tops and lists unit ports by exact name, and make
# pnr-table checks both against the elaborated tops and their constraints.
set apb_in   {psel penable pwrite paddr pwdata pstrb pprot}
set ahb_in   {hrdata hready hresp}
set axi_in   {m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid m_axi_bresp
              m_axi_arready m_axi_rvalid m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast}
set axil_in  {s_axil_awvalid s_axil_awaddr s_axil_awprot s_axil_wvalid s_axil_wdata
              s_axil_wstrb s_axil_bready s_axil_arvalid s_axil_araddr s_axil_arprot
              s_axil_rready}
set axis_in  {m_axis_tready s_axis_tvalid s_axis_tdata s_axis_tlast}
set ctl_in   {qreq_n}
set apb_out  {prdata pready pslverr}
set ahb_out  {haddr htrans hwrite hsize hburst hprot hmastlock hwdata}
set axi_out  {m_axi_awvalid m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize
              m_axi_awburst m_axi_awlock m_axi_awcache m_axi_awprot m_axi_wvalid
              m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_bready m_axi_arvalid m_axi_arid
              m_axi_araddr m_axi_arlen m_axi_arsize m_axi_arburst m_axi_arlock
              m_axi_arcache m_axi_arprot m_axi_rready}
set axil_out {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp s_axil_arready
              s_axil_rvalid s_axil_rdata s_axil_rresp}
set axis_out {m_axis_tvalid m_axis_tdata m_axis_tkeep m_axis_tlast m_axis_tuser
              s_axis_tready}
set ctl_out  {irq_done irq_error qaccept_n qdeny qactive}

# Maximum as a share of the period, minimum in ns
set top_delays {
  apb_in   input  0.50  0.50
  ahb_in   input  0.60  0.50
  axi_in   input  0.60  0.50
  axil_in  input  0.60  0.50
  axis_in  input  0.60  0.50
  ctl_in   input  0.50  0.50
  apb_out  output 0.50 -0.30
  ahb_out  output 0.50 -0.30
  axi_out  output 0.50 -0.30
  axil_out output 0.50 -0.30
  axis_out output 0.50 -0.30
  ctl_out  output 0.50 -0.30
}
foreach {group direction max min} $top_delays {
  set ports [get_ports -quiet [set $group]]
  if {[llength $ports] > 0} {
    set_${direction}_delay -clock clk -max [expr {$max * $period}] $ports
    set_${direction}_delay -clock clk -min $min $ports
  }
}

# RESET
# rst_n fans out unbuffered until placement has buffered it, so only data pins
# are timed before then. The layout removes this exception from clock tree
# synthesis on, where recovery and removal at the reset pins are signed off.
set_false_path -to [get_pins -hierarchical */RESET_B]

# ELECTRICAL
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_in
set_load 0.02 [all_outputs]
