// One AES-128 encryption round, without registers.
module ldm_aes_round (
    input  wire [127:0] state_in,
    input  wire [127:0] round_key,
    input  wire         last_round,  // the final round has no MixColumns
    output wire [127:0] state_out
);

  localparam integer BYTES = 16;
  localparam integer ROWS = 4;
  localparam integer COLUMNS = 4;

  function [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
  endfunction

  // Byte b of the state is row b % 4 of column b / 4, and byte 0 sits in the top bits.
  wire [127:0] sub_bytes;
  wire [127:0] shift_rows;
  wire [127:0] mix_columns;

  genvar byte_index;
  genvar column;

  // SUBBYTES
  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_sbox
      ldm_aes_sbox u_sbox (
          .in_byte (state_in[127-8*byte_index-:8]),
          .out_byte(sub_bytes[127-8*byte_index-:8])
      );
    end
  endgenerate

  // SHIFTROWS
  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_shift
      localparam integer ROW = byte_index % ROWS;
      localparam integer SOURCE = ROW + ROWS * (((byte_index / ROWS) + ROW) % COLUMNS);
      assign shift_rows[127-8*byte_index-:8] = sub_bytes[127-8*SOURCE-:8];
    end
  endgenerate

  // MIXCOLUMNS
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_mix
      wire [7:0] a0 = shift_rows[127-32*column-:8];
      wire [7:0] a1 = shift_rows[119-32*column-:8];
      wire [7:0] a2 = shift_rows[111-32*column-:8];
      wire [7:0] a3 = shift_rows[103-32*column-:8];
      wire [7:0] all = a0 ^ a1 ^ a2 ^ a3;

      assign mix_columns[127-32*column-:8] = a0 ^ all ^ xtime(a0 ^ a1);
      assign mix_columns[119-32*column-:8] = a1 ^ all ^ xtime(a1 ^ a2);
      assign mix_columns[111-32*column-:8] = a2 ^ all ^ xtime(a2 ^ a3);
      assign mix_columns[103-32*column-:8] = a3 ^ all ^ xtime(a3 ^ a0);
    end
  endgenerate

  // ADDROUNDKEY
  assign state_out = (last_round ? shift_rows : mix_columns) ^ round_key;

endmodule
