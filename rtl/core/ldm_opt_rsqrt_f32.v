// Binary32 inverse square root around the shared table seed and Newton step.
module ldm_opt_rsqrt_f32 #(
    parameter integer TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             in_valid,
    input wire [     31:0] in_v,
    input wire [TAG_W-1:0] in_tag,

    output reg              out_valid,
    output reg  [     31:0] out_r,
    output wire [TAG_W-1:0] out_tag
);

  `include "ldm_fp32.vh"

  localparam integer FRAC_W = LDM_FP32_FRAC_W;
  localparam integer SIG_W = LDM_FP32_SIG_W;
  localparam integer SEXP_W = 10;  // signed biased exponent, -22 to 254
  localparam integer LZ_W = 5;
  localparam [1:0] KIND_FINITE = 2'd0;
  localparam [1:0] KIND_NAN = 2'd1;  // NaN or negative
  localparam [1:0] KIND_ZERO = 2'd2;  // result +inf
  localparam [1:0] KIND_INF = 2'd3;  // result +0
  localparam [15:0] MQ_ONE = 16'h4000;  // keeps the seed index in range for specials
  localparam [SEXP_W-1:0] EXP_SUM = 10'd379;  // 2 * 126 + 127
  localparam integer RS_TAG_W = TAG_W + 2 + LDM_FP32_EXP_W;

  // STAGE 1, CLASSIFY
  wire sign = in_v[31];
  wire [LDM_FP32_EXP_W-1:0] exp_field = in_v[30:23];
  wire [FRAC_W-1:0] frac = in_v[22:0];
  wire exp_max = &exp_field;
  wire exp_zero = !(|exp_field);
  wire frac_zero = !(|frac);
  wire is_nan = exp_max && !frac_zero;
  wire is_zero = exp_zero && frac_zero;
  wire is_inf = exp_max && frac_zero;

  reg [1:0] kind;

  always @* begin
    if (is_nan || (sign && !is_zero)) kind = KIND_NAN;
    else if (is_zero) kind = KIND_ZERO;
    else if (is_inf) kind = KIND_INF;
    else kind = KIND_FINITE;
  end

  // STAGE 1, NORMALIZE SUBNORMALS
  reg [LZ_W-1:0] lead_zeros;
  integer bit_index;

  always @* begin
    lead_zeros = FRAC_W[LZ_W-1:0];
    for (bit_index = 0; bit_index < FRAC_W; bit_index = bit_index + 1) begin
      if (frac[bit_index]) lead_zeros = FRAC_W[LZ_W-1:0] - 5'd1 - bit_index[LZ_W-1:0];
    end
  end

  wire [SIG_W-1:0] sig_sub = {1'b0, frac} << (lead_zeros + 5'd1);
  wire [SIG_W-1:0] sig = exp_zero ? sig_sub : {1'b1, frac};

  // With its leading one taken as the hidden bit, a subnormal has the biased
  // exponent -lead_zeros, so E is this minus the bias in both cases.
  wire [SEXP_W-1:0] exp_biased = exp_zero ? -{{(SEXP_W - LZ_W) {1'b0}}, lead_zeros} :
      {{(SEXP_W - LDM_FP32_EXP_W) {1'b0}}, exp_field};

  // STAGE 1, EVEN EXPONENT
  // E is odd when the biased exponent is even. The mantissa is then doubled,
  // which takes one bit more of it into mq.
  wire exp_odd = !exp_biased[0];
  wire [15:0] mq = exp_odd ? sig[SIG_W-1:SIG_W-16] : {1'b0, sig[SIG_W-1:SIG_W-15]};
  wire [SEXP_W-1:0] base_twice = EXP_SUM + {{(SEXP_W - 1) {1'b0}}, exp_odd} - exp_biased;
  wire unused_base = &{1'b0, base_twice[SEXP_W-1], base_twice[0], sig[7:0]};

  reg s1_valid;
  reg [RS_TAG_W-1:0] s1_tag;
  reg [15:0] s1_mq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_tag <= {in_tag, kind, base_twice[LDM_FP32_EXP_W:1]};
      s1_mq  <= (kind == KIND_FINITE) ? mq : MQ_ONE;
    end
  end

  // SEED AND NEWTON STEP
  wire                rs_valid;
  wire [        15:0] rs_y1;
  wire [RS_TAG_W-1:0] rs_tag;

  ldm_opt_rsqrt #(
      .TAG_W(RS_TAG_W)
  ) u_newton (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_valid),
      .in_mq    (s1_mq),
      .in_tag   (s1_tag),
      .out_valid(rs_valid),
      .out_y1   (rs_y1),
      .out_tag  (rs_tag)
  );

  // PACK
  // y1 lies between 2^15 - 16 and 2^16, so at most one shift normalizes it.
  wire [LDM_FP32_EXP_W-1:0] rs_base = rs_tag[LDM_FP32_EXP_W-1:0];
  wire [1:0] rs_kind = rs_tag[LDM_FP32_EXP_W+:2];
  wire [LDM_FP32_EXP_W-1:0] pack_exp = rs_y1[15] ? rs_base : rs_base - 8'd1;
  wire [FRAC_W-1:0] pack_frac = rs_y1[15] ? {rs_y1[14:0], 8'd0} : {rs_y1[13:0], 9'd0};
  reg [TAG_W-1:0] pack_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= rs_valid;
  end

  always @(posedge clk) begin
    if (rs_valid) begin
      pack_tag <= rs_tag[RS_TAG_W-1-:TAG_W];
      case (rs_kind)
        KIND_NAN:  out_r <= LDM_FP32_QNAN;
        KIND_ZERO: out_r <= {1'b0, 8'hFF, 23'd0};
        KIND_INF:  out_r <= 32'd0;
        default:   out_r <= {1'b0, pack_exp, pack_frac};
      endcase
    end
  end

  assign out_tag = pack_tag;

endmodule
