// Downlink packet header capture and check, and the CRC verdict of the check pass.
module ldm_dnl_header #(
    parameter integer ELEM_FMT  = 0,
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8,
    parameter integer PTR_W     = 5
) (
    input wire clk,
    input wire rst_n,

    // JOB FIELDS
    input wire [ 2:0] cfg_table,
    input wire [31:0] cfg_round,
    input wire [22:0] cfg_first,
    input wire [15:0] cfg_stride,

    // SLOT WORDS
    input wire             word_use,
    input wire             word_check,     // check pass: run the CRC and give verdicts
    input wire [     10:0] word_off,       // byte offset of the word in its slot
    input wire [BUS_W-1:0] word_data,
    input wire             word_slot_end,
    input wire [     20:0] word_packet,    // slot number
    input wire [     16:0] tail_left,      // packet bytes from this word to the end of the CRC
    input wire [PTR_W-1:0] push_ptr,

    // HEADER, THE CYCLE AFTER ITS LAST WORD
    output reg              hdr_pending,
    output reg  [      7:0] hdr_check,
    output wire             hdr_raw,
    output wire [     15:0] hdr_scale,
    output wire [      9:0] hdr_entries,
    output wire [     10:0] hdr_length,
    output reg  [PTR_W-1:0] hdr_start,

    // VERDICT, THE CYCLE AFTER THE LAST WORD OF THE SLOT
    output reg         verdict_pending,
    output reg  [20:0] verdict_packet,
    output wire [ 7:0] verdict_reason
);

  `include "ldm_defs.vh"

  localparam integer COUNT_W = $clog2(BUS_BYTES) + 1;
  localparam integer HDR_WORDS = (LDM_PKT_HEADER + BUS_BYTES - 1) / BUS_BYTES;
  localparam integer FIRST_PAY = LDM_PKT_HEADER % BUS_BYTES;  // first payload byte in its word
  localparam [31:0] CRC_RESIDUE = 32'hDEBB_20E3;  // remainder after a packet and its correct CRC
  localparam [10:0] HDR_LAST_OFF = 11'd16;  // word holding LENGTH and SCALE
  localparam [16:0] BUS_B17 = BUS_BYTES[16:0];
  localparam [7:0] REASON_NONE = 8'd0;

  // CAPTURE
  reg [BUS_W-1:0] hdr_words[0:HDR_WORDS-1];
  // In LB the last header word also carries the first payload bytes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HDR_WORDS*BUS_W-1:0] hdr_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar w;
  generate
    for (w = 0; w < HDR_WORDS; w = w + 1) begin : g_hdr
      localparam integer WORD_BYTE = w * BUS_BYTES;
      localparam [10:0] WORD_OFF = WORD_BYTE[10:0];
      always @(posedge clk) begin
        if (word_use && (word_off == WORD_OFF)) hdr_words[w] <= word_data;
      end
      assign hdr_flat[w*BUS_W+:BUS_W] = hdr_words[w];
    end
  endgenerate

  wire [ 7:0] h_magic = hdr_flat[0+:8];
  wire [ 7:0] h_version = hdr_flat[8+:8];
  wire [ 7:0] h_table = hdr_flat[16+:8];
  wire [ 7:0] h_format = hdr_flat[24+:8];
  wire [31:0] h_round = hdr_flat[32+:32];
  wire [31:0] h_region = hdr_flat[64+:32];
  wire [15:0] h_seq = hdr_flat[96+:16];
  wire [15:0] h_entries = hdr_flat[112+:16];
  wire [15:0] h_length = hdr_flat[128+:16];
  wire [15:0] h_scale = hdr_flat[144+:16];
  wire        fmt_lb = (ELEM_FMT == LDM_FMT_BF16);
  wire [16:0] h_end = {1'b0, h_length} + 17'd24;
  wire        hdr_word = (word_off == HDR_LAST_OFF);

  assign hdr_raw     = h_format[0];
  assign hdr_scale   = h_scale;
  assign hdr_entries = h_entries[9:0];
  assign hdr_length  = h_length[10:0];

  // CHECK, IN THE ORDER OF THE REASON CODES
  // It runs the cycle after the header word, on the registered header, while
  // the slot number still names this packet.
  always @(*) begin
    if (h_magic != LDM_PKT_MAGIC) hdr_check = LDM_BP_MAGIC;
    else if (h_version != LDM_PKT_VERSION) hdr_check = LDM_BP_VERSION;
    else if (h_table != {5'd0, cfg_table}) hdr_check = LDM_BP_TABLE;
    else if ((h_format[1] != fmt_lb) || (h_format[7:2] != 6'd0)) hdr_check = LDM_BP_FORMAT;
    else if (h_round != cfg_round) hdr_check = LDM_BP_ROUND;
    else if (h_region != {9'd0, cfg_first}) hdr_check = LDM_BP_REGION;
    else if (h_seq != word_packet[15:0]) hdr_check = LDM_BP_SEQ;
    else if ((h_entries == 16'd0) || (h_entries > LDM_PKT_MAX_ENT[15:0]))
      hdr_check = LDM_BP_ENTRIES;
    else if ((h_length > LDM_PKT_MAX_PAY[15:0]) || (h_end > {1'b0, cfg_stride}))
      hdr_check = LDM_BP_LENGTH;
    else if (hdr_raw ? (h_scale != 16'd0) : (h_scale[14:10] == 5'h1F)) hdr_check = LDM_BP_SCALE;
    else hdr_check = REASON_NONE;
  end

  reg [7:0] hdr_reason;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_pending <= 1'b0;
      hdr_reason  <= 8'd0;
      hdr_start   <= {PTR_W{1'b0}};
    end else begin
      hdr_pending <= word_use && hdr_word;
      if (word_use && hdr_word) hdr_start <= push_ptr + FIRST_PAY[PTR_W-1:0];
      if (hdr_pending) hdr_reason <= hdr_check;
    end
  end

  // CRC OVER HEADER, PAYLOAD AND CRC
  wire crc_full = (word_off <= HDR_LAST_OFF);
  wire crc_word = word_use && word_check && (crc_full || (tail_left != 17'd0));
  wire [COUNT_W-1:0] crc_bytes = (crc_full || (tail_left >= BUS_B17)) ?
      BUS_BYTES[COUNT_W-1:0] : tail_left[COUNT_W-1:0];
  wire [31:0] crc_state;
  // The check compares the running remainder with the residue.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] crc_value;
  /* verilator lint_on UNUSEDSIGNAL */

  ldm_crc32 #(
      .BUS_BYTES(BUS_BYTES)
  ) u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (crc_word && (word_off == 11'd0)),
      .word_valid(crc_word),
      .word_data (word_data),
      .word_bytes(crc_bytes),
      .crc_state (crc_state),
      .crc_value (crc_value)
  );

  // VERDICT
  // Taken when the CRC has taken the last word of the slot. The next slot
  // restarts the CRC in that same cycle at the earliest, so the remainder
  // and the header reason still belong to this packet.
  assign verdict_reason = (hdr_reason != 8'd0) ? hdr_reason :
      (crc_state != CRC_RESIDUE) ? LDM_BP_CRC : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_pending <= 1'b0;
      verdict_packet  <= 21'd0;
    end else begin
      verdict_pending <= word_use && word_check && word_slot_end;
      if (word_use && word_slot_end) verdict_packet <= word_packet;
    end
  end

endmodule
