// Packet scale and value quantization for int32 accumulators (LQ).
module ldm_pkt_quant_i16 (
    input wire clk,
    input wire rst_n,

    // SCALE OF A PACKET
    input  wire [31:0] kmax,
    output reg  [ 3:0] scale_exp,
    output wire [15:0] scale_bits,

    // VALUE PIPELINE, THREE STAGES
    input  wire        in_valid,
    input  wire [31:0] in_acc,
    input  wire [ 3:0] in_exp,
    input  wire        in_raw,
    output reg  [15:0] out_value,  // int8 sign-extended, or int16
    output reg  [31:0] out_resid
);

  integer        i;

  // SCALE EXPONENT
  // x0 = t - 7, plus one when kmax > 127 * 2^(t - 7), with t the bit length of
  // kmax, then clamped to 0 .. 15.
  reg     [ 5:0] bit_len;
  reg     [ 4:0] low_shift;
  reg     [31:0] top_bits;
  reg     [31:0] low_mask;
  reg            above;
  reg     [ 5:0] exp_wide;

  always @(*) begin
    bit_len = 6'd0;
    for (i = 0; i < 32; i = i + 1) begin
      if (kmax[i]) bit_len = i[5:0] + 6'd1;
    end
    low_shift = (bit_len > 6'd7) ? bit_len[4:0] - 5'd7 : 5'd0;
    top_bits  = kmax >> low_shift;
    low_mask  = ~(32'hFFFF_FFFF << low_shift);
    above     = (top_bits == 32'h7F) && ((kmax & low_mask) != 32'd0);
    exp_wide  = {1'b0, low_shift} + {5'd0, above};
    scale_exp = (exp_wide > 6'd15) ? 4'd15 : exp_wide[3:0];
  end

  assign scale_bits = {1'b0, {1'b0, scale_exp} + 5'd15, 10'd0};

  // STAGE 1, SHIFT AND ROUNDING BIT
  reg valid_s1;
  reg [31:0] acc_s1;
  reg [31:0] floor_s1;
  reg up_s1;
  reg [3:0] exp_s1;
  reg raw_s1;

  wire [31:0] floor_s0 = $signed(in_acc) >>> in_exp;
  wire [31:0] frac_mask = ~(32'hFFFF_FFFF << in_exp);
  wire [31:0] frac_s0 = in_acc & frac_mask;
  wire [31:0] half_s0 = (in_exp == 4'd0) ? 32'd0 : (32'd1 << (in_exp - 4'd1));
  wire up_s0 = (in_exp != 4'd0) && ((frac_s0 > half_s0) || ((frac_s0 == half_s0) && floor_s0[0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      acc_s1   <= in_acc;
      floor_s1 <= floor_s0;
      up_s1    <= up_s0;
      exp_s1   <= in_exp;
      raw_s1   <= in_raw;
    end
  end

  // STAGE 2, CLAMP
  reg valid_s2;
  reg [31:0] acc_s2;
  reg [15:0] value_s2;
  reg [3:0] exp_s2;
  reg raw_s2;

  wire [32:0] round_s1 = {floor_s1[31], floor_s1} + {32'd0, up_s1};
  wire [15:0] int8_s1 = ($signed(
      round_s1
  ) > 33'sd127) ? 16'd127 : ($signed(
      round_s1
  ) < -33'sd127) ? 16'hFF81 : round_s1[15:0];
  wire [15:0] int16_s1 = ($signed(
      acc_s1
  ) > 32'sd32767) ? 16'h7FFF : ($signed(
      acc_s1
  ) < -32'sd32768) ? 16'h8000 : acc_s1[15:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      acc_s2   <= acc_s1;
      value_s2 <= raw_s1 ? int16_s1 : int8_s1;
      exp_s2   <= exp_s1;
      raw_s2   <= raw_s1;
    end
  end

  // STAGE 3, RESIDUAL
  wire [31:0] value_wide = {{16{value_s2[15]}}, value_s2};
  wire [31:0] sent_s2 = raw_s2 ? value_wide : (value_wide << exp_s2);

  always @(posedge clk) begin
    if (valid_s2) begin
      out_value <= value_s2;
      out_resid <= acc_s2 - sent_s2;
    end
  end

endmodule
