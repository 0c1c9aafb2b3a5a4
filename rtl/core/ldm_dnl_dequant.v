// Downlink entry value to g, the operand of the merge, in four stages.
module ldm_dnl_dequant #(
    parameter integer ELEM_FMT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire        in_valid,
    input wire [20:0] in_index,
    input wire [15:0] in_value,  // int8 in [7:0], or the raw 16-bit value
    input wire        in_raw,
    input wire [15:0] in_scale,  // FP16 bits

    output wire        out_valid,
    output wire [20:0] out_index,
    output wire [31:0] out_value,
    output wire [ 2:0] occupancy
);

  `include "ldm_defs.vh"

  localparam integer PROD_W = 19;  // |v| * M, at most 128 * 2047
  localparam [4:0] EXP_BIAS = 5'd25;  // E = exponent field - 25

  // STAGE A: SIGN, MAGNITUDE AND SCALE FIELDS
  reg         a_valid;
  reg  [20:0] a_index;
  reg         a_raw;
  reg  [15:0] a_value;
  reg  [ 7:0] a_mag;
  reg         a_neg;
  reg  [10:0] a_mant;
  reg  [ 4:0] a_exp;  // exponent field, 1 for subnormal scales

  wire [ 7:0] v_int = in_value[7:0];
  wire [ 4:0] s_field = in_scale[14:10];
  wire        s_normal = (s_field != 5'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= in_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      a_index <= in_index;
      a_raw   <= in_raw;
      a_value <= in_value;
      a_mag   <= v_int[7] ? (8'd0 - v_int) : v_int;
      a_neg   <= v_int[7] ^ in_scale[15];
      a_mant  <= {s_normal, in_scale[9:0]};
      a_exp   <= s_normal ? s_field : 5'd1;
    end
  end

  // STAGE B: PRODUCT
  reg              b_valid;
  reg [      20:0] b_index;
  reg              b_raw;
  reg [      15:0] b_value;
  reg [PROD_W-1:0] b_prod;
  reg              b_neg;
  reg [       4:0] b_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      b_index <= a_index;
      b_raw   <= a_raw;
      b_value <= a_value;
      b_prod  <= {11'd0, a_mag} * {8'd0, a_mant};
      b_neg   <= a_neg;
      b_exp   <= a_exp;
    end
  end

  // STAGES C AND D, PER FORMAT
  reg        c_valid;
  reg        d_valid;
  reg [20:0] c_index;
  reg [20:0] d_index;
  reg        c_raw;
  reg [15:0] c_value;
  reg        c_neg;
  reg [31:0] d_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      c_valid <= b_valid && !flush;
      d_valid <= c_valid && !flush;
    end
  end

  always @(posedge clk) begin
    if (b_valid) begin
      c_index <= b_index;
      c_raw   <= b_raw;
      c_value <= b_value;
      c_neg   <= b_neg;
    end
    if (c_valid) d_index <= c_index;
  end

  generate
    if (ELEM_FMT == LDM_FMT_INT16) begin : g_lq
      // SHIFT BY E
      // A right shift keeps the guard bit and the sticky OR of the bits below
      // it for the rounding, and a left shift of at most five is exact.
      localparam integer WIDE_W = PROD_W + 24;
      localparam integer MAG_W = 24;

      reg  [ MAG_W-1:0] c_mag;
      reg               c_guard;
      reg               c_sticky;

      wire              left = (b_exp >= EXP_BIAS);
      wire [       4:0] left_by = b_exp - EXP_BIAS;
      wire [       4:0] right_by = EXP_BIAS - b_exp;
      wire [WIDE_W-1:0] wide = {b_prod, 24'd0} >> right_by;
      wire [ MAG_W-1:0] grown = {5'd0, b_prod} << left_by;

      always @(posedge clk) begin
        if (b_valid) begin
          c_mag    <= left ? grown : {5'd0, wide[WIDE_W-1:24]};
          c_guard  <= !left && wide[23];
          c_sticky <= !left && (wide[22:0] != 23'd0);
        end
      end

      // ROUND HALF EVEN AND SIGN
      wire             round_up = c_guard && (c_sticky || c_mag[0]);
      wire [MAG_W-1:0] rounded = c_mag + {{(MAG_W - 1) {1'b0}}, round_up};
      wire [     31:0] wide_mag = {8'd0, rounded};

      always @(posedge clk) begin
        if (c_valid) begin
          if (c_raw) d_value <= {{16{c_value[15]}}, c_value};
          else d_value <= c_neg ? (32'd0 - wide_mag) : wide_mag;
        end
      end
    end else begin : g_lb
      // NORMALIZE
      // The product has at most 18 significant bits, and every nonzero
      // product times 2^E lies in the normal range of binary32.
      reg     [17:0] c_frac;  // below the leading one
      reg     [ 7:0] c_biased;
      reg            c_zero;
      reg     [ 4:0] lead;
      integer        bit_index;

      always @(*) begin
        lead = 5'd0;
        for (bit_index = 0; bit_index < PROD_W; bit_index = bit_index + 1) begin
          if (b_prod[bit_index]) lead = bit_index[4:0];
        end
      end

      wire [4:0] norm_by = 5'd18 - lead;

      always @(posedge clk) begin
        if (b_valid) begin
          c_frac   <= b_prod[17:0] << norm_by;
          c_biased <= {3'd0, b_exp} + {3'd0, lead} + 8'd102;  // E + lead + 127
          c_zero   <= (b_prod == {PROD_W{1'b0}});
        end
      end

      // ASSEMBLE
      always @(posedge clk) begin
        if (c_valid) begin
          if (c_raw) d_value <= {c_value, 16'd0};
          else if (c_zero) d_value <= {c_neg, 31'd0};
          else d_value <= {c_neg, c_biased, c_frac, 5'd0};
        end
      end
    end
  endgenerate

  assign out_valid = d_valid;
  assign out_index = d_index;
  assign out_value = d_value;
  assign occupancy = {2'd0, a_valid} + {2'd0, b_valid} + {2'd0, c_valid} + {2'd0, d_valid};

endmodule
