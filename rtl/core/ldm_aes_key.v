// AES-128 key expansion, one round key a cycle into a register file of eleven keys.
module ldm_aes_key (
    input wire clk,
    input wire rst_n,

    input wire         key_load,
    input wire [127:0] key,

    output reg               key_ready,
    output reg               key_busy,
    output wire [11*128-1:0] round_keys  // round key r in bits [128r+127:128r]
);

  localparam integer KEY_W = 128;
  localparam integer ROUNDS = 10;
  localparam integer KEYS = ROUNDS + 1;
  localparam integer STEP_W = 4;
  localparam integer STEPS_BEFORE_LAST = ROUNDS - 1;
  localparam [STEP_W-1:0] LAST_STEP = STEPS_BEFORE_LAST[STEP_W-1:0];
  localparam [7:0] RCON_FIRST = 8'h01;

  // CONTROL
  reg  [STEP_W-1:0] key_step;
  reg  [       7:0] key_rcon;

  wire              key_expand = key_busy && !key_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_ready <= 1'b0;
      key_busy  <= 1'b0;
      key_step  <= {STEP_W{1'b0}};
      key_rcon  <= RCON_FIRST;
    end else if (key_load) begin
      key_ready <= 1'b0;
      key_busy  <= 1'b1;
      key_step  <= {STEP_W{1'b0}};
      key_rcon  <= RCON_FIRST;
    end else if (key_busy) begin
      key_step <= key_step + 1'b1;
      key_rcon <= {key_rcon[6:0], 1'b0} ^ (key_rcon[7] ? 8'h1b : 8'h00);
      if (key_step == LAST_STEP) begin
        key_ready <= 1'b1;
        key_busy  <= 1'b0;
      end
    end
  end

  // NEXT ROUND KEY
  // The newest key always sits in the top slot, so the expansion reads no
  // mux over the file. The file shifts down one slot per key, and after the
  // tenth step it holds the cipher key in slot 0 and round key 10 in slot 10.
  reg  [KEY_W-1:0] key_file                               [0:ROUNDS];

  wire [KEY_W-1:0] newest = key_file[ROUNDS];
  wire [     31:0] word3 = newest[31:0];
  wire [     31:0] rot_word = {word3[23:0], word3[31:24]};
  wire [     31:0] sub_word;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_sbox
      ldm_aes_sbox u_sbox (
          .in_byte (rot_word[31-8*byte_index-:8]),
          .out_byte(sub_word[31-8*byte_index-:8])
      );
    end
  endgenerate

  wire [31:0] next_word0 = newest[127:96] ^ sub_word ^ {key_rcon, 24'd0};
  wire [31:0] next_word1 = newest[95:64] ^ next_word0;
  wire [31:0] next_word2 = newest[63:32] ^ next_word1;
  wire [31:0] next_word3 = newest[31:0] ^ next_word2;

  // KEY FILE
  integer slot;

  always @(posedge clk) begin
    if (key_load || key_expand) begin
      for (slot = 0; slot < ROUNDS; slot = slot + 1) begin
        key_file[slot] <= key_file[slot+1];
      end
      key_file[ROUNDS] <= key_load ? key : {next_word0, next_word1, next_word2, next_word3};
    end
  end

  genvar key_index;
  generate
    for (key_index = 0; key_index < KEYS; key_index = key_index + 1) begin : g_out
      assign round_keys[KEY_W*key_index+:KEY_W] = key_file[key_index];
    end
  endgenerate

endmodule
