// Read engine request queue and burst splitter for one client.
module ldm_gather_req #(
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024,
    parameter integer BURST_BEATS = 16,   // longest burst
    parameter integer OFFW        = $clog2(BUS_BYTES) - 1,
    parameter integer WORDW       = 32 - $clog2(BUS_BYTES)
) (
    input wire clk,
    input wire rst_n,

    // CLIENT REQUEST
    input  wire        req_valid,
    output reg         req_ready,
    input  wire [31:0] req_addr,
    input  wire [ 8:0] req_bytes,

    // NEXT BURST
    output wire             cand_valid,
    output wire [WORDW-1:0] cand_word,    // bus word address
    output wire [      3:0] cand_len,     // beats minus one
    output wire             cand_first,
    output wire             cand_last,
    output wire [ OFFW-1:0] cand_offset,  // halfwords
    output wire [      8:0] cand_bytes,
    output wire             cand_flush,   // the realigner owes a word after the last beat
    output wire [     31:0] range_lo,
    output wire [     31:0] range_hi,     // last byte, inclusive
    input  wire             take,
    output reg              head_new,     // entry 0 was loaded at the last edge

    output wire busy
);

  localparam integer BOFF = $clog2(BUS_BYTES);
  localparam integer BEATW = 7;  // beats of one request, up to 65
  localparam integer BOUNDW = $clog2(BURST_BOUND / BUS_BYTES);
  localparam integer LOWW = $clog2(BURST_BEATS);  // word within a burst-sized block
  localparam [4:0] MAX_BEATS = BURST_BEATS[4:0];
  localparam integer SPANW = BOFF + BEATW;
  localparam [1:0] DEPTH = 2'd2;

  // QUEUE ENTRIES
  reg [ WORDW-1:0] entry_word  [0:DEPTH-1];
  reg [  OFFW-1:0] entry_offset[0:DEPTH-1];
  reg [       8:0] entry_bytes [0:DEPTH-1];
  reg [ BEATW-1:0] entry_beats [0:DEPTH-1];
  reg [ WORDW-1:0] entry_last  [0:DEPTH-1];  // last bus word
  reg              entry_flush [0:DEPTH-1];
  reg [       1:0] count;

  // SPLITTER STATE
  // Only the word inside the burst boundary is counted. A request of at most
  // 256 bytes crosses the boundary at most once, and then the page above it
  // is the page of the request's last word.
  reg              started;
  reg [BOUNDW-1:0] cur_low;
  reg              cur_crossed;
  reg [ BEATW-1:0] cur_rem;

  // REQUEST DECODE
  localparam integer ROUND_UP_BYTES = BUS_BYTES - 1;
  localparam [SPANW-1:0] ROUND_UP = ROUND_UP_BYTES[SPANW-1:0];
  localparam [SPANW-1:0] ONE_BYTE = 1;

  wire [BOFF-1:0] in_offset = req_addr[BOFF-1:0];
  wire [BEATW-1:0] in_beats;
  wire [BEATW-1:0] in_words;
  wire in_flush;

  // Only the word counts are kept, so the low bits of the sums stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPANW-1:0] in_span = {{(SPANW - 9) {1'b0}}, req_bytes} +
      {{(SPANW - BOFF) {1'b0}}, in_offset} + ROUND_UP;
  wire [SPANW-1:0] in_round = {{(SPANW - 9) {1'b0}}, req_bytes} + ROUND_UP;
  wire [SPANW-1:0] in_last = {{(SPANW - 9) {1'b0}}, req_bytes} +
      {{(SPANW - BOFF) {1'b0}}, in_offset} - ONE_BYTE;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_beats = in_span[SPANW-1:BOFF];
  assign in_words = in_round[SPANW-1:BOFF];
  assign in_flush = (in_offset != 0) && (in_beats == in_words) && (in_beats > 1);

  wire       push = req_valid && req_ready;
  wire       pop = take && cand_last;
  wire [1:0] write_index = pop ? count - 2'd1 : count;
  wire [1:0] count_next = count + {1'b0, push} - {1'b0, pop};

  // QUEUE
  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_entry
      localparam [1:0] INDEX = slot;

      wire [WORDW-1:0] next_word;
      wire [ OFFW-1:0] next_offset;
      wire [      8:0] next_bytes;
      wire [BEATW-1:0] next_beats;
      wire [WORDW-1:0] next_last;
      wire             next_flush;

      if (slot < DEPTH - 1) begin : g_shift
        assign next_word   = entry_word[slot+1];
        assign next_offset = entry_offset[slot+1];
        assign next_bytes  = entry_bytes[slot+1];
        assign next_beats  = entry_beats[slot+1];
        assign next_last   = entry_last[slot+1];
        assign next_flush  = entry_flush[slot+1];
      end else begin : g_tail
        assign next_word   = entry_word[slot];
        assign next_offset = entry_offset[slot];
        assign next_bytes  = entry_bytes[slot];
        assign next_beats  = entry_beats[slot];
        assign next_last   = entry_last[slot];
        assign next_flush  = entry_flush[slot];
      end

      always @(posedge clk) begin
        if (push && (write_index == INDEX)) begin
          entry_word[slot]   <= req_addr[31:BOFF];
          entry_offset[slot] <= req_addr[BOFF-1:1];
          entry_bytes[slot]  <= req_bytes;
          entry_beats[slot]  <= in_beats;
          entry_last[slot]   <= req_addr[31:BOFF] + {{(WORDW - BEATW) {1'b0}}, in_last[SPANW-1:BOFF]};
          entry_flush[slot]  <= in_flush;
        end else if (pop) begin
          entry_word[slot]   <= next_word;
          entry_offset[slot] <= next_offset;
          entry_bytes[slot]  <= next_bytes;
          entry_beats[slot]  <= next_beats;
          entry_last[slot]   <= next_last;
          entry_flush[slot]  <= next_flush;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= 2'd0;
      req_ready <= 1'b0;
      head_new  <= 1'b0;
    end else begin
      count     <= count_next;
      req_ready <= count_next < DEPTH;
      head_new  <= pop || (push && (write_index == 2'd0));
    end
  end

  // BURST CUT
  wire [WORDW-BOUNDW-1:0] cur_page = cur_crossed ? entry_last[0][WORDW-1:BOUNDW] :
      entry_word[0][WORDW-1:BOUNDW];
  wire [WORDW-1:0] burst_word = started ? {cur_page, cur_low} : entry_word[0];
  wire [BEATW-1:0] burst_rem = started ? cur_rem : entry_beats[0];
  wire near_bound = &burst_word[BOUNDW-1:LOWW];
  wire [4:0] bound_beats = near_bound ? (MAX_BEATS - {{(5 - LOWW) {1'b0}}, burst_word[LOWW-1:0]}) :
      MAX_BEATS;
  wire [4:0] beats = (burst_rem < {2'b00, bound_beats}) ? burst_rem[4:0] : bound_beats;

  assign cand_valid = (count != 2'd0);
  assign cand_word = burst_word;
  assign cand_len = beats[3:0] - 4'd1;
  assign cand_first = !started;
  assign cand_last = (burst_rem == {2'b00, beats});
  assign cand_offset = entry_offset[0];
  assign cand_bytes = entry_bytes[0];
  assign cand_flush = entry_flush[0];
  assign range_lo = {entry_word[0], {BOFF{1'b0}}};
  assign range_hi = {entry_last[0], {BOFF{1'b1}}};
  assign busy = cand_valid;

  wire [BOUNDW:0] low_next = {1'b0, burst_word[BOUNDW-1:0]} + {{(BOUNDW - 4) {1'b0}}, beats};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started     <= 1'b0;
      cur_low     <= {BOUNDW{1'b0}};
      cur_crossed <= 1'b0;
      cur_rem     <= {BEATW{1'b0}};
    end else if (take) begin
      started     <= !cand_last;
      cur_low     <= low_next[BOUNDW-1:0];
      cur_crossed <= (started && cur_crossed) || low_next[BOUNDW];
      cur_rem     <= burst_rem - {2'b00, beats};
    end
  end

endmodule
