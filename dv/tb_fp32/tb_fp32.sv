// Binary32 unit testbench top: the adder, multiplier, bfloat16 rounder and a pooling lane side by side.
module tb_fp32 (
    input wire clk,
    input wire rst_n,

    // ADDER
    input  wire        add_in_valid,
    input  wire [31:0] add_in_a,
    input  wire [31:0] add_in_b,
    input  wire        add_in_sub,
    output wire        add_out_valid,
    output wire [31:0] add_out_result,

    // MULTIPLIER
    input  wire        mul_in_valid,
    input  wire [31:0] mul_in_a,
    input  wire [31:0] mul_in_b,
    output wire        mul_out_valid,
    output wire [31:0] mul_out_result,

    // BFLOAT16 ROUNDING
    input  wire        round_in_valid,
    input  wire [31:0] round_in_value,
    output wire        round_out_valid,
    output wire [15:0] round_out_value,

    // BFLOAT16 POOLING LANE
    input  wire        pool_cfg_weighted,
    input  wire        pool_in_en,
    input  wire [15:0] pool_in_x,
    input  wire [15:0] pool_in_weight,
    input  wire [ 4:0] pool_in_addr,
    input  wire        pool_in_buf,
    input  wire        pool_in_first,
    input  wire        pool_out_rd_en,
    input  wire        pool_out_rd_buf,
    input  wire [ 4:0] pool_out_rd_addr,
    output wire [31:0] pool_out_rd_data,
    output wire        pool_ram_sel,

    // LATENCIES FROM THE INCLUDE FILE
    output wire [7:0] add_latency,
    output wire [7:0] mul_latency,
    output wire [7:0] round_latency,
    output wire [7:0] pool_latency
);

  `include "ldm_fp32.vh"

  assign add_latency   = LDM_FP32_ADD_LAT[7:0];
  assign mul_latency   = LDM_FP32_MUL_LAT[7:0];
  assign round_latency = LDM_BF16_ROUND_LAT[7:0];
  assign pool_latency  = LDM_POOL_BF16_LAT[7:0];

  ldm_fp32_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (add_in_valid),
      .in_a      (add_in_a),
      .in_b      (add_in_b),
      .in_sub    (add_in_sub),
      .out_valid (add_out_valid),
      .out_result(add_out_result)
  );

  ldm_fp32_mul u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mul_in_valid),
      .in_a      (mul_in_a),
      .in_b      (mul_in_b),
      .out_valid (mul_out_valid),
      .out_result(mul_out_result)
  );

  ldm_bf16_round u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (round_in_valid),
      .in_value (round_in_value),
      .out_valid(round_out_valid),
      .out_value(round_out_value)
  );

  ldm_pool_lane_bf16 #(
      .DEPTH(32)
  ) u_pool_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_weighted(pool_cfg_weighted),
      .in_en       (pool_in_en),
      .in_x        (pool_in_x),
      .in_weight   (pool_in_weight),
      .in_addr     (pool_in_addr),
      .in_buf      (pool_in_buf),
      .in_first    (pool_in_first),
      .out_rd_en   (pool_out_rd_en),
      .out_rd_buf  (pool_out_rd_buf),
      .out_rd_addr (pool_out_rd_addr),
      .out_rd_data (pool_out_rd_data),
      .ram_sel     (pool_ram_sel)
  );

endmodule
