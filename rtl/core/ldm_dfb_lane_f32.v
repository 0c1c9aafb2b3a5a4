// LB delta lane: binary32 acc from current, snapshot and residual, then its key.
module ldm_dfb_lane_f32 (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire        delta,     // delta pass, else acc is the residual word
    input wire [15:0] cur,
    input wire [15:0] snap,
    input wire [31:0] res,

    output reg [31:0] acc,
    output reg [31:0] key,
    output reg        nan
);

  `include "ldm_fp32.vh"

  localparam integer ADD_LAT = LDM_FP32_ADD_LAT;
  localparam [15:0] BF16_NEG_ZERO = 16'h8000;

  // DIFFERENCE
  // Outside the delta pass the difference is -0 - +0 = -0, and -0 + res
  // returns res, so the residual word takes the same path as a delta.
  wire [15:0] cur_in = delta ? cur : BF16_NEG_ZERO;
  wire [15:0] snap_in = delta ? snap : 16'd0;
  wire        diff_valid;
  wire [31:0] diff;

  ldm_fp32_add u_diff (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      ({cur_in, 16'd0}),
      .in_b      ({snap_in, 16'd0}),
      .in_sub    (1'b1),
      .out_valid (diff_valid),
      .out_result(diff)
  );

  // RESIDUAL ALIGNMENT
  reg     [ADD_LAT-1:0] res_valid;
  reg     [       31:0] res_delay [0:ADD_LAT-1];
  integer               stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_valid <= {ADD_LAT{1'b0}};
    else res_valid <= {res_valid[ADD_LAT-2:0], in_valid};
  end

  always @(posedge clk) begin
    if (in_valid) res_delay[0] <= res;
    for (stage = 1; stage < ADD_LAT; stage = stage + 1) begin
      if (res_valid[stage-1]) res_delay[stage] <= res_delay[stage-1];
    end
  end

  // SUM
  wire        sum_valid;
  wire [31:0] sum;

  ldm_fp32_add u_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (diff_valid),
      .in_a      (diff),
      .in_b      (res_delay[ADD_LAT-1]),
      .in_sub    (1'b0),
      .out_valid (sum_valid),
      .out_result(sum)
  );

  // KEY
  wire sum_nan = (&sum[30:23]) && (|sum[22:0]);

  always @(posedge clk) begin
    if (sum_valid) begin
      acc <= sum;
      key <= sum_nan ? 32'd0 : {1'b0, sum[30:0]};
      nan <= sum_nan;
    end
  end

endmodule
