# LQ build, 64 MHz on clk, SG13G2.

set period 15.625
create_clock -name clk -period $period [get_ports clk]

# Jitter and the skew of a clock tree not yet built
set_clock_uncertainty 0.40 [get_clocks clk]

# PORT GROUPS
set ahb_in   [get_ports {HRDATA* HREADY HRESP}]
set apb_in   [get_ports {PSEL PENABLE PWRITE PADDR* PWDATA* PSTRB* PPROT*}]
set ctl_in   [get_ports {QREQn}]
set rst_in   [get_ports {rst_n}]
set ahb_out  [get_ports {HADDR* HTRANS* HWRITE HSIZE* HBURST* HPROT* HMASTLOCK HWDATA*}]
set apb_out  [get_ports {PRDATA* PREADY PSLVERR}]
set ctl_out  [get_ports {irq_done irq_error QACCEPTn QDENY QACTIVE}]

# INPUT DELAYS
# HREADY, HRESP and HRDATA come through the slave and the interconnect's
# response mux in the same data phase, so they take 60% of the period.
set_input_delay -clock clk -max [expr {0.60 * $period}] $ahb_in
set_input_delay -clock clk -max [expr {0.50 * $period}] $apb_in
set_input_delay -clock clk -max [expr {0.50 * $period}] $ctl_in
set_input_delay -clock clk -min 0.50 $ahb_in
set_input_delay -clock clk -min 0.50 $apb_in
set_input_delay -clock clk -min 0.50 $ctl_in

# The reset is asserted asynchronously and released by the synchronizer, so
# its delays only keep the port constrained.
set_input_delay -clock clk -max [expr {0.50 * $period}] $rst_in
set_input_delay -clock clk -min 0.50 $rst_in

# OUTPUT DELAYS
# Address and control feed the decoder and the slave's own setup, so half
# the period is left outside. A negative minimum is the receiver's hold time.
set_output_delay -clock clk -max [expr {0.50 * $period}] $ahb_out
set_output_delay -clock clk -max [expr {0.50 * $period}] $apb_out
set_output_delay -clock clk -max [expr {0.50 * $period}] $ctl_out
set_output_delay -clock clk -min -0.30 $ahb_out
set_output_delay -clock clk -min -0.30 $apb_out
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
