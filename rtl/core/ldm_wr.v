// Write engine: client arbitration, hazard table, burst building, acknowledgements and error capture.
module ldm_wr #(
    parameter integer NWC         = 9,
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024,
    parameter integer NHAZ        = 8,
    parameter integer BURST_BEATS = 16,            // longest write burst in beats
    parameter integer BUS_W       = BUS_BYTES * 8
) (
    input wire clk,
    input wire rst_n,
    input wire wr_stop,

    // WRITE CLIENTS
    input  wire [      NWC-1:0] wr_req_valid,
    output wire [      NWC-1:0] wr_req_ready,
    input  wire [   NWC*32-1:0] wr_req_addr,
    input  wire [    NWC*9-1:0] wr_req_bytes,
    input  wire [   NWC*24-1:0] wr_req_item,
    input  wire [      NWC-1:0] wr_req_word_item,
    input  wire [    NWC*8-1:0] wr_req_row_elem,   // element of the first byte within its row
    input  wire [    NWC*8-1:0] wr_req_row_dim,    // elements per packed row, zero for a fixed item
    input  wire [      NWC-1:0] wr_req_more,
    input  wire [      NWC-1:0] wr_req_barrier,
    input  wire [      NWC-1:0] wr_dat_valid,
    output wire [      NWC-1:0] wr_dat_ready,
    input  wire [NWC*BUS_W-1:0] wr_dat_data,
    // The word count follows from the request length, so the last flag is only checked by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      NWC-1:0] wr_dat_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [      NWC-1:0] wr_ack_valid,
    output wire [      NWC-1:0] wr_ack_err,
    output wire [      NWC-1:0] wr_ack_drop,       // dropped at the stop, never written

    // HAZARD TABLE
    output wire [   NHAZ-1:0] haz_valid,
    output wire [NHAZ*32-1:0] haz_lo,
    output wire [NHAZ*32-1:0] haz_hi,
    output wire [   NHAZ-1:0] haz_next,     // entry that turns valid at the next edge
    output wire [       31:0] haz_next_lo,
    output wire [       31:0] haz_next_hi,

    // ERROR CAPTURE
    input  wire        wr_err_clear,
    output wire        wr_err_valid,
    output wire [27:0] wr_err_tag,
    output wire [31:0] wr_err_addr,
    output wire [15:0] wr_err_count,

    // MEMORY PORT, WRITE
    output wire                 mem_aw_valid,
    input  wire                 mem_aw_ready,
    output wire [          2:0] mem_aw_id,
    output wire [         31:0] mem_aw_addr,
    output wire [          3:0] mem_aw_len,
    output wire                 mem_w_valid,
    input  wire                 mem_w_ready,
    output wire [    BUS_W-1:0] mem_w_data,
    output wire [BUS_BYTES-1:0] mem_w_strb,
    output wire                 mem_w_last,
    input  wire                 mem_b_valid,
    output wire                 mem_b_ready,
    input  wire [          2:0] mem_b_id,
    input  wire                 mem_b_err,

    output wire wr_busy
);

  `include "ldm_defs.vh"

  // SIZES
  localparam integer OFFSET_W = $clog2(BUS_BYTES);
  localparam integer BOUND_LOG = $clog2(BURST_BOUND);
  localparam integer ENTRY_W = $clog2(NHAZ);
  localparam integer CLIENT_W = (NWC > 1) ? $clog2(NWC) : 1;
  localparam integer WORDS_W = 10 - OFFSET_W;  // beats or words of one request
  localparam integer BURSTS_W = 5;  // bursts of one request in flight
  localparam integer BUFFER_DEPTH = 32;
  localparam integer BUFFER_PTR_W = $clog2(BUFFER_DEPTH);
  localparam integer AW_DEPTH = 4;
  localparam integer AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam [WORDS_W-1:0] WORDS_ONE = 1;
  localparam integer AW_RECORD_W = LDM_IDW + 32 + LDM_BLENW;
  localparam integer BOUND_BEATS = BURST_BOUND / BUS_BYTES;
  localparam integer BOUND_W = BOUND_LOG - OFFSET_W + 1;  // beats to the burst boundary

  // UNIT STATES
  localparam [1:0] UNIT_IDLE = 2'd0;
  localparam [1:0] UNIT_ISSUE = 2'd1;
  localparam [1:0] UNIT_DROP = 2'd2;

  localparam [BUFFER_PTR_W:0] BUFFER_FULL = BUFFER_DEPTH[BUFFER_PTR_W:0];
  localparam [AW_COUNT_W-1:0] AW_FULL = AW_DEPTH[AW_COUNT_W-1:0];

  integer i;
  integer c;
  integer e;
  integer offset;
  integer last_offset;

  // ENTRY TABLE
  reg [NHAZ-1:0] entry_used_q;
  reg [NHAZ-1:0] entry_hazard_q;
  reg [NHAZ-1:0] entry_issued_q;
  reg [NHAZ-1:0] entry_drop_q;
  reg [NHAZ-1:0] entry_error_q;
  reg [NHAZ-1:0] entry_more_q;
  reg [31:0] entry_lo_q[0:NHAZ-1];
  reg [31:0] entry_hi_q[0:NHAZ-1];  // last byte, inclusive
  reg [23:0] entry_item_q[0:NHAZ-1];
  reg [NHAZ-1:0] entry_word_item_q;
  reg [7:0] entry_row_elem_q[0:NHAZ-1];
  reg [7:0] entry_row_dim_q[0:NHAZ-1];
  reg [31:0] entry_answer_q[0:NHAZ-1];  // first byte of the oldest burst still owed a response
  reg [CLIENT_W-1:0] entry_client_q[0:NHAZ-1];
  reg [WORDS_W-1:0] entry_words_q[0:NHAZ-1];
  reg [WORDS_W-1:0] entry_beats_q[0:NHAZ-1];
  reg [NHAZ-1:0] entry_wait_q[0:NHAZ-1];
  reg [BURSTS_W-1:0] entry_bursts_out_q[0:NHAZ-1];

  reg [NHAZ-1:0] entry_used_n;
  reg [NHAZ-1:0] entry_issued_n;
  reg [NHAZ-1:0] entry_done_n;
  reg [NHAZ-1:0] entry_finished;  // issued and every response back, from this cycle's response on
  reg [NHAZ-1:0] entry_error_n;
  reg [BURSTS_W-1:0] entry_bursts_out_n[0:NHAZ-1];

  // CLIENT ORDER QUEUES
  // Each client keeps its entry numbers in request order, read once for issue and once for acks.
  reg [ENTRY_W-1:0] order_mem[0:NWC-1][0:NHAZ-1];
  reg [ENTRY_W:0] order_tail_q[0:NWC-1];
  reg [ENTRY_W:0] order_issue_q[0:NWC-1];
  reg [ENTRY_W:0] order_ack_q[0:NWC-1];
  reg [1:0] unit_q[0:NWC-1];
  reg [ENTRY_W-1:0] issue_head[0:NWC-1];
  reg [ENTRY_W-1:0] ack_head[0:NWC-1];
  reg [NWC-1:0] issue_pending;

  // ACCEPTANCE
  reg [NWC-1:0] req_ready_q;
  reg [ENTRY_W-1:0] accept_entry_q;
  reg [CLIENT_W-1:0] accept_rr_q;
  wire [NWC-1:0] req_fire = wr_req_valid & req_ready_q;
  wire accept_fire = |req_fire;
  reg [CLIENT_W-1:0] accept_client;
  reg [31:0] accept_addr;
  reg [8:0] accept_bytes;
  reg [23:0] accept_item;
  reg accept_word_item;
  reg [7:0] accept_row_elem;
  reg [7:0] accept_row_dim;
  reg accept_more;
  reg accept_barrier;
  reg [NWC-1:0] accept_candidates;
  reg accept_pick_valid;
  reg [CLIENT_W-1:0] accept_pick;
  reg accept_free_any;
  reg [ENTRY_W-1:0] accept_free_entry;

  // ACKNOWLEDGEMENT
  reg [NWC-1:0] ack_go;
  reg [NHAZ-1:0] ack_free;
  reg [NWC-1:0] ack_valid_q;
  reg [NWC-1:0] ack_err_q;
  reg [NWC-1:0] ack_drop_q;

  // BURST FORMER
  reg former_active_q;
  reg former_drop_q;
  reg [CLIENT_W-1:0] former_client_q;
  reg [ENTRY_W-1:0] former_entry_q;
  reg [31:0] former_addr_q;
  reg [31:0] former_burst_addr_q;
  reg [OFFSET_W-1:0] former_offset_q;
  reg [OFFSET_W-1:0] former_last_offset_q;
  reg [WORDS_W-1:0] former_beats_q;
  reg [WORDS_W-1:0] former_words_q;
  reg [4:0] former_left_q;  // beats left in the open burst, zero at a burst start
  reg [4:0] former_burst_total_q;
  reg former_first_q;
  reg [BUS_W-1:0] former_carry_q;
  reg [NWC-1:0] data_ready_q;

  reg [BUS_W-1:0] data_word;
  wire data_fire = |(data_ready_q & wr_dat_valid);
  wire word_needed = (former_words_q != {WORDS_W{1'b0}});
  reg [BUS_W-1:0] beat_data;
  reg [BUS_BYTES-1:0] beat_strobe;
  reg [4:0] burst_len;
  wire burst_start = (former_left_q == 5'd0);
  wire [4:0] burst_left = burst_start ? burst_len : former_left_q;
  wire [4:0] burst_total = burst_start ? burst_len : former_burst_total_q;
  wire [31:0] burst_addr = burst_start ? former_addr_q : former_burst_addr_q;
  wire room_now;
  wire beat_push;
  wire burst_end;
  wire drop_word;
  wire former_finish;
  wire former_free;

  // ISSUE SELECTION
  reg [CLIENT_W-1:0] sel_rr_q;
  reg [NWC-1:0] sel_eligible;
  reg [NWC-1:0] sel_drop_client;
  reg [NWC-1:0] sel_head_ok;
  reg [NWC-1:0] sel_taking;
  reg sel_valid;
  reg [CLIENT_W-1:0] sel_client;
  reg [ENTRY_W-1:0] sel_entry;
  reg sel_drop;
  reg sel_bypass;  // the request accepted in this cycle is taken at once

  // WRITE DATA BUFFER
  reg [BUS_W+BUS_BYTES:0] buffer_mem[0:BUFFER_DEPTH-1];
  reg [BUFFER_PTR_W-1:0] buffer_wptr_q;
  reg [BUFFER_PTR_W-1:0] buffer_rptr_q;
  reg [BUFFER_PTR_W:0] buffer_count_q;
  reg [BUFFER_PTR_W:0] buffer_commit_q;
  reg w_valid_q;
  reg [BUS_W-1:0] w_data_q;
  reg [BUS_BYTES-1:0] w_strb_q;
  reg w_last_q;
  wire w_pop = w_valid_q & mem_w_ready;
  wire [BUFFER_PTR_W:0] buffer_count_after_pop = buffer_count_q - {{BUFFER_PTR_W{1'b0}}, w_pop};
  wire [BUFFER_PTR_W:0] buffer_count_n = buffer_count_after_pop + {{BUFFER_PTR_W{1'b0}}, beat_push};
  wire [BUFFER_PTR_W:0] buffer_commit_n;
  wire [BUFFER_PTR_W-1:0] buffer_rptr_n = buffer_rptr_q + {{(BUFFER_PTR_W - 1) {1'b0}}, w_pop};

  // ADDRESS QUEUE
  reg [AW_COUNT_W-1:0] aw_count_q;
  wire aw_in_ready;
  wire [AW_RECORD_W-1:0] aw_out;
  reg [LDM_IDW-1:0] aw_id_field;
  wire aw_pop = mem_aw_valid & mem_aw_ready;
  wire [AW_COUNT_W-1:0] aw_count_n;

  // RESPONSES AND ERRORS
  reg b_ready_q;
  wire b_fire = mem_b_valid & b_ready_q;
  wire [ENTRY_W-1:0] b_entry = mem_b_id[ENTRY_W-1:0];
  reg err_valid_q;
  reg err_row_q;  // a captured row item still takes its row steps
  reg [27:0] err_tag_q;
  reg [31:0] err_addr_q;
  reg [8:0] err_elems_q;
  reg [7:0] err_dim_q;
  reg [15:0] err_count_q;
  wire [31:0] answer_addr = entry_answer_q[b_entry];
  wire [31:0] answer_word = {answer_addr[31:OFFSET_W], {OFFSET_W{1'b0}}};
  wire [4:0] answer_len;
  wire [31:0] answer_next;
  wire [8:0] answer_offset = answer_addr[8:0] - entry_lo_q[b_entry][8:0];
  wire [6:0] answer_words;
  wire [23:0] answer_item;
  wire answer_rows;
  wire [8:0] answer_elems;

  // ACCEPTED REQUEST FIELDS
  always @* begin
    accept_client    = {CLIENT_W{1'b0}};
    accept_addr      = 32'd0;
    accept_bytes     = 9'd0;
    accept_item      = 24'd0;
    accept_word_item = 1'b0;
    accept_row_elem  = 8'd0;
    accept_row_dim   = 8'd0;
    accept_more      = 1'b0;
    accept_barrier   = 1'b0;
    for (i = 0; i < NWC; i = i + 1) begin
      if (req_fire[i]) begin
        accept_client  = i[CLIENT_W-1:0];
        accept_addr    = wr_req_addr[i*32+:32];
        accept_bytes   = wr_req_bytes[i*9+:9];
        accept_item    = wr_req_item[i*24+:24];
        accept_word_item = wr_req_word_item[i];
        accept_row_elem = wr_req_row_elem[i*8+:8];
        accept_row_dim = wr_req_row_dim[i*8+:8];
        accept_more    = wr_req_more[i];
        accept_barrier = wr_req_barrier[i];
      end
    end
  end

  wire [9:0] accept_words_sum = {1'b0, accept_bytes} + BUS_BYTES[9:0] - 10'd1;
  wire [9:0] accept_beats_sum = accept_words_sum + {{(10 - OFFSET_W) {1'b0}}, accept_addr[OFFSET_W-1:0]};
  wire [WORDS_W-1:0] accept_words = accept_words_sum[9:OFFSET_W];
  wire [WORDS_W-1:0] accept_beats = accept_beats_sum[9:OFFSET_W];
  wire unused_bits = &{1'b0, aw_in_ready, accept_beats_sum[OFFSET_W-1:0], answer_offset[1:0]};
  // An entry keeps its last byte, not the byte after it, so a request that
  // ends at the top of the address space still has a range in 32 bits.
  wire [31:0] accept_hi = accept_addr + {23'd0, accept_bytes - 9'd1};

  // ORDER QUEUE HEADS
  always @* begin
    for (c = 0; c < NWC; c = c + 1) begin
      issue_head[c]    = order_mem[c][order_issue_q[c][ENTRY_W-1:0]];
      ack_head[c]      = order_mem[c][order_ack_q[c][ENTRY_W-1:0]];
      issue_pending[c] = (order_issue_q[c] != order_tail_q[c]);
    end
  end

  // ACKNOWLEDGEMENTS IN CLIENT ORDER
  always @* begin
    ack_free = {NHAZ{1'b0}};
    for (c = 0; c < NWC; c = c + 1) begin
      ack_go[c] = (order_ack_q[c] != order_issue_q[c]) && entry_finished[ack_head[c]];
      if (ack_go[c]) ack_free[ack_head[c]] = 1'b1;
    end
  end

  // BURST LENGTH
  // A burst ends at BURST_BEATS, at the end of the request or at the burst boundary. The
  // response side applies the same cut to find the burst that a response answers.
  function [4:0] burst_cut;
    input [BOUND_LOG-OFFSET_W-1:0] word_index;  // bus word within the boundary
    reg [BOUND_W-1:0] to_bound;
    begin
      to_bound  = BOUND_BEATS[BOUND_W-1:0] - {1'b0, word_index};
      burst_cut = BURST_BEATS[4:0];
      if ({{(BOUND_W - 5) {1'b0}}, burst_cut} > to_bound) burst_cut = to_bound[4:0];
    end
  endfunction

  always @* begin
    burst_len = burst_cut(former_addr_q[BOUND_LOG-1:OFFSET_W]);
    if ({{(WORDS_W - 5) {1'b0}}, burst_len} > former_beats_q) burst_len = former_beats_q[4:0];
  end

  // REALIGNMENT AND STROBES
  always @* begin
    data_word = {BUS_W{1'b0}};
    for (c = 0; c < NWC; c = c + 1) begin
      if (data_ready_q[c]) data_word = data_word | wr_dat_data[c*BUS_W+:BUS_W];
    end
  end

  // A beat is the pair of the new word and the carried one, shifted down by
  // the whole bytes that the start offset leaves over.
  wire [2*BUS_W-1:0] word_pair = {data_word, former_carry_q};

  always @* begin
    offset = {{(32 - OFFSET_W) {1'b0}}, former_offset_q};
    last_offset = {{(32 - OFFSET_W) {1'b0}}, former_last_offset_q};
    beat_data = {BUS_W{1'b0}};
    for (i = 0; i < BUS_BYTES; i = i + 1) begin
      if (former_offset_q == i[OFFSET_W-1:0]) beat_data = word_pair[(BUS_BYTES-i)*8+:BUS_W];
      beat_strobe[i] = (!former_first_q || i >= offset) &&
          (former_beats_q != WORDS_ONE || i <= last_offset);
    end
  end

  assign room_now = (buffer_count_q != BUFFER_FULL) && (aw_count_q != AW_FULL);
  assign beat_push = former_active_q && !former_drop_q && (word_needed ? data_fire : room_now);
  assign burst_end = beat_push && (burst_left == 5'd1);
  assign drop_word = former_active_q && former_drop_q && data_fire;
  assign former_finish = (beat_push && former_beats_q == WORDS_ONE) || (drop_word && former_words_q == WORDS_ONE);
  assign former_free = !former_active_q || former_finish;

  // ISSUE SELECTION
  // A queued request is taken only once its data has arrived, so a slow client does not hold
  // the former. Two cases go ahead of their data to keep one client's requests back to back:
  // the request accepted in this cycle (unless it is a barrier), and the next request of the
  // client whose last word is taken now. Clients deliver the data of an accepted request
  // without waiting on memory, so the former waits a few cycles at most.
  always @* begin
    for (c = 0; c < NWC; c = c + 1) begin
      sel_drop_client[c] = unit_q[c] == UNIT_DROP || (unit_q[c] == UNIT_IDLE && wr_stop);
      sel_taking[c] = former_active_q && former_client_q == c[CLIENT_W-1:0] && data_fire;
      sel_head_ok[c] = issue_pending[c] ?
          (sel_drop_client[c] || entry_wait_q[issue_head[c]] == {NHAZ{1'b0}}) :
          (req_fire[c] && (sel_drop_client[c] || !wr_req_barrier[c]));
      sel_eligible[c] = sel_head_ok[c] && (wr_dat_valid[c] || sel_taking[c] || !issue_pending[c]);
    end
    sel_valid  = 1'b0;
    sel_client = {CLIENT_W{1'b0}};
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (sel_eligible[c]) begin
        sel_valid  = 1'b1;
        sel_client = c[CLIENT_W-1:0];
      end
    end
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (sel_eligible[c] && c[CLIENT_W-1:0] >= sel_rr_q) sel_client = c[CLIENT_W-1:0];
    end
    sel_valid  = sel_valid && former_free;
    sel_entry  = {ENTRY_W{1'b0}};
    sel_drop   = 1'b0;
    sel_bypass = 1'b0;
    for (c = 0; c < NWC; c = c + 1) begin
      if (sel_client == c[CLIENT_W-1:0]) begin
        sel_entry  = issue_pending[c] ? issue_head[c] : accept_entry_q;
        sel_drop   = sel_drop_client[c];
        sel_bypass = !issue_pending[c];
      end
    end
  end

  // Fields of the selected request, from the table or straight from the client
  wire [31:0] sel_lo = sel_bypass ? accept_addr : entry_lo_q[sel_entry];
  wire [OFFSET_W-1:0] sel_last_offset = sel_bypass ? accept_hi[OFFSET_W-1:0] : entry_hi_q[sel_entry][OFFSET_W-1:0];
  wire [WORDS_W-1:0] sel_words = sel_bypass ? accept_words : entry_words_q[sel_entry];
  wire [WORDS_W-1:0] sel_beats = sel_bypass ? accept_beats : entry_beats_q[sel_entry];
  wire sel_more = sel_bypass ? accept_more : entry_more_q[sel_entry];

  // ACCEPTANCE ARBITER
  // The ready of the next cycle goes to one client that holds a request now. A client
  // that is accepted in this cycle gets it again only when no other client waits.
  always @* begin
    accept_candidates = wr_req_valid & ~req_fire;
    if (accept_candidates == {NWC{1'b0}}) accept_candidates = req_fire;
    accept_pick_valid = 1'b0;
    accept_pick = {CLIENT_W{1'b0}};
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (accept_candidates[c]) begin
        accept_pick_valid = 1'b1;
        accept_pick = c[CLIENT_W-1:0];
      end
    end
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (accept_candidates[c] && c[CLIENT_W-1:0] >= accept_rr_q) accept_pick = c[CLIENT_W-1:0];
    end
    accept_free_any   = 1'b0;
    accept_free_entry = {ENTRY_W{1'b0}};
    for (e = NHAZ - 1; e >= 0; e = e - 1) begin
      if (!entry_used_n[e]) begin
        accept_free_any   = 1'b1;
        accept_free_entry = e[ENTRY_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q    <= {NWC{1'b0}};
      accept_entry_q <= {ENTRY_W{1'b0}};
      accept_rr_q    <= {CLIENT_W{1'b0}};
    end else begin
      req_ready_q <= {NWC{1'b0}};
      if (accept_pick_valid && accept_free_any) begin
        req_ready_q[accept_pick] <= 1'b1;
        accept_entry_q <= accept_free_entry;
        accept_rr_q <= (accept_pick == NWC[CLIENT_W-1:0] - 1'b1) ? {CLIENT_W{1'b0}} : accept_pick + 1'b1;
      end
    end
  end

  // ENTRY NEXT STATE
  // An entry is acknowledged in the cycle its last response returns. Its finish flag is kept
  // apart from the in-use flags, which the acknowledgements clear.
  always @* begin
    for (e = 0; e < NHAZ; e = e + 1) begin
      entry_bursts_out_n[e] = entry_bursts_out_q[e];
      if (burst_end && former_entry_q == e[ENTRY_W-1:0])
        entry_bursts_out_n[e] = entry_bursts_out_n[e] + 1'b1;
      if (b_fire && b_entry == e[ENTRY_W-1:0]) entry_bursts_out_n[e] = entry_bursts_out_n[e] - 1'b1;
      entry_issued_n[e] = entry_issued_q[e] | (former_finish && former_entry_q == e[ENTRY_W-1:0]);
      if (accept_fire && accept_entry_q == e[ENTRY_W-1:0]) entry_issued_n[e] = 1'b0;
      entry_finished[e] = entry_used_q[e] && entry_issued_n[e] && entry_bursts_out_n[e] == {BURSTS_W{1'b0}};
      entry_error_n[e] = entry_error_q[e] || (b_fire && mem_b_err && b_entry == e[ENTRY_W-1:0]);
    end
  end

  always @* begin
    for (e = 0; e < NHAZ; e = e + 1) begin
      entry_used_n[e] = (entry_used_q[e] & ~ack_free[e]) || (accept_fire && accept_entry_q == e[ENTRY_W-1:0]);
      entry_done_n[e] = entry_used_n[e] && entry_issued_n[e] && entry_bursts_out_n[e] == {BURSTS_W{1'b0}};
    end
  end

  // ENTRY TABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_used_q   <= {NHAZ{1'b0}};
      entry_hazard_q <= {NHAZ{1'b0}};
      entry_issued_q <= {NHAZ{1'b0}};
      entry_drop_q   <= {NHAZ{1'b0}};
      entry_error_q  <= {NHAZ{1'b0}};
      for (e = 0; e < NHAZ; e = e + 1) begin
        entry_wait_q[e] <= {NHAZ{1'b0}};
        entry_bursts_out_q[e] <= {BURSTS_W{1'b0}};
      end
    end else begin
      entry_used_q   <= entry_used_n;
      entry_hazard_q <= entry_used_n & ~entry_done_n;
      entry_issued_q <= entry_issued_n;
      for (e = 0; e < NHAZ; e = e + 1) begin
        entry_bursts_out_q[e] <= entry_bursts_out_n[e];
        entry_wait_q[e] <= entry_wait_q[e] & ~ack_free;
        if (b_fire && mem_b_err && b_entry == e[ENTRY_W-1:0]) entry_error_q[e] <= 1'b1;
        if (accept_fire && accept_entry_q == e[ENTRY_W-1:0]) begin
          entry_error_q[e] <= 1'b0;
          entry_drop_q[e]  <= 1'b0;
          entry_wait_q[e]  <= accept_barrier ? (entry_used_q & ~ack_free) : {NHAZ{1'b0}};
        end
        if (sel_valid && sel_entry == e[ENTRY_W-1:0]) entry_drop_q[e] <= sel_drop;
      end
    end
  end

  // Request fields are data and need no reset.
  always @(posedge clk) begin
    if (accept_fire) begin
      entry_lo_q[accept_entry_q]        <= accept_addr;
      entry_hi_q[accept_entry_q]        <= accept_hi;
      entry_item_q[accept_entry_q]      <= accept_item;
      entry_word_item_q[accept_entry_q] <= accept_word_item;
      entry_row_elem_q[accept_entry_q]  <= accept_row_elem;
      entry_row_dim_q[accept_entry_q]   <= accept_row_dim;
      entry_client_q[accept_entry_q]    <= accept_client;
      entry_more_q[accept_entry_q]      <= accept_more;
      entry_words_q[accept_entry_q]     <= accept_words;
      entry_beats_q[accept_entry_q]     <= accept_beats;
    end
  end

  // RESPONSE BURSTS
  // The bursts of one entry share its ID and are answered in order, so each response moves
  // the entry on to the start of its next burst. A failing burst reports its first byte, and
  // the item of that byte for clients that carry one item per 32-bit word.
  assign answer_len   = burst_cut(answer_addr[BOUND_LOG-1:OFFSET_W]);
  assign answer_next  = answer_word + {{(27 - OFFSET_W) {1'b0}}, answer_len, {OFFSET_W{1'b0}}};
  assign answer_words = entry_word_item_q[b_entry] ? answer_offset[8:2] : 7'd0;
  assign answer_item  = entry_item_q[b_entry] + {17'd0, answer_words};

  // A request that spans packed rows reports the row of the burst's first
  // byte. The rows from the request's first row to that byte take a
  // restoring division, so the capture spends one more cycle on them.
  assign answer_rows  = (entry_row_dim_q[b_entry] != 8'd0);
  assign answer_elems = {1'b0, entry_row_elem_q[b_entry]} + {1'b0, answer_offset[8:1]};

  function [5:0] row_steps;
    input [8:0] elems;
    input [7:0] dim;
    reg [14:0] rest;
    reg [14:0] part;
    integer k;
    begin
      rest = {6'd0, elems};
      row_steps = 6'd0;
      for (k = 5; k >= 0; k = k - 1) begin
        part = {7'd0, dim} << k;
        if (rest >= part) begin
          rest = rest - part;
          row_steps[k] = 1'b1;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (b_fire) entry_answer_q[b_entry] <= answer_next;
    if (accept_fire) entry_answer_q[accept_entry_q] <= accept_addr;
  end

  // ORDER QUEUES AND UNITS
  always @(posedge clk) begin
    for (c = 0; c < NWC; c = c + 1) begin
      if (accept_fire && accept_client == c[CLIENT_W-1:0])
        order_mem[c][order_tail_q[c][ENTRY_W-1:0]] <= accept_entry_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NWC; c = c + 1) begin
        order_tail_q[c]  <= {(ENTRY_W + 1) {1'b0}};
        order_issue_q[c] <= {(ENTRY_W + 1) {1'b0}};
        order_ack_q[c]   <= {(ENTRY_W + 1) {1'b0}};
        unit_q[c]        <= UNIT_IDLE;
      end
    end else begin
      for (c = 0; c < NWC; c = c + 1) begin
        if (accept_fire && accept_client == c[CLIENT_W-1:0])
          order_tail_q[c] <= order_tail_q[c] + 1'b1;
        if (ack_go[c]) order_ack_q[c] <= order_ack_q[c] + 1'b1;
        if (sel_valid && sel_client == c[CLIENT_W-1:0]) begin
          order_issue_q[c] <= order_issue_q[c] + 1'b1;
          // An optimizer row with more set continues on the state word client
          if (!sel_more) unit_q[c] <= UNIT_IDLE;
          else if (NWC > LDM_WC_OSTATE && c == LDM_WC_OROW) begin
            unit_q[c] <= UNIT_IDLE;
            unit_q[LDM_WC_OSTATE] <= sel_drop ? UNIT_DROP : UNIT_ISSUE;
          end else if (sel_drop) unit_q[c] <= UNIT_DROP;
          else unit_q[c] <= UNIT_ISSUE;
        end
      end
    end
  end

  // BURST FORMER
  wire former_active_n = sel_valid || (former_active_q && !former_finish);
  wire [CLIENT_W-1:0] former_client_n = sel_valid ? sel_client : former_client_q;
  wire former_drop_n = sel_valid ? sel_drop : former_drop_q;
  wire [WORDS_W-1:0] former_words_n = sel_valid ? sel_words : former_words_q - {{(WORDS_W - 1) {1'b0}}, data_fire};
  wire former_room_n = (buffer_count_n != BUFFER_FULL) && (aw_count_n != AW_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      former_active_q      <= 1'b0;
      former_drop_q        <= 1'b0;
      former_client_q      <= {CLIENT_W{1'b0}};
      former_entry_q       <= {ENTRY_W{1'b0}};
      former_addr_q        <= 32'd0;
      former_burst_addr_q  <= 32'd0;
      former_offset_q      <= {OFFSET_W{1'b0}};
      former_last_offset_q <= {OFFSET_W{1'b0}};
      former_beats_q       <= {WORDS_W{1'b0}};
      former_words_q       <= {WORDS_W{1'b0}};
      former_left_q        <= 5'd0;
      former_burst_total_q <= 5'd0;
      former_first_q       <= 1'b0;
      data_ready_q         <= {NWC{1'b0}};
      sel_rr_q             <= {CLIENT_W{1'b0}};
    end else begin
      former_active_q <= former_active_n;
      former_drop_q   <= former_drop_n;
      former_client_q <= former_client_n;
      former_words_q  <= former_words_n;
      if (sel_valid) begin
        former_entry_q <= sel_entry;
        former_addr_q <= {sel_lo[31:OFFSET_W], {OFFSET_W{1'b0}}};
        former_offset_q <= sel_lo[OFFSET_W-1:0];
        former_last_offset_q <= sel_last_offset;
        former_beats_q <= sel_drop ? {WORDS_W{1'b0}} : sel_beats;
        former_left_q <= 5'd0;
        former_first_q <= 1'b1;
        sel_rr_q <= (sel_client == NWC[CLIENT_W-1:0] - 1'b1) ? {CLIENT_W{1'b0}} : sel_client + 1'b1;
      end else if (beat_push) begin
        former_addr_q  <= former_addr_q + BUS_BYTES;
        former_beats_q <= former_beats_q - 1'b1;
        former_first_q <= 1'b0;
        former_left_q  <= burst_left - 5'd1;
        if (burst_start) begin
          former_burst_addr_q  <= former_addr_q;
          former_burst_total_q <= burst_len;
        end
      end
      data_ready_q <= {NWC{1'b0}};
      if (former_active_n && former_words_n != {WORDS_W{1'b0}} && (former_drop_n || former_room_n)) begin
        data_ready_q[former_client_n] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (data_fire) former_carry_q <= data_word;
  end

  // WRITE DATA BUFFER
  // W is shown only for beats of complete bursts, so a burst leaves without gaps.
  assign buffer_commit_n = buffer_commit_q - {{BUFFER_PTR_W{1'b0}}, w_pop} + (burst_end ? {{(BUFFER_PTR_W - 4) {1'b0}}, burst_total} : {(BUFFER_PTR_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (beat_push) buffer_mem[buffer_wptr_q] <= {burst_end, beat_strobe, beat_data};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_wptr_q   <= {BUFFER_PTR_W{1'b0}};
      buffer_rptr_q   <= {BUFFER_PTR_W{1'b0}};
      buffer_count_q  <= {(BUFFER_PTR_W + 1) {1'b0}};
      buffer_commit_q <= {(BUFFER_PTR_W + 1) {1'b0}};
      w_valid_q       <= 1'b0;
      w_data_q        <= {BUS_W{1'b0}};
      w_strb_q        <= {BUS_BYTES{1'b0}};
      w_last_q        <= 1'b0;
    end else begin
      if (beat_push) buffer_wptr_q <= buffer_wptr_q + 1'b1;
      buffer_rptr_q <= buffer_rptr_n;
      buffer_count_q <= buffer_count_n;
      buffer_commit_q <= buffer_commit_n;
      w_valid_q <= (buffer_commit_n != {(BUFFER_PTR_W + 1) {1'b0}});
      if (buffer_count_after_pop == {(BUFFER_PTR_W + 1) {1'b0}}) begin
        if (beat_push) {w_last_q, w_strb_q, w_data_q} <= {burst_end, beat_strobe, beat_data};
      end else begin
        {w_last_q, w_strb_q, w_data_q} <= buffer_mem[buffer_rptr_n];
      end
    end
  end

  assign mem_w_valid = w_valid_q;
  assign mem_w_data  = w_data_q;
  assign mem_w_strb  = w_strb_q;
  assign mem_w_last  = w_last_q;

  // ADDRESS QUEUE
  always @* begin
    aw_id_field = {LDM_IDW{1'b0}};
    aw_id_field[ENTRY_W-1:0] = former_entry_q;
  end

  assign aw_count_n = aw_count_q + {{(AW_COUNT_W - 1) {1'b0}}, burst_end} - {{(AW_COUNT_W - 1) {1'b0}}, aw_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_count_q <= {AW_COUNT_W{1'b0}};
    else aw_count_q <= aw_count_n;
  end

  ldm_fifo #(
      .WIDTH(AW_RECORD_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_end),
      .in_ready (aw_in_ready),
      .in_data  ({aw_id_field, burst_addr, burst_total[3:0] - 4'd1}),
      .out_valid(mem_aw_valid),
      .out_ready(mem_aw_ready),
      .out_data (aw_out)
  );

  assign mem_aw_id   = aw_out[AW_RECORD_W-1-:LDM_IDW];
  assign mem_aw_addr = aw_out[LDM_BLENW+:32];
  assign mem_aw_len  = aw_out[LDM_BLENW-1:0];

  // WRITE RESPONSES AND ERROR CAPTURE
  // The tag's client field is wider than the client index for small client counts.
  reg [LDM_CLIW-1:0] answer_client;

  always @* begin
    answer_client = {LDM_CLIW{1'b0}};
    answer_client[CLIENT_W-1:0] = entry_client_q[b_entry];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q   <= 1'b0;
      err_valid_q <= 1'b0;
      err_row_q   <= 1'b0;
      err_tag_q   <= 28'd0;
      err_addr_q  <= 32'd0;
      err_elems_q <= 9'd0;
      err_dim_q   <= 8'd0;
      err_count_q <= 16'd0;
    end else begin
      b_ready_q <= 1'b1;
      if (wr_err_clear) begin
        err_valid_q <= 1'b0;
        err_row_q   <= 1'b0;
        err_tag_q   <= 28'd0;
        err_addr_q  <= 32'd0;
        err_count_q <= 16'd0;
      end else if (err_row_q) begin
        err_valid_q      <= 1'b1;
        err_row_q        <= 1'b0;
        err_tag_q[23:0]  <= err_tag_q[23:0] + {18'd0, row_steps(err_elems_q, err_dim_q)};
      end
      if (b_fire && mem_b_err && !entry_error_q[b_entry]) begin
        if (wr_err_clear || err_count_q != 16'hFFFF) begin
          err_count_q <= (wr_err_clear ? 16'd0 : err_count_q) + 16'd1;
        end
        if (wr_err_clear || (!err_valid_q && !err_row_q)) begin
          err_valid_q <= !answer_rows;
          err_row_q   <= answer_rows;
          err_tag_q   <= {answer_client, answer_item};
          err_addr_q  <= answer_addr;
          err_elems_q <= answer_elems;
          err_dim_q   <= entry_row_dim_q[b_entry];
        end
      end
    end
  end

  // ACK OUTPUTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= {NWC{1'b0}};
      ack_err_q   <= {NWC{1'b0}};
      ack_drop_q  <= {NWC{1'b0}};
    end else begin
      ack_valid_q <= ack_go;
      for (c = 0; c < NWC; c = c + 1) begin
        ack_err_q[c] <= ack_go[c] && (entry_error_n[ack_head[c]] || entry_drop_q[ack_head[c]]);
      end
      for (c = 0; c < NWC; c = c + 1) begin
        ack_drop_q[c] <= ack_go[c] && entry_drop_q[ack_head[c]];
      end
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < NHAZ; g = g + 1) begin : g_haz
      localparam [ENTRY_W-1:0] INDEX = g;
      assign haz_lo[g*32+:32] = entry_lo_q[g];
      assign haz_hi[g*32+:32] = entry_hi_q[g];
      assign haz_next[g] = accept_fire && accept_entry_q == INDEX;
    end
  endgenerate

  assign haz_next_lo = accept_addr;
  assign haz_next_hi = accept_hi;

  assign haz_valid = entry_hazard_q;
  assign wr_req_ready = req_ready_q;
  assign wr_dat_ready = data_ready_q;
  assign wr_ack_valid = ack_valid_q;
  assign wr_ack_err = ack_err_q;
  assign wr_ack_drop = ack_drop_q;
  assign mem_b_ready = b_ready_q;
  assign wr_err_valid = err_valid_q;
  assign wr_err_tag = err_tag_q;
  assign wr_err_addr = err_addr_q;
  assign wr_err_count = err_count_q;

  // Pending pulses and readies keep the gated clock running until they settle.
  assign wr_busy = (|entry_used_q) || former_active_q || err_row_q || (buffer_count_q != {(BUFFER_PTR_W + 1) {1'b0}}) ||
      (aw_count_q != {AW_COUNT_W{1'b0}}) || (|ack_valid_q) || (|req_ready_q) || (|data_ready_q);

endmodule
