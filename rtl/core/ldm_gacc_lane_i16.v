// One LQ accumulator lane: gradient expansion and saturating read-modify-write of its slot banks.
module ldm_gacc_lane_i16 #(
    parameter integer NBANK = 4,  // slot buffer banks of this lane
    parameter integer BANKW = 2,
    parameter integer ADDRW = 10
) (
    input wire clk,
    input wire rst_n,

    // STAGE 0
    input wire             in_valid,    // the lane takes part in this group
    input wire             in_readout,  // read-out, else contribution
    input wire             in_first,    // write instead of add
    input wire [      1:0] in_mode,
    input wire [     31:0] in_g,
    input wire [     15:0] in_operand,  // weight or reciprocal
    input wire [BANKW-1:0] in_bank,
    input wire [ADDRW-1:0] in_addr,

    // STAGE 6
    output wire [31:0] out_data,  // slot word of a read-out

    output wire ram_sel
);

  // EXPANSION MODES
  localparam [1:0] MODE_PASS = 2'd0;  // sum, and mean of one lookup
  localparam [1:0] MODE_HALF = 2'd1;  // mean of two lookups
  localparam [1:0] MODE_MEAN = 2'd2;
  localparam [1:0] MODE_WSUM = 2'd3;

  localparam [31:0] SAT_MAX = 32'h7FFF_FFFF;
  localparam [31:0] SAT_MIN = 32'h8000_0000;

  // STAGE CONTROL
  reg             valid_s1;
  reg             valid_s2;
  reg             valid_s3;
  reg             valid_s4;
  reg             valid_s5;
  reg             valid_s6;
  reg             readout_s1;
  reg             readout_s2;
  reg             readout_s3;
  reg             readout_s4;
  reg             readout_s5;
  reg             readout_s6;
  reg             first_s1;
  reg             first_s2;
  reg [      1:0] mode_s1;
  reg [      1:0] mode_s2;
  reg [      1:0] mode_s3;
  reg [BANKW-1:0] bank_s1;
  reg [BANKW-1:0] bank_s2;
  reg [BANKW-1:0] bank_s3;
  reg [BANKW-1:0] bank_s4;
  reg [BANKW-1:0] bank_s5;
  reg [BANKW-1:0] bank_s6;
  reg [ADDRW-1:0] addr_s1;
  reg [ADDRW-1:0] addr_s2;
  reg [ADDRW-1:0] addr_s3;
  reg [ADDRW-1:0] addr_s4;
  reg [ADDRW-1:0] addr_s5;
  reg [ADDRW-1:0] addr_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      readout_s1 <= in_readout;
      first_s1   <= in_first;
      mode_s1    <= in_mode;
      bank_s1    <= in_bank;
      addr_s1    <= in_addr;
    end
    if (valid_s1) begin
      readout_s2 <= readout_s1;
      first_s2   <= first_s1;
      mode_s2    <= mode_s1;
      bank_s2    <= bank_s1;
      addr_s2    <= addr_s1;
    end
    if (valid_s2) begin
      readout_s3 <= readout_s2;
      mode_s3    <= mode_s2;
      bank_s3    <= bank_s2;
      addr_s3    <= addr_s2;
    end
    if (valid_s3) begin
      readout_s4 <= readout_s3;
      bank_s4    <= bank_s3;
      addr_s4    <= addr_s3;
    end
    if (valid_s4) begin
      readout_s5 <= readout_s4;
      bank_s5    <= bank_s4;
      addr_s5    <= addr_s4;
    end
    if (valid_s5) begin
      readout_s6 <= readout_s5;
      bank_s6    <= bank_s5;
      addr_s6    <= addr_s5;
    end
  end

  // PRODUCT
  // The 32 x 16 product is two 16 x 16 pieces and one adder level. Operands
  // load only for a contribution that multiplies, so an idle lane is still.
  wire        contrib = in_valid && !in_readout;
  wire        multiply = contrib && ((in_mode == MODE_MEAN) || (in_mode == MODE_WSUM));
  reg         multiply_s1;
  wire [31:0] product_low_s2;
  wire [31:0] product_high_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_s1 <= 1'b0;
    end else begin
      multiply_s1 <= multiply;
    end
  end

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(1)
  ) u_mul_low (
      .clk   (clk),
      .in_en (multiply),
      .mid_en(multiply_s1),
      .a     (in_g[15:0]),
      .b     (in_operand),
      .p     (product_low_s2)
  );

  ldm_mul16 #(
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul_high (
      .clk   (clk),
      .in_en (multiply),
      .mid_en(multiply_s1),
      .a     (in_g[31:16]),
      .b     (in_operand),
      .p     (product_high_s2)
  );

  reg [31:0] g_s1;
  reg [31:0] g_s2;
  reg [31:0] g_s3;
  reg [47:0] product_s3;

  always @(posedge clk) begin
    if (contrib) g_s1 <= in_g;
    if (valid_s1 && !readout_s1) g_s2 <= g_s1;
    if (valid_s2 && !readout_s2) begin
      g_s3       <= g_s2;
      product_s3 <= {product_high_s2, 16'd0} + {{16{product_low_s2[31]}}, product_low_s2};
    end
  end

  // CONTRIBUTION
  // Each mode rounds by adding half of the dropped weight, and the bits below
  // the shift are not needed.
  wire [31:0] half_s3 = {g_s3[31], g_s3[31:1]} + {31'd0, g_s3[0]};
  wire [47:0] round_s3 = product_s3 + ((mode_s3 == MODE_MEAN) ? 48'd32768 : 48'd8192);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] rounded_s3 = round_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [33:0] wsum_s3 = rounded_s3[47:14];
  wire        wsum_high_s3 = !wsum_s3[33] && (wsum_s3[32:31] != 2'b00);
  wire        wsum_low_s3 = wsum_s3[33] && (wsum_s3[32:31] != 2'b11);
  reg  [31:0] contrib_s3;
  reg  [31:0] contrib_s4;

  always @(*) begin
    case (mode_s3)
      MODE_PASS: contrib_s3 = g_s3;
      MODE_HALF: contrib_s3 = half_s3;
      MODE_MEAN: contrib_s3 = rounded_s3[47:16];
      MODE_WSUM: contrib_s3 = wsum_high_s3 ? SAT_MAX : wsum_low_s3 ? SAT_MIN : wsum_s3[31:0];
      default:   contrib_s3 = g_s3;
    endcase
  end

  always @(posedge clk) begin
    if (valid_s3 && !readout_s3) contrib_s4 <= contrib_s3;
  end

  // SLOT BANKS
  // Stage 2 reads, stage 4 adds on the registered bank output, stage 5
  // saturates and stage 6 writes. A first contribution reads nothing.
  wire [NBANK*32-1:0] bank_data;
  wire [   NBANK-1:0] bank_sel;
  wire [   NBANK-1:0] bank_read_s2;
  reg  [   NBANK-1:0] bank_read_s3;
  reg  [   NBANK-1:0] bank_read_s4;
  reg  [        32:0] sum_s5;
  reg  [        31:0] result_s6;
  wire                read_s2 = valid_s2 && (readout_s2 || !first_s2);
  wire                write_s6 = valid_s6 && !readout_s6;

  genvar bank;
  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_bank
      assign bank_read_s2[bank] = read_s2 && (bank_s2 == bank);

      ldm_ram_2p #(
          .DEPTH(1 << ADDRW),
          .WIDTH(32)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_s6 && (bank_s6 == bank)),
          .wr_addr(addr_s6),
          .wr_data(result_s6),
          .rd_en  (bank_read_s2[bank]),
          .rd_addr(addr_s2),
          .rd_data(bank_data[bank*32+:32]),
          .sel    (bank_sel[bank])
      );
    end
  endgenerate

  // The bank read enables travel with the read, so stage 4 picks the slot
  // word by an AND-OR of one-hot enables. No enable is set for a first
  // contribution, which then adds to zero.
  always @(posedge clk) begin
    if (valid_s2) bank_read_s3 <= bank_read_s2;
    if (valid_s3) bank_read_s4 <= bank_read_s3;
  end

  reg     [31:0] slot_s4;
  integer        pick;

  always @(*) begin
    slot_s4 = 32'd0;
    for (pick = 0; pick < NBANK; pick = pick + 1) begin
      slot_s4 = slot_s4 | (bank_data[pick*32+:32] & {32{bank_read_s4[pick]}});
    end
  end

  // ADD AND SATURATE
  // A read-out adds zero, so every kind of operation leaves through the
  // saturation unchanged unless it overflows.
  wire [31:0] addend_s4 = readout_s4 ? 32'd0 : contrib_s4;
  wire        over_s5 = sum_s5[32] != sum_s5[31];

  always @(posedge clk) begin
    if (valid_s4) sum_s5 <= {slot_s4[31], slot_s4} + {addend_s4[31], addend_s4};
    if (valid_s5) result_s6 <= over_s5 ? (sum_s5[32] ? SAT_MIN : SAT_MAX) : sum_s5[31:0];
  end

  assign out_data = result_s6;
  assign ram_sel  = |bank_sel;

endmodule
