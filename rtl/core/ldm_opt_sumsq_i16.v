// LQ Adagrad sum of squares, taken while a row's gradient streams into the buffer.
module ldm_opt_sumsq_i16 #(
    parameter integer LANES = 2,
    parameter integer ENT_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [4:0] cfg_q,  // right shift of the gradient before squaring

    input wire                in_valid,
    input wire                in_first,
    input wire                in_last,
    input wire [   ENT_W-1:0] in_ent,
    input wire [   LANES-1:0] in_mask,   // lanes holding an element of the row
    input wire [LANES*32-1:0] in_grad,

    output reg             out_valid,  // the row's sum is complete
    output reg [ENT_W-1:0] out_ent,
    output reg [     37:0] out_sumsq
);

  localparam integer SQ_SUM_W = 38;

  genvar lane;
  integer                k;

  // STAGE 1, SHIFT AND SATURATE
  reg                    s1_valid;
  reg                    s1_first;
  reg                    s1_last;
  reg     [   ENT_W-1:0] s1_ent;
  reg     [LANES*16-1:0] s1_h;

  wire    [LANES*16-1:0] h_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_shift
      wire signed [31:0] grad = in_grad[lane*32+:32];
      wire signed [31:0] shifted = grad >>> cfg_q;
      wire               over = !shifted[31] && (shifted[30:15] != 16'h0000);
      wire               under = shifted[31] && (shifted[30:15] != 16'hFFFF);
      assign h_next[lane*16+:16] = !in_mask[lane] ? 16'h0000 :
          over ? 16'h7FFF : under ? 16'h8000 : shifted[15:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_first <= in_first;
      s1_last  <= in_last;
      s1_ent   <= in_ent;
      s1_h     <= h_next;
    end
  end

  // STAGES 2 AND 3, SQUARES
  reg                 s2_valid;
  reg                 s2_first;
  reg                 s2_last;
  reg  [   ENT_W-1:0] s2_ent;
  reg                 s3_valid;
  reg                 s3_first;
  reg                 s3_last;
  reg  [   ENT_W-1:0] s3_ent;

  wire [LANES*32-1:0] square;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_square
      ldm_mul16 #(
          .A_SIGNED(1),
          .B_SIGNED(1)
      ) u_square (
          .clk   (clk),
          .in_en (s1_valid),
          .mid_en(s2_valid),
          .a     (s1_h[lane*16+:16]),
          .b     (s1_h[lane*16+:16]),
          .p     (square[lane*32+:32])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_first <= s1_first;
      s2_last  <= s1_last;
      s2_ent   <= s1_ent;
    end
    if (s2_valid) begin
      s3_first <= s2_first;
      s3_last  <= s2_last;
      s3_ent   <= s2_ent;
    end
  end

  // STAGE 4, ROW SUM
  reg [SQ_SUM_W-1:0] group_sum;
  reg [SQ_SUM_W-1:0] row_sum;

  always @* begin
    group_sum = {SQ_SUM_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      group_sum = group_sum + {{(SQ_SUM_W - 32) {1'b0}}, square[k*32+:32]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s3_valid && s3_last;
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      row_sum <= (s3_first ? {SQ_SUM_W{1'b0}} : row_sum) + group_sum;
      if (s3_last) begin
        out_ent   <= s3_ent;
        out_sumsq <= (s3_first ? {SQ_SUM_W{1'b0}} : row_sum) + group_sum;
      end
    end
  end

endmodule
