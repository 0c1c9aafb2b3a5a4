// Cover points of the binary32 adder: operand classes, subnormal results, overflow and ties.
module ldm_fp32_add_cov (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [31:0] in_a,
    input wire [31:0] in_b,
    input wire        valid_s2,
    input wire        nan_s2,
    input wire        inf_s2,
    input wire        overflow,
    input wire [26:0] norm,
    input wire        out_valid,
    input wire [31:0] out_result
);

  wire a_sub = (in_a[30:23] == 8'd0) && (in_a[22:0] != 23'd0);
  wire b_sub = (in_b[30:23] == 8'd0) && (in_b[22:0] != 23'd0);
  wire a_nan = (&in_a[30:23]) && (in_a[22:0] != 23'd0);
  wire b_nan = (&in_b[30:23]) && (in_b[22:0] != 23'd0);
  wire a_inf = (&in_a[30:23]) && (in_a[22:0] == 23'd0);
  wire b_inf = (&in_b[30:23]) && (in_b[22:0] == 23'd0);
  wire finite_s2 = valid_s2 && !nan_s2 && !inf_s2;

  c_fp32_add_subnormal_in :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && (a_sub || b_sub));
  c_fp32_add_subnormal_out :
  cover property (@(posedge clk) disable iff (!rst_n)
                  out_valid && (out_result[30:23] == 8'd0) && (out_result[22:0] != 23'd0));
  c_fp32_add_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) finite_s2 && overflow);
  c_fp32_add_nan_in :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && (a_nan || b_nan));
  c_fp32_add_inf_in :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && (a_inf || b_inf));
  c_fp32_add_tie_even :
  cover property (@(posedge clk) disable iff (!rst_n) finite_s2 && !overflow && (norm[2:0] == 3'b100));

endmodule

bind ldm_fp32_add ldm_fp32_add_cov u_ldm_fp32_add_cov (.*);
