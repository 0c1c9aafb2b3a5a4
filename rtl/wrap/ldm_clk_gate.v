// Latch-and-AND clock gate, behavioural model for simulation.
module ldm_clk_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  // The enable is latched while the clock is low, so a change after the
  // rising edge never shortens the high phase.
  reg en_latched;

  /* verilator lint_off LATCH */
  always @(clk or en or test_en) begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & en_latched;

endmodule
