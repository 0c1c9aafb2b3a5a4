// LB update lane: binary32 step of one bfloat16 element, rounded back to bfloat16.
module ldm_opt_lane_bf16 (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire        in_last,    // carried to out_last
    input wire [31:0] in_grad,
    input wire [15:0] in_weight,
    input wire [31:0] in_mult,    // LR for SGD, a for Adagrad

    output wire        out_valid,
    output wire        out_last,
    output wire [15:0] out_weight
);

  `include "ldm_fp32.vh"

  localparam integer MUL_LAT = LDM_FP32_MUL_LAT;
  localparam integer TAIL_LAT = LDM_FP32_ADD_LAT + LDM_BF16_ROUND_LAT;

  integer        n;

  // STEP PRODUCT
  wire           step_valid;
  wire    [31:0] step;

  ldm_fp32_mul u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_grad),
      .in_b      (in_mult),
      .out_valid (step_valid),
      .out_result(step)
  );

  // WEIGHT AND LAST BESIDE THE MULTIPLIER
  reg [MUL_LAT-2:0] mul_valid;  // stage valids ahead of the last
  reg [       15:0] mul_weight                                   [0:MUL_LAT-1];
  reg [MUL_LAT-1:0] mul_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mul_valid <= {(MUL_LAT - 1) {1'b0}};
    else mul_valid <= {mul_valid[MUL_LAT-3:0], in_valid};
  end

  always @(posedge clk) begin
    if (in_valid) begin
      mul_weight[0] <= in_weight;
      mul_last[0]   <= in_last;
    end
    for (n = 1; n < MUL_LAT; n = n + 1) begin
      if (mul_valid[n-1]) begin
        mul_weight[n] <= mul_weight[n-1];
        mul_last[n]   <= mul_last[n-1];
      end
    end
  end

  // SUBTRACT FROM THE WIDENED WEIGHT
  wire        diff_valid;
  wire [31:0] diff;

  ldm_fp32_add u_diff (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (step_valid),
      .in_a      ({mul_weight[MUL_LAT-1], 16'h0000}),
      .in_b      (step),
      .in_sub    (1'b1),
      .out_valid (diff_valid),
      .out_result(diff)
  );

  // ROUND TO BFLOAT16
  ldm_bf16_round u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (diff_valid),
      .in_value (diff),
      .out_valid(out_valid),
      .out_value(out_weight)
  );

  // LAST BESIDE THE SUBTRACT AND ROUNDING
  reg [TAIL_LAT-2:0] tail_valid;
  reg [TAIL_LAT-1:0] tail_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tail_valid <= {(TAIL_LAT - 1) {1'b0}};
    else tail_valid <= {tail_valid[TAIL_LAT-3:0], step_valid};
  end

  always @(posedge clk) begin
    if (step_valid) tail_last[0] <= mul_last[MUL_LAT-1];
    for (n = 1; n < TAIL_LAT; n = n + 1) begin
      if (tail_valid[n-1]) tail_last[n] <= tail_last[n-1];
    end
  end

  assign out_last = tail_last[TAIL_LAT-1];

endmodule
