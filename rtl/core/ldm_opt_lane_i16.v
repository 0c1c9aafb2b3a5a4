// LQ update lane: scaled gradient, stochastic rounding and saturating subtract for one element.
module ldm_opt_lane_i16 (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire        in_last,    // carried to out_last
    input wire [31:0] in_grad,
    input wire [15:0] in_weight,
    input wire [15:0] in_mult,    // M
    input wire [ 6:0] in_shift,   // T
    input wire [15:0] in_random,  // r16 of this element

    output reg        out_valid,
    output reg        out_last,
    output reg [15:0] out_weight
);

  localparam integer PROD_W = 48;
  localparam integer WIDE_W = PROD_W + 16;

  // STAGES 1 AND 2, PARTIAL PRODUCTS
  reg         s1_valid;
  reg         s2_valid;
  reg         s1_last;
  reg         s2_last;
  reg  [15:0] s1_weight;
  reg  [15:0] s2_weight;
  reg  [ 6:0] s1_shift;
  reg  [ 6:0] s2_shift;
  reg  [15:0] s1_random;
  reg  [15:0] s2_random;

  wire [31:0] prod_lo;
  wire [31:0] prod_hi;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_prod_lo (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(s1_valid),
      .a     (in_grad[15:0]),
      .b     (in_mult),
      .p     (prod_lo)
  );

  ldm_mul16 #(
      .A_SIGNED(1),
      .B_SIGNED(0)
  ) u_prod_hi (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(s1_valid),
      .a     (in_grad[31:16]),
      .b     (in_mult),
      .p     (prod_hi)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_last   <= in_last;
      s1_weight <= in_weight;
      s1_shift  <= in_shift;
      s1_random <= in_random;
    end
    if (s1_valid) begin
      s2_last   <= s1_last;
      s2_weight <= s1_weight;
      s2_shift  <= s1_shift;
      s2_random <= s1_random;
    end
  end

  // STAGE 3, PRODUCT
  reg              s3_valid;
  reg              s3_last;
  reg [      15:0] s3_weight;
  reg [       6:0] s3_shift;
  reg [      15:0] s3_random;
  reg [PROD_W-1:0] s3_prod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_last   <= s2_last;
      s3_weight <= s2_weight;
      s3_shift  <= s2_shift;
      s3_random <= s2_random;
      s3_prod   <= {prod_hi, 16'd0} + {16'd0, prod_lo};
    end
  end

  // STAGE 4, SHIFT AND ROUNDING DECISION
  // The product is extended by 16 zero bits before the shift, so the low 16
  // bits of the result are the top of the discarded fraction.
  localparam integer NEAR_W = 17;

  wire signed [WIDE_W-1:0] wide = {s3_prod, 16'd0};
  wire [5:0] shift_clamped = s3_shift[6] ? 6'd63 : s3_shift[5:0];
  wire signed [WIDE_W-1:0] shifted = wide >>> shift_clamped;
  wire [PROD_W-1:0] quot = shifted[WIDE_W-1:16];
  wire [15:0] frac = shifted[15:0];

  // Only the low 17 bits of the quotient reach the subtract. A quotient outside
  // the signed 17-bit range saturates the result whatever the weight or rounding.
  wire quot_above = !quot[PROD_W-1] && (quot[PROD_W-2:NEAR_W-1] != {(PROD_W - NEAR_W) {1'b0}});
  wire quot_below = quot[PROD_W-1] && (quot[PROD_W-2:NEAR_W-1] != {(PROD_W - NEAR_W) {1'b1}});

  reg s4_valid;
  reg s4_last;
  reg [15:0] s4_weight;
  reg [NEAR_W-1:0] s4_quot;
  reg s4_round_up;
  reg s4_sat_high;  // quotient below -2^16
  reg s4_sat_low;  // quotient above 2^16 - 1

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      s4_last     <= s3_last;
      s4_weight   <= s3_weight;
      s4_quot     <= quot[NEAR_W-1:0];
      s4_round_up <= frac > s3_random;
      s4_sat_high <= quot_below;
      s4_sat_low  <= quot_above;
    end
  end

  // STAGE 5, ROUND AND SUBTRACT
  localparam integer DIFF_W = NEAR_W + 2;

  // The rounding bit enters as the carry of weight + ~quot, so there is one
  // adder between the registers.
  wire [DIFF_W-1:0] weight_wide = {{(DIFF_W - 16) {s4_weight[15]}}, s4_weight};
  wire [DIFF_W-1:0] quot_inv = ~{{(DIFF_W - NEAR_W) {s4_quot[NEAR_W-1]}}, s4_quot};
  wire [DIFF_W-1:0] diff = weight_wide + quot_inv + {{(DIFF_W - 1) {1'b0}}, !s4_round_up};
  wire diff_high = !diff[DIFF_W-1] && (diff[DIFF_W-2:15] != {(DIFF_W - 16) {1'b0}});
  wire diff_low = diff[DIFF_W-1] && (diff[DIFF_W-2:15] != {(DIFF_W - 16) {1'b1}});
  wire over = s4_sat_high || (!s4_sat_low && diff_high);
  wire under = s4_sat_low || diff_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s4_valid;
  end

  always @(posedge clk) begin
    if (s4_valid) begin
      out_last <= s4_last;
      if (over) out_weight <= 16'h7FFF;
      else if (under) out_weight <= 16'h8000;
      else out_weight <= diff[15:0];
    end
  end

endmodule
