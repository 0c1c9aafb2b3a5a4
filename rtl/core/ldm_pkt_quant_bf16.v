// Packet scale and value quantization for binary32 accumulators (LB).
module ldm_pkt_quant_bf16 (
    input wire clk,
    input wire rst_n,

    // SCALE OF A PACKET
    // A key has bit 31 clear.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] kmax,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [ 5:0] scale_exp,  // two's complement, -24 .. 15
    output reg  [15:0] scale_bits,

    // VALUE PIPELINE, FOUR STAGES
    input  wire        in_valid,
    input  wire [31:0] in_acc,
    input  wire [ 5:0] in_exp,
    input  wire        in_raw,
    output reg  [15:0] out_value,  // int8 sign-extended, or bfloat16
    output wire [31:0] out_resid
);

  `include "ldm_fp32.vh"

  localparam integer ADD_LAT = LDM_FP32_ADD_LAT;
  localparam signed [9:0] EXP_MIN = -10'sd24;
  localparam signed [9:0] EXP_MAX = 10'sd15;
  localparam [22:0] FRAC_127 = 23'h7E_0000;  // 127 = 1.984375 * 2^6
  localparam signed [9:0] SHIFT_BIAS = 10'sd150;  // 127 + 23
  localparam [4:0] SHIFT_CLAMP = 5'd17;  // a shorter shift leaves 8 or more integer bits
  localparam [4:0] SHIFT_ZERO = 5'd25;  // a longer shift leaves less than a half
  localparam [6:0] INT8_MAX = 7'd127;

  integer i;

  // SCALE EXPONENT
  // x0 = E - 6, or E - 5 when the fraction exceeds that of 127, clamped to
  // -24 .. 15. A subnormal kmax takes the lower limit and +inf the upper.
  wire [7:0] kmax_exp = kmax[30:23];
  wire signed [9:0] exp_raw = $signed(
      {2'b00, kmax_exp}
  ) - 10'sd133 + $signed(
      {9'd0, kmax[22:0] > FRAC_127}
  );

  always @(*) begin
    if (kmax_exp == 8'd0) scale_exp = EXP_MIN[5:0];
    else if (&kmax_exp) scale_exp = EXP_MAX[5:0];
    else if (exp_raw < EXP_MIN) scale_exp = EXP_MIN[5:0];
    else if (exp_raw > EXP_MAX) scale_exp = EXP_MAX[5:0];
    else scale_exp = exp_raw[5:0];

    // FP16 bits of 2^x, subnormal below -14
    if ($signed(scale_exp) >= -6'sd14) scale_bits = {1'b0, scale_exp[4:0] + 5'd15, 10'd0};
    else scale_bits = 16'd1 << (scale_exp + 6'd24);
  end

  // STAGE 1, INT8 VALUE AND THE VALUE SENT
  // |acc| / 2^x is the significand shifted right by 150 + x - e. Shifts below
  // 17 always clamp, and shifts above 25 always round to zero.
  wire acc_sign = in_acc[31];
  wire [7:0] acc_exp = in_acc[30:23];
  wire [23:0] acc_sig = {acc_exp != 8'd0, in_acc[22:0]};
  wire [7:0] acc_exp_eff = (acc_exp == 8'd0) ? 8'd1 : acc_exp;
  wire signed [9:0] shift_raw = SHIFT_BIAS + $signed(
      {{4{in_exp[5]}}, in_exp}
  ) - $signed(
      {2'b00, acc_exp_eff}
  );
  wire too_big = (&acc_exp) || (shift_raw < $signed({5'd0, SHIFT_CLAMP}));
  wire [4:0] shift = (shift_raw > $signed({5'd0, SHIFT_ZERO})) ? SHIFT_ZERO : shift_raw[4:0];
  wire [6:0] floor_value = acc_sig[23:17] >> (shift - SHIFT_CLAMP);
  wire [23:0] half_bit = 24'd1 << (shift - 5'd1);
  wire half = |(acc_sig & half_bit);
  wire sticky = |(acc_sig & (half_bit - 24'd1));
  wire round_up = half && (sticky || floor_value[0]);
  wire [7:0] rounded = {1'b0, floor_value} + {7'd0, round_up};
  wire [6:0] magnitude = (too_big || rounded[7]) ? INT8_MAX : rounded[6:0];

  // val * 2^x is exact: a 7-bit integer times a power of two at or above 2^-24
  reg [2:0] lead;
  reg [22:0] sent_frac;

  always @(*) begin
    lead = 3'd0;
    for (i = 0; i < 7; i = i + 1) begin
      if (magnitude[i]) lead = i[2:0];
    end
    sent_frac = {magnitude, 16'd0} << (3'd7 - lead);
  end

  wire [7:0] sent_exp = 8'd127 + {{2{in_exp[5]}}, in_exp} + {5'd0, lead};
  wire [31:0] sent_int8 = (magnitude == 7'd0) ? 32'd0 : {acc_sign, sent_exp, sent_frac};
  wire [7:0] int8_value = acc_sign ? 8'd0 - {1'b0, magnitude} : {1'b0, magnitude};

  reg valid_s1;
  reg raw_s1;
  reg [31:0] acc_s1;
  reg [31:0] sent_s1;
  reg [7:0] int8_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      raw_s1  <= in_raw;
      acc_s1  <= in_acc;
      sent_s1 <= sent_int8;
      int8_s1 <= int8_value;
    end
  end

  // RAW VALUE
  // The rounder's valid only repeats valid_s1 && raw_s1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        round_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] bf16_s1;

  ldm_bf16_round u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && in_raw),
      .in_value (in_acc),
      .out_valid(round_valid),
      .out_value(bf16_s1)
  );

  // RESIDUAL
  // The value delay below carries the same valid as the adder.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        resid_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] sent = raw_s1 ? {bf16_s1, 16'd0} : sent_s1;
  wire [15:0] value_s1 = raw_s1 ? bf16_s1 : {{8{int8_s1[7]}}, int8_s1};

  ldm_fp32_add u_resid (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_s1),
      .in_a      (acc_s1),
      .in_b      (sent),
      .in_sub    (1'b1),
      .out_valid (resid_valid),
      .out_result(out_resid)
  );

  // VALUE ALIGNED WITH THE RESIDUAL
  reg [ADD_LAT-2:0] value_valid;
  reg [       15:0] value_delay [0:ADD_LAT-2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) value_valid <= {(ADD_LAT - 1) {1'b0}};
    else value_valid <= {value_valid[ADD_LAT-3:0], valid_s1};
  end

  always @(posedge clk) begin
    if (valid_s1) value_delay[0] <= value_s1;
    for (i = 1; i < ADD_LAT - 1; i = i + 1) begin
      if (value_valid[i-1]) value_delay[i] <= value_delay[i-1];
    end
    if (value_valid[ADD_LAT-2]) out_value <= value_delay[ADD_LAT-2];
  end

endmodule
