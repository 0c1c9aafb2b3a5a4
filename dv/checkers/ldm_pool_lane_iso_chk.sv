// Bound checker for one LQ pooling lane: multiplier and adder operands hold while the lane is idle.
module ldm_pool_lane_iso_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        cfg_weighted,
    input wire        in_en,
    input wire        en_s1,
    input wire        en_s2,
    input wire [15:0] x_s1,
    input wire [15:0] x_s2,
    input wire [24:0] pp_low,
    input wire [23:0] pp_high,
    input wire [31:0] product_s2,
    input wire [31:0] sum_s3
);

  // The lane's clock is gated and stops during reset, so the first edge after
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
  wire        weighted_s0 = in_en && cfg_weighted;
  wire        weighted_s1 = en_s1 && cfg_weighted;
  wire        plain_s0 = in_en && !cfg_weighted;
  wire        plain_s1 = en_s1 && !cfg_weighted;
  wire [48:0] partial = {pp_low, pp_high};

  // MULTIPLIER OPERANDS
  a_partial_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(weighted_s0) |-> $stable(partial));

  a_product_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(weighted_s1) |-> $stable(product_s2));

  // PLAIN TERM
  a_term_s1_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(plain_s0) |-> $stable(x_s1));

  a_term_s2_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(plain_s1) |-> $stable(x_s2));

  // ADDER RESULT
  a_sum_hold :
  assert property (@(posedge clk) disable iff (!armed) !$past(en_s2) |-> $stable(sum_s3));

endmodule

bind ldm_pool_lane_i16 ldm_pool_lane_iso_chk u_ldm_pool_lane_iso_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_weighted(cfg_weighted),
    .in_en       (in_en),
    .en_s1       (en_s1),
    .en_s2       (en_s2),
    .x_s1        (x_s1),
    .x_s2        (x_s2),
    .pp_low      (u_mul.pp_low),
    .pp_high     (u_mul.pp_high),
    .product_s2  (product_s2),
    .sum_s3      (sum_s3)
);
