// Binary32 to bfloat16 rounding to nearest even, one registered stage.
module ldm_bf16_round (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [31:0] in_value,

    output reg        out_valid,
    output reg [15:0] out_value
);

  `include "ldm_fp32.vh"

  // VALID
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  // ROUND
  // The increment can carry into the exponent, so the largest finite values
  // round to infinity. A NaN pattern would carry past the sign, and is
  // replaced before that matters.
  wire        is_nan = (&in_value[30:23]) && (|in_value[22:0]);
  wire        round_up = in_value[15] && (in_value[16] || (|in_value[14:0]));
  wire [15:0] rounded = in_value[31:16] + {15'd0, round_up};

  always @(posedge clk) begin
    if (in_valid) out_value <= is_nan ? LDM_BF16_QNAN : rounded;
  end

endmodule
