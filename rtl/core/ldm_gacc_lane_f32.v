// One LB accumulator lane: binary32 gradient expansion and read-modify-write of its slot banks.
module ldm_gacc_lane_f32 #(
    parameter integer NBANK = 2,  // slot buffer banks of this lane
    parameter integer BANKW = 1,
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
    input wire [     31:0] in_operand,  // RB[n] or wf, binary32
    input wire [BANKW-1:0] in_bank,
    input wire [ADDRW-1:0] in_addr,

    // STAGE 8
    output wire [31:0] out_data,  // slot word of a read-out

    output wire ram_sel
);

  `include "ldm_fp32.vh"

  // EXPANSION MODES
  localparam [1:0] MODE_PASS = 2'd0;  // sum

  // The slot word is read so that it leaves the macro output register in the
  // cycle the product does.
  localparam integer READ_STAGE = LDM_FP32_MUL_LAT - 2;
  localparam integer ADD_STAGE = LDM_FP32_MUL_LAT;
  localparam integer LAST = ADD_STAGE + LDM_FP32_ADD_LAT;

  // STAGE CONTROL
  reg     [   LAST:1] valid;
  reg     [   LAST:1] readout;
  reg     [   LAST:1] first;
  reg     [BANKW-1:0] bank    [1:LAST];
  reg     [ADDRW-1:0] addr    [1:LAST];
  integer             stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= {LAST{1'b0}};
    end else begin
      valid <= {valid[LAST-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      readout[1] <= in_readout;
      first[1]   <= in_first;
      bank[1]    <= in_bank;
      addr[1]    <= in_addr;
    end
    for (stage = 2; stage <= LAST; stage = stage + 1) begin
      if (valid[stage-1]) begin
        readout[stage] <= readout[stage-1];
        first[stage]   <= first[stage-1];
        bank[stage]    <= bank[stage-1];
        addr[stage]    <= addr[stage-1];
      end
    end
  end

  // CONTRIBUTION
  // Mean and weighted sum multiply. A sum passes the gradient down a delay line
  // of the multiplier's length, so its bits reach a free slot unchanged. Only
  // the path that a contribution uses loads, so an idle lane is still.
  wire               contrib = in_valid && !in_readout;
  wire               multiply = contrib && (in_mode != MODE_PASS);
  wire               pass = contrib && (in_mode == MODE_PASS);
  reg  [ADD_STAGE:1] pass_valid;
  reg  [       31:0] pass_g                                       [1:ADD_STAGE];
  wire               product_valid;
  wire [       31:0] product;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= {ADD_STAGE{1'b0}};
    end else begin
      pass_valid <= {pass_valid[ADD_STAGE-1:1], pass};
    end
  end

  always @(posedge clk) begin
    if (pass) pass_g[1] <= in_g;
    for (stage = 2; stage <= ADD_STAGE; stage = stage + 1) begin
      if (pass_valid[stage-1]) pass_g[stage] <= pass_g[stage-1];
    end
  end

  ldm_fp32_mul u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (multiply),
      .in_a      (in_g),
      .in_b      (in_operand),
      .out_valid (product_valid),
      .out_result(product)
  );

  wire [        31:0] contrib_word = product_valid ? product : pass_g[ADD_STAGE];

  // SLOT BANKS
  // The read enables of the banks travel with the read, so the slot word is
  // picked by an AND-OR of one-hot enables. A first contribution reads nothing.
  wire [NBANK*32-1:0] bank_data;
  wire [   NBANK-1:0] bank_sel;
  wire [   NBANK-1:0] bank_read;
  reg  [   NBANK-1:0] bank_read_s4;
  reg  [   NBANK-1:0] bank_read_s5;
  wire                read = valid[READ_STAGE] && (readout[READ_STAGE] || !first[READ_STAGE]);
  wire                write = valid[LAST] && !readout[LAST];
  wire [        31:0] result;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < NBANK; bank_index = bank_index + 1) begin : g_bank
      assign bank_read[bank_index] = read && (bank[READ_STAGE] == bank_index);

      ldm_ram_2p #(
          .DEPTH(1 << ADDRW),
          .WIDTH(32)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write && (bank[LAST] == bank_index)),
          .wr_addr(addr[LAST]),
          .wr_data(result),
          .rd_en  (bank_read[bank_index]),
          .rd_addr(addr[READ_STAGE]),
          .rd_data(bank_data[bank_index*32+:32]),
          .sel    (bank_sel[bank_index])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (valid[READ_STAGE]) bank_read_s4 <= bank_read;
    if (valid[READ_STAGE+1]) bank_read_s5 <= bank_read_s4;
  end

  reg     [31:0] slot_word;
  integer        pick;

  always @(*) begin
    slot_word = 32'd0;
    for (pick = 0; pick < NBANK; pick = pick + 1) begin
      slot_word = slot_word | (bank_data[pick*32+:32] & {32{bank_read_s5[pick]}});
    end
  end

  // ADD OR PASS
  // A read-out and a first contribution bypass the adder, because an add of
  // zero would turn -0 into +0 and a NaN into the canonical one.
  wire add_in = valid[ADD_STAGE] && !readout[ADD_STAGE] && !first[ADD_STAGE];
  wire bypass_in = valid[ADD_STAGE] && (readout[ADD_STAGE] || first[ADD_STAGE]);
  wire sum_valid;
  wire [31:0] sum;
  reg [LDM_FP32_ADD_LAT:1] bypass_valid;
  reg [31:0] bypass_word[1:LDM_FP32_ADD_LAT];

  ldm_fp32_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (add_in),
      .in_a      (slot_word),
      .in_b      (contrib_word),
      .in_sub    (1'b0),
      .out_valid (sum_valid),
      .out_result(sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid <= {LDM_FP32_ADD_LAT{1'b0}};
    end else begin
      bypass_valid <= {bypass_valid[LDM_FP32_ADD_LAT-1:1], bypass_in};
    end
  end

  always @(posedge clk) begin
    if (bypass_in) bypass_word[1] <= readout[ADD_STAGE] ? slot_word : contrib_word;
    for (stage = 2; stage <= LDM_FP32_ADD_LAT; stage = stage + 1) begin
      if (bypass_valid[stage-1]) bypass_word[stage] <= bypass_word[stage-1];
    end
  end

  assign result   = sum_valid ? sum : bypass_word[LDM_FP32_ADD_LAT];
  assign out_data = result;
  assign ram_sel  = |bank_sel;

endmodule
