// Three-stage binary32 adder and subtractor, round to nearest even.
module ldm_fp32_add (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [31:0] in_a,
    input wire [31:0] in_b,
    input wire        in_sub,    // compute in_a - in_b

    output reg        out_valid,
    output reg [31:0] out_result
);

  `include "ldm_fp32.vh"

  localparam integer EXP_W = LDM_FP32_EXP_W;
  localparam integer FRAC_W = LDM_FP32_FRAC_W;
  localparam integer SIG_W = LDM_FP32_SIG_W;
  localparam integer EXT_W = SIG_W + 3;  // significand, guard, round and sticky
  localparam integer SUM_W = EXT_W + 1;
  localparam integer SHIFT_W = 5;
  localparam [SHIFT_W-1:0] ALIGN_MAX = EXT_W[SHIFT_W-1:0];
  localparam [EXT_W-1:0] ALL_ONES = {EXT_W{1'b1}};

  // VALID PIPELINE
  reg valid_s1;
  reg valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      out_valid <= valid_s2;
    end
  end

  // STAGE 1, UNPACK
  wire a_sign = in_a[31];
  wire b_sign = in_b[31] ^ in_sub;
  wire [EXP_W-1:0] a_exp = in_a[30:23];
  wire [EXP_W-1:0] b_exp = in_b[30:23];
  wire [FRAC_W-1:0] a_frac = in_a[22:0];
  wire [FRAC_W-1:0] b_frac = in_b[22:0];
  wire a_normal = |a_exp;
  wire b_normal = |b_exp;
  wire a_inf = (&a_exp) && !(|a_frac);
  wire b_inf = (&b_exp) && !(|b_frac);
  wire a_nan = (&a_exp) && (|a_frac);
  wire b_nan = (&b_exp) && (|b_frac);

  // Subnormals take the exponent of the smallest normal with no hidden bit
  wire [EXP_W-1:0] a_exp_eff = a_normal ? a_exp : 8'd1;
  wire [EXP_W-1:0] b_exp_eff = b_normal ? b_exp : 8'd1;
  wire [SIG_W-1:0] a_sig = {a_normal, a_frac};
  wire [SIG_W-1:0] b_sig = {b_normal, b_frac};

  // STAGE 1, SWAP
  // Operands are ordered by exponent alone, so the full magnitude compare
  // stays off the alignment shifter. With equal exponents the big operand can
  // have the smaller significand, and stage 2 then subtracts the other way.
  wire a_larger = in_a[30:0] >= in_b[30:0];
  wire a_exp_larger = a_exp_eff >= b_exp_eff;
  wire reverse = a_exp_larger && !a_larger;
  wire big_sign = a_larger ? a_sign : b_sign;
  wire [EXP_W-1:0] big_exp = a_exp_larger ? a_exp_eff : b_exp_eff;
  wire [EXP_W-1:0] small_exp = a_exp_larger ? b_exp_eff : a_exp_eff;
  wire [SIG_W-1:0] big_sig = a_exp_larger ? a_sig : b_sig;
  wire [SIG_W-1:0] small_sig = a_exp_larger ? b_sig : a_sig;

  // STAGE 1, ALIGN
  wire [EXP_W-1:0] exp_diff = big_exp - small_exp;
  wire [SHIFT_W-1:0] align = (exp_diff >= {{(EXP_W - SHIFT_W) {1'b0}}, ALIGN_MAX}) ?
      ALIGN_MAX : exp_diff[SHIFT_W-1:0];
  wire [EXT_W-1:0] small_ext = {small_sig, 3'b000};
  wire [EXT_W-1:0] small_shifted = small_ext >> align;
  wire small_sticky = |(small_ext & ~(ALL_ONES << align));

  // STAGE 1, SPECIAL OPERANDS
  // An infinite result always takes the sign of the larger magnitude.
  wire special_nan = a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
  wire special_inf = a_inf || b_inf;

  reg big_sign_s1;
  reg reverse_s1;
  reg zero_sign_s1;
  reg subtract_s1;
  reg nan_s1;
  reg inf_s1;
  reg [EXP_W-1:0] exp_s1;
  reg [EXT_W-1:0] big_s1;
  reg [EXT_W-1:0] small_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      big_sign_s1  <= big_sign;
      reverse_s1   <= reverse;
      zero_sign_s1 <= a_sign && b_sign;
      subtract_s1  <= a_sign != b_sign;
      nan_s1       <= special_nan;
      inf_s1       <= special_inf;
      exp_s1       <= big_exp;
      big_s1       <= {big_sig, 3'b000};
      small_s1     <= {small_shifted[EXT_W-1:1], small_shifted[0] | small_sticky};
    end
  end

  // STAGE 2, ADD
  // The reverse difference only comes with equal exponents, where nothing was
  // shifted out, so it is exact.
  wire [SUM_W-1:0] minuend = reverse_s1 ? {1'b0, small_s1} : {1'b0, big_s1};
  wire [SUM_W-1:0] subtrahend = reverse_s1 ? {1'b0, big_s1} : {1'b0, small_s1};
  wire [SUM_W-1:0] sum = subtract_s1 ? minuend - subtrahend : {1'b0, big_s1} + {1'b0, small_s1};
  wire sum_zero = !(|sum);

  // STAGE 2, LEADING ZEROS
  reg [SHIFT_W-1:0] lead_zeros;
  integer bit_index;

  always @(*) begin
    lead_zeros = ALIGN_MAX;
    for (bit_index = 0; bit_index < EXT_W; bit_index = bit_index + 1) begin
      if (sum[bit_index]) lead_zeros = ALIGN_MAX - 5'd1 - bit_index[SHIFT_W-1:0];
    end
  end

  // The left shift stops at the smallest normal exponent, which leaves a
  // subnormal result in place.
  wire [EXP_W-1:0] shift_limit = exp_s1 - 8'd1;
  wire [SHIFT_W-1:0] norm_shift = ({3'b000, lead_zeros} > shift_limit) ?
      shift_limit[SHIFT_W-1:0] : lead_zeros;

  reg result_sign_s2;
  reg nan_s2;
  reg inf_s2;
  reg [EXP_W-1:0] exp_s2;
  reg [SHIFT_W-1:0] shift_s2;
  reg [SUM_W-1:0] sum_s2;

  always @(posedge clk) begin
    if (valid_s1) begin
      result_sign_s2 <= sum_zero ? zero_sign_s1 : big_sign_s1;
      nan_s2         <= nan_s1;
      inf_s2         <= inf_s1;
      exp_s2         <= exp_s1;
      shift_s2       <= norm_shift;
      sum_s2         <= sum;
    end
  end

  // STAGE 3, NORMALIZE
  wire carry = sum_s2[SUM_W-1];
  wire [EXT_W-1:0] sum_left = sum_s2[EXT_W-1:0] << shift_s2;
  wire [EXT_W-1:0] norm = carry ? {sum_s2[SUM_W-1:2], sum_s2[1] | sum_s2[0]} : sum_left;
  wire [EXP_W-1:0] exp_up = exp_s2 + 8'd1;
  wire [EXP_W-1:0] exp_down = exp_s2 - {3'b000, shift_s2};
  wire [EXP_W-1:0] exp_norm = carry ? exp_up : (norm[EXT_W-1] ? exp_down : 8'd0);
  wire overflow = carry && (&exp_up);

  // STAGE 3, ROUND AND PACK
  // A carry out of the fraction moves into the exponent, which turns the
  // largest subnormal into the smallest normal and the largest finite into
  // infinity.
  wire round_up = norm[2] && (norm[3] || norm[1] || norm[0]);
  wire [30:0] magnitude = {exp_norm, norm[EXT_W-2:3]} + {30'd0, round_up};

  always @(posedge clk) begin
    if (valid_s2) begin
      if (nan_s2) begin
        out_result <= LDM_FP32_QNAN;
      end else if (inf_s2 || overflow) begin
        out_result <= {result_sign_s2, 8'hFF, 23'd0};
      end else begin
        out_result <= {result_sign_s2, magnitude};
      end
    end
  end

endmodule
