// Bound checker for the binary32 multiplier: valid pipeline, held stages and canonical NaN.
module ldm_fp32_mul_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire        valid_s1,
    input wire        valid_s2,
    input wire        valid_s3,
    input wire        valid_s4,
    input wire        out_valid,
    input wire [ 7:0] a_exp_s1,
    input wire [ 7:0] b_exp_s1,
    input wire [ 4:0] a_lead_zeros_s1,
    input wire [ 4:0] b_lead_zeros_s1,
    input wire [47:0] product_s3,
    input wire [23:0] kept_s4,
    input wire [31:0] out_result
);

  `include "ldm_fp32.vh"

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // VALID PIPELINE
  a_quiet_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_valid |-> !valid_s1 && !valid_s2 && !valid_s3 && !valid_s4 && !out_valid);

  a_stage1_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) valid_s1 == $past(in_valid));

  a_stage2_follows_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) valid_s2 == $past(valid_s1));

  a_stage3_follows_stage2 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) valid_s3 == $past(valid_s2));

  a_stage4_follows_stage3 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) valid_s4 == $past(valid_s3));

  a_output_follows_stage4 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) out_valid == $past(valid_s4));

  // OPERAND ISOLATION
  a_operands_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      in_valid
  ) |-> $stable(
      a_exp_s1
  ) && $stable(
      b_exp_s1
  ) && $stable(
      a_lead_zeros_s1
  ) && $stable(
      b_lead_zeros_s1
  ));

  a_product_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      valid_s2
  ) |-> $stable(
      product_s3
  ));

  a_normalized_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      valid_s3
  ) |-> $stable(
      kept_s4
  ));

  a_result_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      valid_s4
  ) |-> $stable(
      out_result
  ));

  // RESULT
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_result));

  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (&out_result[30:23]) && (|out_result[22:0]) |-> out_result == LDM_FP32_QNAN);

endmodule

bind ldm_fp32_mul ldm_fp32_mul_chk u_ldm_fp32_mul_chk (.*);
