# LB build, 64 MHz on clk, SG13G2.

set period 15.625
create_clock -name clk -period $period [get_ports clk]

# Jitter and the skew of a clock tree not yet built
set_clock_uncertainty 0.40 [get_clocks clk]

# PORT GROUPS
set axi_in   [get_ports {M_AXI_AWREADY M_AXI_WREADY M_AXI_BVALID M_AXI_BID* M_AXI_BRESP*
                         M_AXI_ARREADY M_AXI_RVALID M_AXI_RID* M_AXI_RDATA* M_AXI_RRESP* M_AXI_RLAST}]
set axil_in  [get_ports {S_AXIL_AWVALID S_AXIL_AWADDR* S_AXIL_AWPROT* S_AXIL_WVALID S_AXIL_WDATA*
                         S_AXIL_WSTRB* S_AXIL_BREADY S_AXIL_ARVALID S_AXIL_ARADDR* S_AXIL_ARPROT*
                         S_AXIL_RREADY}]
set axis_in  [get_ports {M_AXIS_TREADY S_AXIS_TVALID S_AXIS_TDATA* S_AXIS_TLAST}]
set ctl_in   [get_ports {QREQn}]
set rst_in   [get_ports {rst_n}]
set axi_out  [get_ports {M_AXI_AWVALID M_AXI_AWID* M_AXI_AWADDR* M_AXI_AWLEN* M_AXI_AWSIZE*
                         M_AXI_AWBURST* M_AXI_AWLOCK M_AXI_AWCACHE* M_AXI_AWPROT* M_AXI_WVALID
                         M_AXI_WDATA* M_AXI_WSTRB* M_AXI_WLAST M_AXI_BREADY M_AXI_ARVALID M_AXI_ARID*
                         M_AXI_ARADDR* M_AXI_ARLEN* M_AXI_ARSIZE* M_AXI_ARBURST* M_AXI_ARLOCK
                         M_AXI_ARCACHE* M_AXI_ARPROT* M_AXI_RREADY}]
set axil_out [get_ports {S_AXIL_AWREADY S_AXIL_WREADY S_AXIL_BVALID S_AXIL_BRESP* S_AXIL_ARREADY
                         S_AXIL_RVALID S_AXIL_RDATA* S_AXIL_RRESP*}]
set axis_out [get_ports {M_AXIS_TVALID M_AXIS_TDATA* M_AXIS_TKEEP* M_AXIS_TLAST M_AXIS_TUSER*
                         S_AXIS_TREADY}]
set ctl_out  [get_ports {irq_done irq_error QACCEPTn QDENY QACTIVE}]

# INPUT DELAYS
# A partner may drive its ready from logic behind its own flops, so bus
# inputs take 60% of the period.
set_input_delay -clock clk -max [expr {0.60 * $period}] $axi_in
set_input_delay -clock clk -max [expr {0.60 * $period}] $axil_in
set_input_delay -clock clk -max [expr {0.60 * $period}] $axis_in
set_input_delay -clock clk -max [expr {0.50 * $period}] $ctl_in
set_input_delay -clock clk -min 0.50 $axi_in
set_input_delay -clock clk -min 0.50 $axil_in
set_input_delay -clock clk -min 0.50 $axis_in
set_input_delay -clock clk -min 0.50 $ctl_in

# The reset is asserted asynchronously and released by the synchronizer, so
# its delays only keep the port constrained.
set_input_delay -clock clk -max [expr {0.50 * $period}] $rst_in
set_input_delay -clock clk -min 0.50 $rst_in

# OUTPUT DELAYS
# Half the period is left for the interconnect and the partner's setup. A
# negative minimum is the receiver's hold time.
set_output_delay -clock clk -max [expr {0.50 * $period}] $axi_out
set_output_delay -clock clk -max [expr {0.50 * $period}] $axil_out
set_output_delay -clock clk -max [expr {0.50 * $period}] $axis_out
set_output_delay -clock clk -max [expr {0.50 * $period}] $ctl_out
set_output_delay -clock clk -min -0.30 $axi_out
set_output_delay -clock clk -min -0.30 $axil_out
set_output_delay -clock clk -min -0.30 $axis_out
set_output_delay -clock clk -min -0.30 $ctl_out

# RESET
# rst_n enters the reset synchronizer only, whose flops take it asynchronously.
set_false_path -from $rst_in

# The synchronized reset is one unbuffered net until the reset tree is built,
# so before placement only data pins are timed. The layout must remove this
# exception (unset_path_exceptions with the same -to) from clock tree synthesis
# on, where recovery and removal at the reset pins are signed off.
set_false_path -to [get_pins -hierarchical */RESET_B]

# ELECTRICAL
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs]
set_load 0.02 [all_outputs]
