// Bound checker for one LQ accumulator lane: multiplier and adder operands hold while it is idle.
module ldm_gacc_lane_iso_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire        in_readout,
    input wire [ 1:0] in_mode,
    input wire        valid_s1,
    input wire        valid_s2,
    input wire        valid_s3,
    input wire        valid_s4,
    input wire        valid_s5,
    input wire        readout_s1,
    input wire        readout_s2,
    input wire        readout_s3,
    input wire [ 1:0] mode_s1,
    input wire [31:0] g_s1,
    input wire [31:0] g_s2,
    input wire [31:0] g_s3,
    input wire [24:0] low_pp_low,
    input wire [23:0] low_pp_high,
    input wire [24:0] high_pp_low,
    input wire [23:0] high_pp_high,
    input wire [31:0] product_low_s2,
    input wire [31:0] product_high_s2,
    input wire [47:0] product_s3,
    input wire [31:0] contrib_s4,
    input wire [32:0] sum_s5,
    input wire [31:0] result_s6
);

  localparam [1:0] MODE_MEAN = 2'd2;
  localparam [1:0] MODE_WSUM = 2'd3;

  // The unit's clock is gated and stops during reset, so the first edge after
  // reset compares against stale samples and is skipped. The flag clears
  // asynchronously with the reset, so it also disables every check in reset.
  reg armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
    end
  end

  // WORK OF EACH STAGE
  wire contrib_s0 = in_valid && !in_readout;
  wire multiply_s0 = contrib_s0 && ((in_mode == MODE_MEAN) || (in_mode == MODE_WSUM));
  wire contrib_s1 = valid_s1 && !readout_s1;
  wire multiply_s1 = contrib_s1 && ((mode_s1 == MODE_MEAN) || (mode_s1 == MODE_WSUM));
  wire contrib_s2 = valid_s2 && !readout_s2;
  wire contrib_s3 = valid_s3 && !readout_s3;

  // MULTIPLIER OPERANDS
  wire [97:0] partial = {low_pp_low, low_pp_high, high_pp_low, high_pp_high};
  wire [63:0] product_s2 = {product_low_s2, product_high_s2};

  a_partial_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(multiply_s0) |-> $stable(partial));

  a_product_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(multiply_s1) |-> $stable(product_s2));

  a_wide_product_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(contrib_s2) |-> $stable(product_s3));

  // GRADIENT OPERAND
  a_gradient_s1_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(contrib_s0) |-> $stable(g_s1));

  a_gradient_s2_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(contrib_s1) |-> $stable(g_s2));

  a_gradient_s3_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(contrib_s2) |-> $stable(g_s3));

  // ADDER AND SATURATION
  a_contrib_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(contrib_s3) |-> $stable(contrib_s4));

  a_sum_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(valid_s4) |-> $stable(sum_s5));

  a_result_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(valid_s5) |-> $stable(result_s6));

endmodule

bind ldm_gacc_lane_i16 ldm_gacc_lane_iso_chk u_ldm_gacc_lane_iso_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_readout     (in_readout),
    .in_mode        (in_mode),
    .valid_s1       (valid_s1),
    .valid_s2       (valid_s2),
    .valid_s3       (valid_s3),
    .valid_s4       (valid_s4),
    .valid_s5       (valid_s5),
    .readout_s1     (readout_s1),
    .readout_s2     (readout_s2),
    .readout_s3     (readout_s3),
    .mode_s1        (mode_s1),
    .g_s1           (g_s1),
    .g_s2           (g_s2),
    .g_s3           (g_s3),
    .low_pp_low     (u_mul_low.pp_low),
    .low_pp_high    (u_mul_low.pp_high),
    .high_pp_low    (u_mul_high.pp_low),
    .high_pp_high   (u_mul_high.pp_high),
    .product_low_s2 (product_low_s2),
    .product_high_s2(product_high_s2),
    .product_s3     (product_s3),
    .contrib_s4     (contrib_s4),
    .sum_s5         (sum_s5),
    .result_s6      (result_s6)
);
