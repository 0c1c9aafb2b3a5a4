// Cover points of the binary32 multiplier: operand classes, subnormal results, overflow and ties.
module ldm_fp32_mul_cov (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [31:0] in_a,
    input wire [31:0] in_b,
    input wire        valid_s4,
    input wire        nan_s4,
    input wire        inf_s4,
    input wire        zero_s4,
    input wire        overflow_s4,
    input wire        sticky_s4,
    input wire [ 1:0] round_bits,
    input wire        out_valid,
    input wire [31:0] out_result
);

  wire a_sub = (in_a[30:23] == 8'd0) && (in_a[22:0] != 23'd0);
  wire b_sub = (in_b[30:23] == 8'd0) && (in_b[22:0] != 23'd0);
  wire a_nan = (&in_a[30:23]) && (in_a[22:0] != 23'd0);
  wire b_nan = (&in_b[30:23]) && (in_b[22:0] != 23'd0);
  wire a_inf = (&in_a[30:23]) && (in_a[22:0] == 23'd0);
  wire b_inf = (&in_b[30:23]) && (in_b[22:0] == 23'd0);
  wire finite_s4 = valid_s4 && !nan_s4 && !inf_s4 && !zero_s4;

  c_fp32_mul_subnormal_in :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && (a_sub || b_sub));
  c_fp32_mul_subnormal_out :
  cover property (@(posedge clk) disable iff (!rst_n)
                  out_valid && (out_result[30:23] == 8'd0) && (out_result[22:0] != 23'd0));
  c_fp32_mul_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) finite_s4 && overflow_s4);
  c_fp32_mul_nan_in :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && (a_nan || b_nan));
  c_fp32_mul_inf_in :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && (a_inf || b_inf));
  c_fp32_mul_tie_even :
  cover property (@(posedge clk) disable iff (!rst_n)
                  finite_s4 && !overflow_s4 && round_bits[0] && !sticky_s4);

endmodule

bind ldm_fp32_mul ldm_fp32_mul_cov u_ldm_fp32_mul_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_a       (in_a),
    .in_b       (in_b),
    .valid_s4   (valid_s4),
    .nan_s4     (nan_s4),
    .inf_s4     (inf_s4),
    .zero_s4    (zero_s4),
    .overflow_s4(overflow_s4),
    .sticky_s4  (sticky_s4),
    .round_bits (kept_s4[1:0]),
    .out_valid  (out_valid),
    .out_result (out_result)
);
