# AES-128 pipeline synthesized alone, 64 MHz on clk, SG13G2.

set period 15.625
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 0.40 [get_clocks clk]

# PORT GROUPS
set data_in  [get_ports {in_* key* flush out_ready}]
set rst_in   [get_ports {rst_n}]
set data_out [get_ports {out_valid out_block* out_tag* in_ready key_ready busy}]

# The noise unit drives the inputs from its own flops through a mux or two.
# The first round stage works on in_block before its register, and out_ready
# reaches in_ready through the stall, so both ends are kept short.
set_input_delay -clock clk -max [expr {0.15 * $period}] $data_in
set_input_delay -clock clk -min 0.50 $data_in
set_input_delay -clock clk -max [expr {0.50 * $period}] $rst_in
set_input_delay -clock clk -min 0.50 $rst_in

set_output_delay -clock clk -max [expr {0.30 * $period}] $data_out
set_output_delay -clock clk -min 0.00 $data_out
