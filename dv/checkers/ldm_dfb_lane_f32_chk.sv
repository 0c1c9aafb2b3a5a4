// Bound checker for the LB delta lane: pipeline timing, key rules and the residual pass.
module ldm_dfb_lane_f32_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire        delta,
    input wire [31:0] res,
    input wire        diff_valid,
    input wire        sum_valid,
    input wire [31:0] acc,
    input wire [31:0] key,
    input wire        nan
);

  `include "ldm_fp32.vh"

  localparam integer LAT = 2 * LDM_FP32_ADD_LAT + 1;

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // INPUT HISTORY
  reg     [LAT-1:0] hist_valid;
  reg     [LAT-1:0] hist_delta;
  reg     [   31:0] hist_res   [0:LAT-1];
  integer           stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= {LAT{1'b0}};
    end else begin
      hist_valid <= {hist_valid[LAT-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    hist_delta  <= {hist_delta[LAT-2:0], delta};
    hist_res[0] <= res;
    for (stage = 1; stage < LAT; stage = stage + 1) hist_res[stage] <= hist_res[stage-1];
  end

  wire out_valid = hist_valid[LAT-1];
  wire res_nan = (&hist_res[LAT-1][30:23]) && (|hist_res[LAT-1][22:0]);
  wire acc_nan = (&acc[30:23]) && (|acc[22:0]);

  // PIPELINE
  a_difference_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      diff_valid == hist_valid[LDM_FP32_ADD_LAT-1]);

  a_sum_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      sum_valid == hist_valid[LAT-2]);

  a_lane_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !out_valid |-> $stable(acc) && $stable(key) && $stable(nan));

  // KEY
  a_key_sign_clear :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !key[31]);

  a_nan_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> nan == acc_nan);

  a_key_of_acc :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> key == (acc_nan ? 32'd0 : {1'b0, acc[30:0]}));

  // RESIDUAL PASS
  // -0 + res returns res for every non-NaN word.
  a_residual_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !hist_delta[LAT-1] && !res_nan |-> acc == hist_res[LAT-1]);

endmodule

bind ldm_dfb_lane_f32 ldm_dfb_lane_f32_chk u_ldm_dfb_lane_f32_chk (.*);
