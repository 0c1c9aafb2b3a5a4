// Inverse square root of a normalized 16-bit mantissa: table seed and one Newton step.
module ldm_opt_rsqrt #(
    parameter integer TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             in_valid,
    input wire [     15:0] in_mq,     // mantissa, in_mq[15:14] not zero
    input wire [TAG_W-1:0] in_tag,

    output wire             out_valid,
    output wire [     15:0] out_y1,
    output wire [TAG_W-1:0] out_tag
);

  localparam integer DEPTH = 8;  // register levels from input to output
  localparam [31:0] THREE_HALVES = 32'hC000_0000;  // 3 * 2^30

  integer n;

  // VALID AND TAG
  reg [DEPTH-1:0] valid;
  reg [TAG_W-1:0] tag   [0:DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid <= {DEPTH{1'b0}};
    else valid <= {valid[DEPTH-2:0], in_valid};
  end

  always @(posedge clk) begin
    if (in_valid) tag[0] <= in_tag;
    for (n = 1; n < DEPTH; n = n + 1) begin
      if (valid[n-1]) tag[n] <= tag[n-1];
    end
  end

  assign out_valid = valid[DEPTH-1];
  assign out_tag   = tag[DEPTH-1];

  // SEED
  wire [15:0] seed;
  reg  [15:0] y0   [0:5];
  reg  [15:0] mq   [0:2];

  ldm_opt_seed_table u_seed (
      .index(in_mq[15:10]),
      .seed (seed)
  );

  always @(posedge clk) begin
    if (in_valid) begin
      y0[0] <= seed;
      mq[0] <= in_mq;
    end
    for (n = 1; n < 6; n = n + 1) begin
      if (valid[n-1]) y0[n] <= y0[n-1];
    end
    for (n = 1; n < 3; n = n + 1) begin
      if (valid[n-1]) mq[n] <= mq[n-1];
    end
  end

  // SEED SQUARED
  wire [31:0] square;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_square (
      .clk   (clk),
      .in_en (valid[0]),
      .mid_en(valid[1]),
      .a     (y0[0]),
      .b     (y0[0]),
      .p     (square)
  );

  // MANTISSA TIMES SQUARE
  wire [31:0] scaled;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_scaled (
      .clk   (clk),
      .in_en (valid[2]),
      .mid_en(valid[3]),
      .a     (mq[2]),
      .b     (square[31:16]),
      .p     (scaled)
  );

  // CORRECTION
  wire [31:0] correction = THREE_HALVES - scaled;
  reg  [15:0] correction_hi;

  always @(posedge clk) begin
    if (valid[4]) correction_hi <= correction[31:16];
  end

  // NEWTON PRODUCT
  wire [31:0] refined;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_refined (
      .clk   (clk),
      .in_en (valid[5]),
      .mid_en(valid[6]),
      .a     (y0[5]),
      .b     (correction_hi),
      .p     (refined)
  );

  assign out_y1 = refined[30:15];

  wire unused_bits = &{1'b0, refined[31], refined[14:0], square[15:0], correction[15:0]};

endmodule
