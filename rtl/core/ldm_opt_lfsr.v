// Stochastic rounding LFSR that takes up to one step per lane in a cycle.
module ldm_opt_lfsr #(
    parameter integer LANES = 2
) (
    input wire clk,
    input wire rst_n,

    input wire        load,
    input wire [31:0] seed,

    input  wire                step_en,
    input  wire [   LANES-1:0] step_mask,  // lanes that take a step, lowest first
    output wire [LANES*16-1:0] bits
);

  // One step is 16 shifts of x^32 + x^22 + x^2 + x + 1, a fixed XOR network.
  function automatic [31:0] step;
    input [31:0] from;
    integer n;
    begin
      step = from;
      for (n = 0; n < 16; n = n + 1) begin
        step = {step[30:0], step[31] ^ step[21] ^ step[1] ^ step[0]};
      end
    end
  endfunction

  reg  [31:0] state;
  wire [31:0] chain [0:LANES];

  // STEP CHAIN
  assign chain[0] = state;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_step
      assign chain[lane+1]     = step(chain[lane]);
      assign bits[lane*16+:16] = chain[lane+1][15:0];
    end
  endgenerate

  // ADVANCE
  // The mask is a run of low lanes, so the lane count picks the chain tap.
  reg [31:0] next_state;
  integer k;

  always @* begin
    next_state = state;
    for (k = 0; k < LANES; k = k + 1) begin
      if (step_mask[k]) next_state = chain[k+1];
    end
  end

  // A zero seed loads 1, because the all-zero state never leaves zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state <= 32'd1;
    else if (load) state <= (seed == 32'd0) ? 32'd1 : seed;
    else if (step_en) state <= next_state;
  end

endmodule
