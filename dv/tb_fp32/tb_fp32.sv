// Binary32 unit testbench top: the adder, multiplier and bfloat16 rounder side by side.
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

    // LATENCIES FROM THE INCLUDE FILE
    output wire [7:0] add_latency,
    output wire [7:0] mul_latency,
    output wire [7:0] round_latency
);

  `include "ldm_fp32.vh"

  assign add_latency   = LDM_FP32_ADD_LAT[7:0];
  assign mul_latency   = LDM_FP32_MUL_LAT[7:0];
  assign round_latency = LDM_BF16_ROUND_LAT[7:0];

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

endmodule
