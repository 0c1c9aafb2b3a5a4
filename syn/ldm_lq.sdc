# LQ build, 64 MHz on clk, SG13G2.

set period 15.625
create_clock -name clk -period $period [get_ports clk]

# Jitter and the skew of a clock tree not yet built
set_clock_uncertainty 0.40 [get_clocks clk]

# PORT GROUPS
set ahb_in   [get_ports {HRDATA* HREADY HRESP}]
set apb_in   [get_ports {PSEL PENABLE PWRITE PADDR* PWDATA* PSTRB* PPROT*}]
set ctl_in   [get_ports {QREQn}]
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
# rst_n enters the reset synchronizer only. The synchronized reset is not
# buffered before placement, so its recovery and removal are timed after the
# reset tree is built.
set_false_path -from [get_ports rst_n]

# ELECTRICAL
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs]
set_load 0.02 [all_outputs]
