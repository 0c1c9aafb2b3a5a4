// LB optimizer arithmetic testbench top: update lane, sum of squares, row parameters and inverse square root.
module tb_optf32 (
    input wire clk,
    input wire rst_n,

    // UPDATE LANE
    input  wire        lane_in_valid,
    input  wire        lane_in_last,
    input  wire [31:0] lane_in_grad,
    input  wire [15:0] lane_in_weight,
    input  wire [31:0] lane_in_mult,
    output wire        lane_out_valid,
    output wire        lane_out_last,
    output wire [15:0] lane_out_weight,

    // SUM OF SQUARES
    input  wire         sumsq_in_valid,
    input  wire         sumsq_in_first,
    input  wire         sumsq_in_last,
    input  wire [  3:0] sumsq_in_ent,
    input  wire [  3:0] sumsq_in_mask,
    input  wire [127:0] sumsq_in_grad,
    output wire         sumsq_out_valid,
    output wire [  3:0] sumsq_out_ent,
    output wire [ 37:0] sumsq_out_sumsq,

    // ROW PARAMETERS
    input  wire        param_cfg_adagrad,
    input  wire [ 7:0] param_cfg_dim,
    input  wire [31:0] param_cfg_eps,
    input  wire [31:0] param_cfg_lr,
    input  wire        param_in_valid,
    input  wire [ 3:0] param_in_ent,
    input  wire [37:0] param_in_sumsq,
    input  wire [31:0] param_in_state,
    output wire        param_out_valid,
    output wire [ 3:0] param_out_ent,
    output wire [31:0] param_out_mult,
    output wire [ 6:0] param_out_shift,
    output wire [31:0] param_out_state,

    // INVERSE SQUARE ROOT
    input  wire        rsqrt_in_valid,
    input  wire [31:0] rsqrt_in_v,
    input  wire [ 7:0] rsqrt_in_tag,
    output wire        rsqrt_out_valid,
    output wire [31:0] rsqrt_out_r,
    output wire [ 7:0] rsqrt_out_tag,

    // LATENCIES FROM THE INCLUDE FILE
    output wire [7:0] lane_latency,
    output wire [7:0] sumsq_latency,
    output wire [7:0] param_latency,
    output wire [7:0] rsqrt_latency
);

  `include "ldm_fp32.vh"

  assign lane_latency  = LDM_OPT_LANE_BF16_LAT[7:0];
  assign sumsq_latency = LDM_OPT_SUMSQ_F32_LAT[7:0];
  assign param_latency = LDM_OPT_PARAM_F32_LAT[7:0];
  assign rsqrt_latency = LDM_OPT_RSQRT_F32_LAT[7:0];

  ldm_opt_lane_bf16 u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lane_in_valid),
      .in_last   (lane_in_last),
      .in_grad   (lane_in_grad),
      .in_weight (lane_in_weight),
      .in_mult   (lane_in_mult),
      .out_valid (lane_out_valid),
      .out_last  (lane_out_last),
      .out_weight(lane_out_weight)
  );

  ldm_opt_sumsq_f32 #(
      .LANES(4),
      .ENT_W(4)
  ) u_sumsq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sumsq_in_valid),
      .in_first (sumsq_in_first),
      .in_last  (sumsq_in_last),
      .in_ent   (sumsq_in_ent),
      .in_mask  (sumsq_in_mask),
      .in_grad  (sumsq_in_grad),
      .out_valid(sumsq_out_valid),
      .out_ent  (sumsq_out_ent),
      .out_sumsq(sumsq_out_sumsq)
  );

  ldm_opt_param_f32 #(
      .ENT_W(4)
  ) u_param (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_adagrad(param_cfg_adagrad),
      .cfg_dim    (param_cfg_dim),
      .cfg_eps    (param_cfg_eps),
      .cfg_lr     (param_cfg_lr),
      .in_valid   (param_in_valid),
      .in_ent     (param_in_ent),
      .in_sumsq   (param_in_sumsq),
      .in_state   (param_in_state),
      .out_valid  (param_out_valid),
      .out_ent    (param_out_ent),
      .out_mult   (param_out_mult),
      .out_shift  (param_out_shift),
      .out_state  (param_out_state)
  );

  ldm_opt_rsqrt_f32 #(
      .TAG_W(8)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_in_valid),
      .in_v     (rsqrt_in_v),
      .in_tag   (rsqrt_in_tag),
      .out_valid(rsqrt_out_valid),
      .out_r    (rsqrt_out_r),
      .out_tag  (rsqrt_out_tag)
  );

endmodule
