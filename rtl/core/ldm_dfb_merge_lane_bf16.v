// LB merge lane: binary32 sum of a snapshot element and its entry value, rounded to bfloat16.
module ldm_dfb_merge_lane_bf16 (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire        named,
    input wire [15:0] snap,
    input wire [31:0] g,

    output wire [15:0] value
);

  `include "ldm_fp32.vh"

  localparam integer LAT = LDM_FP32_ADD_LAT + LDM_BF16_ROUND_LAT;

  // SUM
  wire        sum_valid;
  wire [31:0] sum;
  wire        round_valid;
  wire [15:0] rounded;

  ldm_fp32_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid && named),
      .in_a      ({snap, 16'd0}),
      .in_b      (g),
      .in_sub    (1'b0),
      .out_valid (sum_valid),
      .out_result(sum)
  );

  ldm_bf16_round u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_value (sum),
      .out_valid(round_valid),
      .out_value(rounded)
  );

  // BYPASS
  // An unnamed element must keep its bits, and an add of +0 would turn -0
  // into +0 and a NaN into the canonical one, so it goes around the adder.
  reg     [LAT-1:0] pass_valid;
  reg     [   16:0] pass       [0:LAT-1];
  integer           stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid <= {LAT{1'b0}};
    else pass_valid <= {pass_valid[LAT-2:0], in_valid};
  end

  always @(posedge clk) begin
    if (in_valid) pass[0] <= {named, snap};
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      if (pass_valid[stage-1]) pass[stage] <= pass[stage-1];
    end
  end

  assign value = (pass[LAT-1][16] && round_valid) ? rounded : pass[LAT-1][15:0];

endmodule
