# Binary32 units synthesized alone, 64 MHz on clk, SG13G2.

set period 15.625
create_clock -name clk -period $period [get_ports clk]
set_clock_uncertainty 0.40 [get_clocks clk]

# The operands come from the caller's flops through a mux or two, because the
# first stage of each unit works on its inputs before the first register.
set_input_delay -clock clk -max [expr {0.15 * $period}] [get_ports {in_*}]
set_input_delay -clock clk -min 0.50 [get_ports {in_*}]

# Table parameters of the optimizer units change only between jobs, but they
# are timed like operands so that no path from them is left out.
set_input_delay -clock clk -max [expr {0.15 * $period}] [get_ports -quiet {cfg_*}]
set_input_delay -clock clk -min 0.50 [get_ports -quiet {cfg_*}]
set_input_delay -clock clk -max [expr {0.50 * $period}] [get_ports {rst_n}]

# Every output is a register, and the caller may use it in the same cycle.
set_output_delay -clock clk -max [expr {0.30 * $period}] [get_ports {out_*}]
set_output_delay -clock clk -min 0.00 [get_ports {out_*}]
