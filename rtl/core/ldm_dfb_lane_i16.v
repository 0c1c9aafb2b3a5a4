// LQ delta lane: acc from current, snapshot and residual, then its key.
module ldm_dfb_lane_i16 (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire        delta,     // delta pass, else acc is the residual word
    input wire [15:0] cur,
    input wire [15:0] snap,
    input wire [31:0] res,

    output reg  [31:0] acc,
    output reg  [31:0] key,
    output wire        nan
);

  localparam [31:0] INT_MAX = 32'h7FFF_FFFF;
  localparam [31:0] INT_MIN = 32'h8000_0000;

  // STAGE 1, SATURATED SUM
  wire signed [16:0] diff = $signed({cur[15], cur}) - $signed({snap[15], snap});
  wire signed [33:0] sum = $signed({{17{diff[16]}}, diff}) + $signed({{2{res[31]}}, res});
  wire               over = !sum[33] && (sum[32:31] != 2'b00);
  wire               under = sum[33] && (sum[32:31] != 2'b11);
  reg                stage_valid;
  reg         [31:0] acc_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= 1'b0;
    else stage_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      if (!delta) acc_s1 <= res;
      else if (over) acc_s1 <= INT_MAX;
      else if (under) acc_s1 <= INT_MIN;
      else acc_s1 <= sum[31:0];
    end
  end

  // STAGE 2, MAGNITUDE
  always @(posedge clk) begin
    if (stage_valid) begin
      acc <= acc_s1;
      if (!acc_s1[31]) key <= acc_s1;
      else if (acc_s1 == INT_MIN) key <= INT_MAX;
      else key <= 32'd0 - acc_s1;
    end
  end

  assign nan = 1'b0;

endmodule
