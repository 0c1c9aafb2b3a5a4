// Packet framer: byte packer, CRC-32 at bus width, CRC and padding tail, write chunks.
module ldm_pkt_frame #(
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8,
    parameter integer CHUNK     = 64              // bytes of one packet write request
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // PACKET START
    input  wire        info_push,
    input  wire [31:0] info_addr,
    input  wire [23:0] info_item,
    output wire        info_room,

    // GROUPS
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [39:0] in_bytes,  // zero above in_count
    input  wire [ 2:0] in_count,
    input  wire        in_end,    // last group of the packet

    // PACKET WORDS
    input  wire             word_room,
    output wire             word_push,
    output wire [BUS_W-1:0] word_data,

    // WRITE CHUNKS
    input  wire        desc_room,
    output wire        desc_push,
    output wire [31:0] desc_addr,
    output wire [ 8:0] desc_bytes,
    output wire [23:0] desc_item,
    output wire        desc_last,

    output wire frame_idle
);

  localparam integer LB = $clog2(BUS_BYTES);
  localparam integer COUNT_W = LB + 1;
  localparam integer IN_MAX = 5;
  localparam integer CAP = BUS_BYTES + IN_MAX - 1;  // packer bytes
  localparam integer CAPW = CAP * 8;
  localparam integer TAIL_W = 128;  // tail bytes, CRC and padding, at most 16 bytes
  localparam integer INFO_W = 56;
  localparam [3:0] BUS_B = BUS_BYTES[3:0];

  // STATES
  localparam [1:0] F_RUN = 2'd0;
  localparam [1:0] F_CRC = 2'd1;  // last word in the CRC
  localparam [1:0] F_TAIL = 2'd2;

  reg  [       1:0] state;
  reg  [  CAPW-1:0] hold;
  reg  [       3:0] hold_count;
  reg               end_seen;
  reg  [      10:0] pos;  // bytes of the packet pushed so far
  reg  [      10:0] chunk_start;
  reg  [TAIL_W-1:0] tail;
  reg  [       2:0] tail_left;
  reg  [       2:0] tail_offset;  // payload bytes in the first tail word

  // PACKET INFO QUEUE
  wire [INFO_W-1:0] info_head;
  wire [       2:0] info_count;
  wire              info_empty;
  // The room checks use the counts, so the full flag stays unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              info_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              info_pop;

  ldm_idx_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(4)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_count(info_push),
      .push_data ({info_item, info_addr}),
      .pop       (info_pop),
      .head      (info_head),
      .count     (info_count),
      .empty     (info_empty),
      .full      (info_full)
  );

  assign info_room = (info_count < 3'd4);

  // PACKER
  wire            room = word_room && desc_room;
  wire            emit_full = (state == F_RUN) && (hold_count >= BUS_B) && room;
  wire            close = (state == F_RUN) && end_seen && (hold_count < BUS_B);
  wire [     3:0] count_after = hold_count - (emit_full ? BUS_B : 4'd0);
  wire            accept = in_valid && in_ready;
  wire [CAPW-1:0] in_wide = {{(CAPW - 40) {1'b0}}, in_bytes};
  wire [CAPW-1:0] hold_shift = emit_full ? (hold >> BUS_W) : hold;

  assign in_ready = (state == F_RUN) && !end_seen &&
      ({1'b0, count_after} + IN_MAX[4:0] <= CAP[4:0]);

  // TAIL
  // The CRC goes right after the payload, then zeros up to the next multiple of 8.
  wire [       11:0] pkt_bytes = ({1'b0, pos} + {8'd0, hold_count} + 12'd11) & 12'hFF8;
  wire [       11:0] tail_bytes = pkt_bytes - {1'b0, pos};
  // The tail is at most 16 bytes, so only the low bits of its word count matter.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       11:0] tail_words = tail_bytes >> LB;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               tail_word = (state == F_TAIL) && room;
  wire               tail_done = tail_word && (tail_left == 3'd1);

  // CRC
  // The partial last word enters the CRC as the packet closes, and the tail
  // takes the result one cycle later, so no byte count reaches the tail
  // through the CRC.
  wire [       31:0] crc_value;
  // The running remainder is for a receiver that checks as it goes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       31:0] crc_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               crc_start = flush || tail_done;
  wire               crc_valid = !flush && (emit_full || (close && (hold_count != 4'd0)));
  wire [COUNT_W-1:0] crc_bytes = emit_full ? BUS_BYTES[COUNT_W-1:0] : hold_count[COUNT_W-1:0];

  ldm_crc32 #(
      .BUS_BYTES(BUS_BYTES),
      .BUS_W    (BUS_W)
  ) u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (crc_start),
      .word_valid(crc_valid),
      .word_data (hold[BUS_W-1:0]),
      .word_bytes(crc_bytes),
      .crc_state (crc_state),
      .crc_value (crc_value)
  );

  wire [TAIL_W-1:0] tail_crc = {{(TAIL_W - 32) {1'b0}}, crc_value} << {tail_offset, 3'b000};

  // WRITE CHUNKS
  wire [10:0] pos_next = pos + {7'd0, BUS_B};
  wire [10:0] chunk_len = pos_next - chunk_start;

  assign word_push  = emit_full || tail_word;
  assign word_data  = (state == F_TAIL) ? tail[BUS_W-1:0] : hold[BUS_W-1:0];
  assign desc_push  = word_push && ((chunk_len == CHUNK[10:0]) || tail_done);
  assign desc_addr  = info_head[31:0] + {21'd0, chunk_start};
  assign desc_bytes = chunk_len[8:0];
  assign desc_item  = info_head[55:32];
  assign desc_last  = tail_done;
  assign info_pop   = tail_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= F_RUN;
      hold        <= {CAPW{1'b0}};
      hold_count  <= 4'd0;
      end_seen    <= 1'b0;
      pos         <= 11'd0;
      chunk_start <= 11'd0;
      tail        <= {TAIL_W{1'b0}};
      tail_left   <= 3'd0;
      tail_offset <= 3'd0;
    end else if (flush) begin
      state       <= F_RUN;
      hold        <= {CAPW{1'b0}};
      hold_count  <= 4'd0;
      end_seen    <= 1'b0;
      pos         <= 11'd0;
      chunk_start <= 11'd0;
      tail_left   <= 3'd0;
      tail_offset <= 3'd0;
    end else begin
      if (close) begin
        hold        <= {CAPW{1'b0}};
        hold_count  <= 4'd0;
        end_seen    <= 1'b0;
        tail        <= {{(TAIL_W - BUS_W) {1'b0}}, hold[BUS_W-1:0]};
        tail_left   <= tail_words[2:0];
        tail_offset <= hold_count[2:0];
        state       <= F_CRC;
      end else begin
        hold       <= hold_shift | (accept ? (in_wide << (count_after * 8)) : {CAPW{1'b0}});
        hold_count <= count_after + (accept ? {1'b0, in_count} : 4'd0);
        if (accept && in_end) end_seen <= 1'b1;
      end
      if (state == F_CRC) begin
        tail  <= tail | tail_crc;
        state <= F_TAIL;
      end
      if (word_push) pos <= pos_next;
      if (desc_push) chunk_start <= pos_next;
      if (tail_word) begin
        tail      <= tail >> BUS_W;
        tail_left <= tail_left - 3'd1;
      end
      if (tail_done) begin
        state       <= F_RUN;
        pos         <= 11'd0;
        chunk_start <= 11'd0;
      end
    end
  end

  assign frame_idle = (state == F_RUN) && (hold_count == 4'd0) && !end_seen && info_empty;

endmodule
