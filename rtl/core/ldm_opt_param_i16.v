// LQ per-row parameters: new Adagrad state, inverse square root, multiplier and shift.
module ldm_opt_param_i16 #(
    parameter integer ENT_W = 3
) (
    input wire clk,
    input wire rst_n,

    // TABLE PARAMETERS
    input wire        cfg_adagrad,
    input wire [15:0] cfg_rd,       // RD[dim]
    input wire [31:0] cfg_eps,
    input wire [15:0] cfg_lr,
    input wire [ 5:0] cfg_shift,

    // ROW IN
    input wire             in_valid,
    input wire [ENT_W-1:0] in_ent,
    input wire [     37:0] in_sumsq,
    input wire [     31:0] in_state,

    // ROW OUT
    output reg             out_valid,
    output reg [ENT_W-1:0] out_ent,
    output reg [     31:0] out_mult,   // M in [15:0]
    output reg [      6:0] out_shift,  // T
    output reg [     31:0] out_state   // new state word
);

  localparam integer MEAN_W = 38;
  localparam integer RS_TAG_W = ENT_W + 32 + 4;

  // STAGES 1 AND 2, SUM OF SQUARES TIMES RD
  reg              m1_valid;
  reg              m2_valid;
  reg  [ENT_W-1:0] m1_ent;
  reg  [ENT_W-1:0] m2_ent;
  reg  [     31:0] m1_state;
  reg  [     31:0] m2_state;

  wire [     31:0] part_lo;
  wire [     31:0] part_mid;
  wire [     31:0] part_hi;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_part_lo (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(m1_valid),
      .a     (in_sumsq[15:0]),
      .b     (cfg_rd),
      .p     (part_lo)
  );

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_part_mid (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(m1_valid),
      .a     (in_sumsq[31:16]),
      .b     (cfg_rd),
      .p     (part_mid)
  );

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_part_hi (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(m1_valid),
      .a     ({10'd0, in_sumsq[37:32]}),
      .b     (cfg_rd),
      .p     (part_hi)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
    end else begin
      m1_valid <= in_valid;
      m2_valid <= m1_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      m1_ent   <= in_ent;
      m1_state <= in_state;
    end
    if (m1_valid) begin
      m2_ent   <= m1_ent;
      m2_state <= m1_state;
    end
  end

  // STAGE 3, ROUNDED MEAN
  wire [53:0] mean_sum = {22'd0, part_lo} + {6'd0, part_mid, 16'd0} + {part_hi[21:0], 32'd0} +
      54'd32768;
  reg m3_valid;
  reg [ENT_W-1:0] m3_ent;
  reg [31:0] m3_state;
  reg [MEAN_W-1:0] m3_mean;

  wire unused_part_hi = &{1'b0, part_hi[31:22], mean_sum[15:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m3_valid <= 1'b0;
    else m3_valid <= m2_valid;
  end

  always @(posedge clk) begin
    if (m2_valid) begin
      m3_ent   <= m2_ent;
      m3_state <= m2_state;
      m3_mean  <= mean_sum[53:16];
    end
  end

  // STAGE 4, NEW STATE
  wire [ MEAN_W:0] state_sum = {7'd0, m3_state} + {1'b0, m3_mean};
  reg              m4_valid;
  reg  [ENT_W-1:0] m4_ent;
  reg  [     31:0] m4_state;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m4_valid <= 1'b0;
    else m4_valid <= m3_valid;
  end

  always @(posedge clk) begin
    if (m3_valid) begin
      m4_ent   <= m3_ent;
      m4_state <= (state_sum[MEAN_W:32] != 7'd0) ? 32'hFFFF_FFFF : state_sum[31:0];
    end
  end

  // STAGE 5, STATE PLUS EPSILON
  wire [     32:0] eps_sum = {1'b0, m4_state} + {1'b0, cfg_eps};
  reg              m5_valid;
  reg  [ENT_W-1:0] m5_ent;
  reg  [     31:0] m5_state;
  reg  [     31:0] m5_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m5_valid <= 1'b0;
    else m5_valid <= m4_valid;
  end

  always @(posedge clk) begin
    if (m4_valid) begin
      m5_ent   <= m4_ent;
      m5_state <= m4_state;
      if (eps_sum[32]) m5_v <= 32'hFFFF_FFFF;
      else if (eps_sum[31:0] == 32'd0) m5_v <= 32'd1;
      else m5_v <= eps_sum[31:0];
    end
  end

  // STAGE 6, NORMALIZE
  // The shift is even, so the mantissa covers [1, 4) and the exponent halves exactly.
  reg [4:0] lead_zeros;
  integer b;

  always @* begin
    lead_zeros = 5'd0;
    for (b = 0; b < 32; b = b + 1) begin
      if (m5_v[b]) lead_zeros = 5'd31 - b[4:0];
    end
  end

  wire [         4:0] even_shift = {lead_zeros[4:1], 1'b0};
  wire [        31:0] normalized = m5_v << even_shift;
  wire                unused_norm = &{1'b0, lead_zeros[0], normalized[15:0]};
  wire [         3:0] half_exp = 4'd15 - even_shift[4:1];
  reg                 m6_valid;
  reg  [RS_TAG_W-1:0] m6_tag;
  reg  [        15:0] m6_mq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m6_valid <= 1'b0;
    else m6_valid <= m5_valid;
  end

  always @(posedge clk) begin
    if (m5_valid) begin
      m6_tag <= {m5_ent, m5_state, half_exp};
      m6_mq  <= normalized[31:16];
    end
  end

  // INVERSE SQUARE ROOT
  wire                rs_valid;
  wire [        15:0] rs_y1;
  wire [RS_TAG_W-1:0] rs_tag;

  ldm_opt_rsqrt #(
      .TAG_W(RS_TAG_W)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m6_valid),
      .in_mq    (m6_mq),
      .in_tag   (m6_tag),
      .out_valid(rs_valid),
      .out_y1   (rs_y1),
      .out_tag  (rs_tag)
  );

  // STAGES 7 AND 8, LEARNING RATE TIMES Y1
  wire [        31:0] rate;
  reg                 r1_valid;
  reg                 r2_valid;
  reg  [RS_TAG_W-1:0] r1_tag;
  reg  [RS_TAG_W-1:0] r2_tag;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_rate (
      .clk   (clk),
      .in_en (rs_valid),
      .mid_en(r1_valid),
      .a     (cfg_lr),
      .b     (rs_y1),
      .p     (rate)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else begin
      r1_valid <= rs_valid;
      r2_valid <= r1_valid;
    end
  end

  always @(posedge clk) begin
    if (rs_valid) r1_tag <= rs_tag;
    if (r1_valid) r2_tag <= r1_tag;
  end

  // OUTPUT
  wire [ENT_W-1:0] r2_ent = r2_tag[RS_TAG_W-1-:ENT_W];
  wire [     31:0] r2_state = r2_tag[35:4];
  wire [      3:0] r2_half_exp = r2_tag[3:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= r2_valid;
  end

  always @(posedge clk) begin
    if (r2_valid) begin
      out_ent   <= r2_ent;
      out_state <= r2_state;
      if (cfg_adagrad) begin
        out_mult  <= {16'd0, rate[31:16]};
        out_shift <= {1'b0, cfg_shift} + {3'd0, r2_half_exp};
      end else begin
        out_mult  <= {16'd0, cfg_lr};
        out_shift <= {1'b0, cfg_shift};
      end
    end
  end

  wire unused_rate = &{1'b0, rate[15:0]};

endmodule
