// CRC-32 of zlib over bus words, one word a cycle, with a partial last word.
module ldm_crc32 #(
    parameter integer BUS_BYTES = 4,                     // 4 or more
    parameter integer BUS_W     = BUS_BYTES * 8,
    parameter integer COUNT_W   = $clog2(BUS_BYTES) + 1
) (
    input wire clk,
    input wire rst_n,

    input wire               start,       // restart from the initial value
    input wire               word_valid,
    input wire [  BUS_W-1:0] word_data,   // packet byte b in bits [8b+7:8b]
    input wire [COUNT_W-1:0] word_bytes,  // valid low bytes, 1 to BUS_BYTES

    output wire [31:0] crc_state,  // running remainder
    output wire [31:0] crc_value   // CRC of every byte taken since start
);

  localparam [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam integer MATRIX_W = BUS_W * 32;

  // WORD MATRIX
  // Column i is the remainder, from zero, of a whole word with only bit i set.
  function [MATRIX_W-1:0] word_matrix;
    input integer bytes;
    integer column;
    integer b;
    integer k;
    reg [BUS_W-1:0] data;
    reg [31:0] c;
    begin
      word_matrix = {MATRIX_W{1'b0}};
      for (column = 0; column < BUS_W; column = column + 1) begin
        data = {BUS_W{1'b0}};
        data[column] = 1'b1;
        c = 32'd0;
        for (b = 0; b < bytes; b = b + 1) begin
          c = c ^ {24'd0, data[b*8+:8]};
          for (k = 0; k < 8; k = k + 1) c = c[0] ? ((c >> 1) ^ CRC_POLY) : (c >> 1);
        end
        word_matrix[column*32+:32] = c;
      end
    end
  endfunction

  localparam [MATRIX_W-1:0] MATRIX = word_matrix(BUS_BYTES);

  reg  [     31:0] remainder;
  wire [     31:0] base = start ? CRC_INIT : remainder;

  // REMAINDER INTO THE FIRST BYTES
  // Running a word of four bytes or more from the remainder gives the same as
  // running it from zero with the remainder XORed into its first four bytes.
  // A shorter word takes the bytes that it reaches and shifts the rest down.
  wire [BUS_W-1:0] mixed;

  genvar g;
  genvar i;
  generate
    for (g = 0; g < BUS_BYTES; g = g + 1) begin : g_mix
      if (g < 4) begin : g_low
        assign mixed[g*8+:8] = word_data[g*8+:8] ^ base[g*8+:8];
      end else begin : g_high
        assign mixed[g*8+:8] = word_data[g*8+:8];
      end
    end
  endgenerate

  // ALIGN TO THE WORD END
  // The valid bytes move to the top of the word behind zero bytes, which leave
  // a zero remainder unchanged, so one matrix of the whole word serves every
  // byte count. The bytes above the count fall off the end.
  wire [COUNT_W-1:0] pad_bytes = BUS_BYTES[COUNT_W-1:0] - word_bytes;
  wire [  BUS_W-1:0] aligned = mixed << {pad_bytes, 3'b000};

  // REMAINDER BYTES BEYOND A SHORT WORD
  wire [       31:0] carry = base >> {word_bytes, 3'b000};

  // MATRIX
  wire [       31:0] next;

  generate
    for (g = 0; g < 32; g = g + 1) begin : g_row
      wire [BUS_W-1:0] taps;
      for (i = 0; i < BUS_W; i = i + 1) begin : g_tap
        assign taps[i] = MATRIX[i*32+g];
      end
      assign next[g] = (^(aligned & taps)) ^ carry[g];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder <= CRC_INIT;
    end else if (word_valid) begin
      remainder <= next;
    end else if (start) begin
      remainder <= CRC_INIT;
    end
  end

  assign crc_state = remainder;
  assign crc_value = ~remainder;

endmodule
