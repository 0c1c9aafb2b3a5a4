// Downlink payload window and LEB128 entry decoder, one entry a cycle.
module ldm_dnl_decode #(
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8,
    parameter integer WINDOW    = BUS_BYTES * 4,
    parameter integer PTR_W     = $clog2(WINDOW) + 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,  // start of the merge pass
    input wire halt,   // no further entry, drop the tokens in flight

    // PAYLOAD WORDS
    input  wire             push,
    input  wire [BUS_W-1:0] push_data,
    output wire             push_room,
    output wire [PTR_W-1:0] push_ptr,

    // PACKETS
    input  wire             info_valid,
    output wire             info_pop,
    input  wire [      7:0] info_reason,   // failing header field, or zero
    input  wire             info_raw,
    input  wire [     15:0] info_scale,
    input  wire [      9:0] info_entries,
    input  wire [     10:0] info_length,
    input  wire [PTR_W-1:0] info_start,    // window position of the first payload byte

    input wire issue_ok,  // room downstream for one more token

    // TOKENS
    output reg         tok_valid,
    output reg  [ 7:0] tok_reason,
    output reg         tok_tail_bad,  // the packet's last entry does not end at LENGTH
    output reg         tok_last,
    output reg  [20:0] tok_packet,
    output reg  [21:0] tok_index,
    output reg  [15:0] tok_value,
    output reg         tok_raw,
    output reg  [15:0] tok_scale,
    output wire [ 1:0] occupancy,
    output wire        idle
);

  `include "ldm_defs.vh"

  localparam integer LB = $clog2(BUS_BYTES);
  localparam integer WORDS = WINDOW / BUS_BYTES;
  localparam integer AW = PTR_W - 1;
  localparam integer PEEK = 5;  // three delta bytes and two value bytes
  localparam integer ROOM = WINDOW - BUS_BYTES;  // fill level that still takes a word
  localparam [PTR_W-1:0] ROOM_LIMIT = ROOM[PTR_W-1:0];
  localparam [10:0] PEEK11 = PEEK[10:0];

  // WINDOW STORAGE
  reg  [BUS_W-1:0] words                     [0:WORDS-1];
  reg  [PTR_W-1:0] wr_ptr;
  reg  [PTR_W-1:0] rd_ptr;
  wire [PTR_W-1:0] used = wr_ptr - rd_ptr;
  wire [AW-LB-1:0] wr_word = wr_ptr[AW-1:LB];

  assign push_room = (used <= ROOM_LIMIT);
  assign push_ptr  = wr_ptr;

  always @(posedge clk) begin
    if (push) words[wr_word] <= push_data;
  end

  wire [WINDOW*8-1:0] flat;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_flat
      assign flat[w*BUS_W+:BUS_W] = words[w];
    end
  endgenerate

  // PEEK BYTES
  wire [7:0] peek[0:PEEK-1];

  genvar k;
  generate
    for (k = 0; k < PEEK; k = k + 1) begin : g_peek
      localparam [AW-1:0] OFFSET = k;
      wire [AW-1:0] at = rd_ptr[AW-1:0] + OFFSET;
      assign peek[k] = flat[at*8+:8];
    end
  endgenerate

  // PACKET IN DECODE
  reg         loaded;
  reg         stopped;
  reg         first;
  reg  [ 7:0] cur_reason;
  reg         cur_raw;
  reg  [15:0] cur_scale;
  reg  [10:0] remain;  // payload bytes from rd_ptr to LENGTH
  reg  [ 9:0] left;  // entries still to decode
  reg  [20:0] cur_packet;
  reg  [20:0] next_packet;

  wire        load = !loaded && !stopped && !halt && info_valid;

  assign info_pop = load || (halt && info_valid);

  // ENTRY SHAPE
  // The walk follows the payload order: a delta byte at or past LENGTH is
  // PAYLOAD before its bit 7 is looked at, and only a third continued byte
  // inside the payload is DELTA.
  reg [1:0] delta_len;
  reg [7:0] shape_reason;

  always @(*) begin
    delta_len    = 2'd1;
    shape_reason = 8'd0;
    if (remain == 11'd0) begin
      shape_reason = LDM_BP_PAYLOAD;
    end else if (!peek[0][7]) begin
      delta_len = 2'd1;
    end else if (remain < 11'd2) begin
      shape_reason = LDM_BP_PAYLOAD;
    end else if (!peek[1][7]) begin
      delta_len = 2'd2;
    end else if (remain < 11'd3) begin
      shape_reason = LDM_BP_PAYLOAD;
    end else if (!peek[2][7]) begin
      delta_len = 2'd3;
    end else begin
      shape_reason = LDM_BP_DELTA;
    end
  end

  wire [2:0] entry_len = {1'b0, delta_len} + (cur_raw ? 3'd2 : 3'd1);
  wire [10:0] entry_len11 = {8'd0, entry_len};
  wire value_past = (entry_len11 > remain);
  wire [ 7:0] entry_reason = (shape_reason != 8'd0) ? shape_reason :
      value_past ? LDM_BP_PAYLOAD : 8'd0;
  wire [7:0] fire_reason = (cur_reason != 8'd0) ? cur_reason : entry_reason;
  wire last_entry = (left == 10'd1);
  wire tail_bad = last_entry && (entry_len11 != remain);

  wire [20:0] delta = {
    (delta_len == 2'd3) ? peek[2][6:0] : 7'd0,
    (delta_len != 2'd1) ? peek[1][6:0] : 7'd0,
    peek[0][6:0]
  };
  wire [7:0] value_low = (delta_len == 2'd1) ? peek[1] : (delta_len == 2'd2) ? peek[2] : peek[3];
  wire [7:0] value_high = (delta_len == 2'd1) ? peek[2] : (delta_len == 2'd2) ? peek[3] : peek[4];

  // Five bytes are awaited when the payload holds them, so that the length
  // of the entry never depends on a byte that has not arrived.
  wire [10:0] need = (remain < PEEK11) ? remain : PEEK11;
  wire bytes_in = ({{(11 - PTR_W) {1'b0}}, used} >= need);
  wire fire = loaded && !stopped && !halt && issue_ok && ((cur_reason != 8'd0) || bytes_in);
  wire fire_ok = fire && (fire_reason == 8'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr      <= {PTR_W{1'b0}};
      rd_ptr      <= {PTR_W{1'b0}};
      loaded      <= 1'b0;
      stopped     <= 1'b0;
      first       <= 1'b0;
      cur_reason  <= 8'd0;
      cur_raw     <= 1'b0;
      cur_scale   <= 16'd0;
      remain      <= 11'd0;
      left        <= 10'd0;
      cur_packet  <= 21'd0;
      next_packet <= 21'd0;
    end else if (clear) begin
      wr_ptr      <= {PTR_W{1'b0}};
      rd_ptr      <= {PTR_W{1'b0}};
      loaded      <= 1'b0;
      stopped     <= 1'b0;
      next_packet <= 21'd0;
    end else begin
      if (push) wr_ptr <= wr_ptr + BUS_BYTES[PTR_W-1:0];
      if (load) begin
        loaded      <= 1'b1;
        first       <= 1'b1;
        rd_ptr      <= info_start;
        cur_reason  <= info_reason;
        cur_raw     <= info_raw;
        cur_scale   <= info_scale;
        remain      <= info_length;
        left        <= info_entries;
        cur_packet  <= next_packet;
        next_packet <= next_packet + 21'd1;
      end
      if (fire && ((fire_reason != 8'd0) || tail_bad)) stopped <= 1'b1;
      if (fire_ok) begin
        rd_ptr <= rd_ptr + {{(PTR_W - 3) {1'b0}}, entry_len};
        remain <= remain - entry_len11;
        left   <= left - 10'd1;
        first  <= 1'b0;
        if (last_entry) loaded <= 1'b0;
      end
    end
  end

  // STAGE 1: DECODED ENTRY
  reg        s1_valid;
  reg [ 7:0] s1_reason;
  reg        s1_tail_bad;
  reg        s1_first;
  reg        s1_last;
  reg [20:0] s1_packet;
  reg [20:0] s1_delta;
  reg [15:0] s1_value;
  reg        s1_raw;
  reg [15:0] s1_scale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= fire && !clear;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      s1_reason   <= fire_reason;
      s1_tail_bad <= tail_bad;
      s1_first    <= first;
      s1_last     <= last_entry;
      s1_packet   <= cur_packet;
      s1_delta    <= delta;
      s1_value    <= cur_raw ? {value_high, value_low} : {8'd0, value_low};
      s1_raw      <= cur_raw;
      s1_scale    <= cur_scale;
    end
  end

  // STAGE 2: REGION INDEX AND ORDER
  // The index of the entry before runs across packets, so the first entry
  // of a packet is compared with the last entry of the one before.
  reg  [21:0] last_index;
  reg         has_prev;

  wire [21:0] delta22 = {1'b0, s1_delta};
  wire [21:0] index_sum = (s1_first ? 22'd0 : last_index) + delta22;
  wire        order_bad = s1_first ? (has_prev && (delta22 <= last_index)) : (s1_delta == 21'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid  <= 1'b0;
      last_index <= 22'd0;
      has_prev   <= 1'b0;
    end else if (clear) begin
      tok_valid  <= 1'b0;
      last_index <= 22'd0;
      has_prev   <= 1'b0;
    end else begin
      tok_valid <= s1_valid && !halt;
      if (s1_valid) begin
        last_index <= index_sum;
        has_prev   <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      tok_reason   <= (s1_reason != 8'd0) ? s1_reason : order_bad ? LDM_BP_ORDER : 8'd0;
      tok_tail_bad <= s1_tail_bad;
      tok_last     <= s1_last;
      tok_packet   <= s1_packet;
      tok_index    <= index_sum;
      tok_value    <= s1_value;
      tok_raw      <= s1_raw;
      tok_scale    <= s1_scale;
    end
  end

  assign occupancy = {1'b0, s1_valid} + {1'b0, tok_valid};
  assign idle = !s1_valid && !tok_valid;

endmodule
