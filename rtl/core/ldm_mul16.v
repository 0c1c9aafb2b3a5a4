// Two-stage 16 x 16 multiplier with held operands.
module ldm_mul16 #(
    parameter integer A_SIGNED = 1,
    parameter integer B_SIGNED = 1
) (
    input  wire        clk,
    input  wire        in_en,   // capture partial products of a and b
    input  wire        mid_en,  // capture their sum
    input  wire [15:0] a,
    input  wire [15:0] b,
    output reg  [31:0] p
);

  // OPERAND EXTENSION
  // Only the low 32 bits of the product are kept, so every partial product is
  // formed modulo its own width.
  wire        a_sign = (A_SIGNED != 0) && a[15];
  wire        b_sign = (B_SIGNED != 0) && b[15];
  wire [24:0] a_low = {{9{a_sign}}, a};
  wire [24:0] b_low = {17'd0, b[7:0]};
  wire [23:0] a_high = {{8{a_sign}}, a};
  wire [23:0] b_high = {{16{b_sign}}, b[15:8]};

  // STAGE 1, PARTIAL PRODUCTS
  reg  [24:0] pp_low;
  reg  [23:0] pp_high;

  always @(posedge clk) begin
    if (in_en) begin
      pp_low  <= a_low * b_low;
      pp_high <= a_high * b_high;
    end
  end

  // STAGE 2, SUM
  always @(posedge clk) begin
    if (mid_en) p <= {pp_high, 8'd0} + {{7{pp_low[24]}}, pp_low};
  end

endmodule
