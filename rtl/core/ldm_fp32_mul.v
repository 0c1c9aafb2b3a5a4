// Five-stage binary32 multiplier on 16 x 16 pieces, round to nearest even.
module ldm_fp32_mul (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [31:0] in_a,
    input wire [31:0] in_b,

    output reg        out_valid,
    output reg [31:0] out_result
);

  `include "ldm_fp32.vh"

  localparam integer EXP_W = LDM_FP32_EXP_W;
  localparam integer FRAC_W = LDM_FP32_FRAC_W;
  localparam integer SIG_W = LDM_FP32_SIG_W;
  localparam integer PROD_W = 2 * SIG_W;
  localparam integer LZ_W = 5;  // leading zeros of a significand, 0 to 24
  localparam integer SHIFT_W = 6;
  localparam integer SEXP_W = 10;  // signed exponent, -171 to 381
  localparam integer PIECE_W = 16;
  localparam [SEXP_W-1:0] BIAS = {2'b00, LDM_FP32_BIAS};
  localparam [SEXP_W-1:0] EXP_INF = 10'd255;
  localparam [SHIFT_W-1:0] RIGHT_MAX = 6'd63;
  localparam [PROD_W-1:0] ALL_ONES = {PROD_W{1'b1}};

  // VALID PIPELINE
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      valid_s4  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      valid_s3  <= valid_s2;
      valid_s4  <= valid_s3;
      out_valid <= valid_s4;
    end
  end

  // STAGE 1, UNPACK
  wire                 a_sign = in_a[31];
  wire                 b_sign = in_b[31];
  wire    [ EXP_W-1:0] a_exp = in_a[30:23];
  wire    [ EXP_W-1:0] b_exp = in_b[30:23];
  wire    [FRAC_W-1:0] a_frac = in_a[22:0];
  wire    [FRAC_W-1:0] b_frac = in_b[22:0];
  wire                 a_normal = |a_exp;
  wire                 b_normal = |b_exp;
  wire                 a_zero = !a_normal && !(|a_frac);
  wire                 b_zero = !b_normal && !(|b_frac);
  wire                 a_inf = (&a_exp) && !(|a_frac);
  wire                 b_inf = (&b_exp) && !(|b_frac);
  wire                 a_nan = (&a_exp) && (|a_frac);
  wire                 b_nan = (&b_exp) && (|b_frac);
  wire    [ EXP_W-1:0] a_exp_eff = a_normal ? a_exp : 8'd1;
  wire    [ EXP_W-1:0] b_exp_eff = b_normal ? b_exp : 8'd1;
  wire    [ SIG_W-1:0] a_sig = {a_normal, a_frac};
  wire    [ SIG_W-1:0] b_sig = {b_normal, b_frac};

  // STAGE 1, LEADING ZEROS OF SUBNORMAL SIGNIFICANDS
  reg     [  LZ_W-1:0] a_lead_zeros;
  reg     [  LZ_W-1:0] b_lead_zeros;
  integer              bit_index;

  always @(*) begin
    a_lead_zeros = SIG_W[LZ_W-1:0];
    b_lead_zeros = SIG_W[LZ_W-1:0];
    for (bit_index = 0; bit_index < SIG_W; bit_index = bit_index + 1) begin
      if (a_sig[bit_index]) a_lead_zeros = SIG_W[LZ_W-1:0] - 5'd1 - bit_index[LZ_W-1:0];
      if (b_sig[bit_index]) b_lead_zeros = SIG_W[LZ_W-1:0] - 5'd1 - bit_index[LZ_W-1:0];
    end
  end

  reg             sign_s1;
  reg             nan_s1;
  reg             inf_s1;
  reg             zero_s1;
  reg [EXP_W-1:0] a_exp_s1;
  reg [EXP_W-1:0] b_exp_s1;
  reg [ LZ_W-1:0] a_lead_zeros_s1;
  reg [ LZ_W-1:0] b_lead_zeros_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      sign_s1         <= a_sign ^ b_sign;
      nan_s1          <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
      inf_s1          <= a_inf || b_inf;
      zero_s1         <= a_zero || b_zero;
      a_exp_s1        <= a_exp_eff;
      b_exp_s1        <= b_exp_eff;
      a_lead_zeros_s1 <= a_lead_zeros;
      b_lead_zeros_s1 <= b_lead_zeros;
    end
  end

  // STAGES 1 AND 2, SIGNIFICAND PIECES
  // Each significand splits into a 16-bit low piece and an 8-bit high piece.
  wire [  PIECE_W-1:0] a_low = a_sig[PIECE_W-1:0];
  wire [  PIECE_W-1:0] a_high = {{(2 * PIECE_W - SIG_W) {1'b0}}, a_sig[SIG_W-1:PIECE_W]};
  wire [  PIECE_W-1:0] b_low = b_sig[PIECE_W-1:0];
  wire [  PIECE_W-1:0] b_high = {{(2 * PIECE_W - SIG_W) {1'b0}}, b_sig[SIG_W-1:PIECE_W]};
  wire [2*PIECE_W-1:0] prod_low_low_s2;
  wire [2*PIECE_W-1:0] prod_low_high_s2;
  wire [2*PIECE_W-1:0] prod_high_low_s2;
  wire [2*PIECE_W-1:0] prod_high_high_s2;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_mul_low_low (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(valid_s1),
      .a     (a_low),
      .b     (b_low),
      .p     (prod_low_low_s2)
  );

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_mul_low_high (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(valid_s1),
      .a     (a_low),
      .b     (b_high),
      .p     (prod_low_high_s2)
  );

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_mul_high_low (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(valid_s1),
      .a     (a_high),
      .b     (b_low),
      .p     (prod_high_low_s2)
  );

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_mul_high_high (
      .clk   (clk),
      .in_en (in_valid),
      .mid_en(valid_s1),
      .a     (a_high),
      .b     (b_high),
      .p     (prod_high_high_s2)
  );

  // STAGE 2, EXPONENT AND SHIFT
  // The product of the significands is below 2^48 and, after a left shift
  // by both leading-zero counts, at or above 2^46. exp_low is the biased
  // exponent if the shifted product stays below 2^47. When it is not
  // positive the result may be subnormal, and the shift lines the product
  // up with the smallest normal exponent instead, which can be a right shift.
  wire [SEXP_W-1:0] exp_sum = {2'b00, a_exp_s1} + {2'b00, b_exp_s1} - BIAS;
  wire [SHIFT_W-1:0] lead_zeros = {1'b0, a_lead_zeros_s1} + {1'b0, b_lead_zeros_s1};
  wire [SEXP_W-1:0] exp_low = exp_sum - {4'd0, lead_zeros};
  wire normal_frame = !exp_low[SEXP_W-1] && (|exp_low);
  wire [SEXP_W-1:0] right_amount = BIAS - {2'b00, a_exp_s1} - {2'b00, b_exp_s1};
  wire subnormal_right = exp_sum[SEXP_W-1];
  wire [SHIFT_W-1:0] left_shift = normal_frame ? lead_zeros :
      (subnormal_right ? 6'd0 : exp_sum[SHIFT_W-1:0]);
  wire [SHIFT_W-1:0] right_shift = (normal_frame || !subnormal_right) ? 6'd0 :
      ((|right_amount[SEXP_W-1:SHIFT_W]) ? RIGHT_MAX : right_amount[SHIFT_W-1:0]);

  reg sign_s2;
  reg nan_s2;
  reg inf_s2;
  reg zero_s2;
  reg normal_s2;
  reg [SEXP_W-1:0] exp_s2;
  reg [SHIFT_W-1:0] left_s2;
  reg [SHIFT_W-1:0] right_s2;

  always @(posedge clk) begin
    if (valid_s1) begin
      sign_s2   <= sign_s1;
      nan_s2    <= nan_s1;
      inf_s2    <= inf_s1;
      zero_s2   <= zero_s1;
      normal_s2 <= normal_frame;
      exp_s2    <= exp_low;
      left_s2   <= left_shift;
      right_s2  <= right_shift;
    end
  end

  // STAGE 3, ADDER LEVEL
  wire [PROD_W-1:0] product = {prod_high_high_s2[PIECE_W-1:0], prod_low_low_s2} +
      {8'd0, prod_low_high_s2[SIG_W-1:0], 16'd0} + {8'd0, prod_high_low_s2[SIG_W-1:0], 16'd0};

  reg sign_s3;
  reg nan_s3;
  reg inf_s3;
  reg zero_s3;
  reg normal_s3;
  reg [SEXP_W-1:0] exp_s3;
  reg [SHIFT_W-1:0] left_s3;
  reg [SHIFT_W-1:0] right_s3;
  reg [PROD_W-1:0] product_s3;

  always @(posedge clk) begin
    if (valid_s2) begin
      sign_s3    <= sign_s2;
      nan_s3     <= nan_s2;
      inf_s3     <= inf_s2;
      zero_s3    <= zero_s2;
      normal_s3  <= normal_s2;
      exp_s3     <= exp_s2;
      left_s3    <= left_s2;
      right_s3   <= right_s2;
      product_s3 <= product;
    end
  end

  // STAGE 4, NORMALIZE
  wire [PROD_W-1:0] product_left = product_s3 << left_s3;
  wire [PROD_W-1:0] product_right = product_s3 >> right_s3;
  wire right_sticky = |(product_s3 & ~(ALL_ONES << right_s3));
  wire [PROD_W-1:0] aligned = (|right_s3) ? product_right : product_left;
  wire top = aligned[PROD_W-1];
  wire [PROD_W-2:0] norm = (normal_s3 && !top) ? {aligned[PROD_W-3:0], 1'b0} : aligned[PROD_W-2:0];
  wire [SEXP_W-1:0] exp_high = exp_s3 + 10'd1;
  wire [SEXP_W-1:0] exp_norm = normal_s3 ? (top ? exp_high : exp_s3) : {9'd0, top};
  wire overflow = normal_s3 && (exp_norm >= EXP_INF);

  reg sign_s4;
  reg nan_s4;
  reg inf_s4;
  reg zero_s4;
  reg overflow_s4;
  reg sticky_s4;
  reg [EXP_W-1:0] exp_s4;
  reg [SIG_W-1:0] kept_s4;  // fraction and guard

  always @(posedge clk) begin
    if (valid_s3) begin
      sign_s4     <= sign_s3;
      nan_s4      <= nan_s3;
      inf_s4      <= inf_s3;
      zero_s4     <= zero_s3;
      overflow_s4 <= overflow;
      sticky_s4   <= (|norm[SIG_W-2:0]) || right_sticky;
      exp_s4      <= exp_norm[EXP_W-1:0];
      kept_s4     <= norm[PROD_W-2:SIG_W-1];
    end
  end

  // STAGE 5, ROUND AND PACK
  // A carry out of the fraction moves into the exponent, as in the adder.
  wire round_up = kept_s4[0] && (kept_s4[1] || sticky_s4);
  wire [30:0] magnitude = {exp_s4, kept_s4[SIG_W-1:1]} + {30'd0, round_up};

  always @(posedge clk) begin
    if (valid_s4) begin
      if (nan_s4) begin
        out_result <= LDM_FP32_QNAN;
      end else if (inf_s4 || overflow_s4) begin
        out_result <= {sign_s4, 8'hFF, 23'd0};
      end else if (zero_s4) begin
        out_result <= {sign_s4, 31'd0};
      end else begin
        out_result <= {sign_s4, magnitude};
      end
    end
  end

endmodule
