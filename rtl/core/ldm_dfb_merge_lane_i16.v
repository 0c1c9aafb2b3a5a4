// LQ merge lane: saturated sum of a snapshot element and its entry value.
module ldm_dfb_merge_lane_i16 (
    input wire clk,

    input wire        in_valid,
    input wire        named,
    input wire [15:0] snap,
    input wire [31:0] g,         // sign-extended 25-bit integer

    output reg [15:0] value
);

  localparam signed [31:0] I16_MAX = 32'sd32767;
  localparam signed [31:0] I16_MIN = -32'sd32768;

  // The entry value stays within 2^24, so the 32-bit sum cannot wrap
  wire signed [31:0] sum = $signed({{16{snap[15]}}, snap}) + $signed(g);

  always @(posedge clk) begin
    if (in_valid) begin
      if (!named) value <= snap;
      else if (sum > I16_MAX) value <= I16_MAX[15:0];
      else if (sum < I16_MIN) value <= I16_MIN[15:0];
      else value <= sum[15:0];
    end
  end

endmodule
