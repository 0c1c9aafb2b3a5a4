// Write engine: client arbitration, hazard table, burst building, acknowledgements and error capture.
module ldm_wr #(
    parameter integer NWC         = 7,
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024,
    parameter integer NHAZ        = 8,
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

    // HAZARD TABLE
    output wire [   NHAZ-1:0] haz_valid,
    output wire [NHAZ*32-1:0] haz_lo,
    output wire [NHAZ*32-1:0] haz_hi,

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
  localparam integer LB = $clog2(BUS_BYTES);
  localparam integer BLOG = $clog2(BURST_BOUND);
  localparam integer EW = $clog2(NHAZ);
  localparam integer CW = (NWC > 1) ? $clog2(NWC) : 1;
  localparam integer NW = 10 - LB;  // beats or words of one request
  localparam integer BOW = 4;  // bursts of one request in flight
  localparam integer WDEPTH = 32;
  localparam integer WPW = $clog2(WDEPTH);
  localparam integer AWDEPTH = 4;
  localparam integer AWCW = $clog2(AWDEPTH + 1);
  localparam [NW-1:0] NW_ONE = 1;
  localparam integer AW_REC = LDM_IDW + 32 + LDM_BLENW;
  localparam integer BOUND_BEATS = BURST_BOUND / BUS_BYTES;
  localparam integer TBW = BLOG - LB + 1;  // beats to the burst boundary

  // UNIT STATES
  localparam [1:0] UNIT_IDLE = 2'd0;
  localparam [1:0] UNIT_ISSUE = 2'd1;
  localparam [1:0] UNIT_DROP = 2'd2;

  localparam [WPW:0] W_FULL = WDEPTH[WPW:0];
  localparam [AWCW-1:0] AW_FULL = AWDEPTH[AWCW-1:0];

  integer i;
  integer c;
  integer e;
  integer off;
  integer endoff;

  // ENTRY TABLE
  reg [NHAZ-1:0] ent_inuse_q;
  reg [NHAZ-1:0] ent_haz_q;
  reg [NHAZ-1:0] ent_issued_q;
  reg [NHAZ-1:0] ent_drop_q;
  reg [NHAZ-1:0] ent_err_q;
  reg [NHAZ-1:0] ent_more_q;
  reg [31:0] ent_lo_q[0:NHAZ-1];
  reg [31:0] ent_hi_q[0:NHAZ-1];
  reg [23:0] ent_item_q[0:NHAZ-1];
  reg [CW-1:0] ent_client_q[0:NHAZ-1];
  reg [NW-1:0] ent_words_q[0:NHAZ-1];
  reg [NW-1:0] ent_beats_q[0:NHAZ-1];
  reg [NHAZ-1:0] ent_wait_q[0:NHAZ-1];
  reg [BOW-1:0] ent_bout_q[0:NHAZ-1];

  reg [NHAZ-1:0] ent_inuse_n;
  reg [NHAZ-1:0] ent_issued_n;
  reg [NHAZ-1:0] ent_done_n;
  reg [NHAZ-1:0] ent_fin;  // issued and every response back, from this cycle's response on
  reg [NHAZ-1:0] ent_err_n;
  reg [BOW-1:0] ent_bout_n[0:NHAZ-1];

  // CLIENT ORDER QUEUES
  // Each client keeps its entry numbers in request order, read once for issue and once for acks.
  reg [EW-1:0] ord_mem[0:NWC-1][0:NHAZ-1];
  reg [EW:0] ord_wr_q[0:NWC-1];
  reg [EW:0] ord_iss_q[0:NWC-1];
  reg [EW:0] ord_ack_q[0:NWC-1];
  reg [1:0] unit_q[0:NWC-1];
  reg [EW-1:0] iss_head[0:NWC-1];
  reg [EW-1:0] ack_head[0:NWC-1];
  reg [NWC-1:0] iss_pending;

  // ACCEPTANCE
  reg [NWC-1:0] req_ready_q;
  reg [EW-1:0] acc_entry_q;
  reg [CW-1:0] acc_rr_q;
  wire [NWC-1:0] req_fire = wr_req_valid & req_ready_q;
  wire acc_fire = |req_fire;
  reg [CW-1:0] acc_client;
  reg [31:0] acc_addr;
  reg [8:0] acc_bytes;
  reg [23:0] acc_item;
  reg acc_more;
  reg acc_barrier;
  reg [NWC-1:0] acc_cand;
  reg acc_pick_valid;
  reg [CW-1:0] acc_pick;
  reg acc_free_any;
  reg [EW-1:0] acc_free_entry;

  // ACKNOWLEDGEMENT
  reg [NWC-1:0] ack_go;
  reg [NHAZ-1:0] ack_free;
  reg [NWC-1:0] ack_valid_q;
  reg [NWC-1:0] ack_err_q;

  // BURST FORMER
  reg fm_active_q;
  reg fm_drop_q;
  reg [CW-1:0] fm_client_q;
  reg [EW-1:0] fm_entry_q;
  reg [31:0] fm_addr_q;
  reg [31:0] fm_baddr_q;
  reg [LB-1:0] fm_off_q;
  reg [LB-1:0] fm_endoff_q;
  reg [NW-1:0] fm_beats_q;
  reg [NW-1:0] fm_words_q;
  reg [4:0] fm_left_q;  // beats left in the open burst, zero at a burst start
  reg [4:0] fm_btot_q;
  reg fm_first_q;
  reg [BUS_W-1:0] fm_carry_q;
  reg [NWC-1:0] dat_ready_q;

  reg [BUS_W-1:0] word_in;
  wire dat_fire = |(dat_ready_q & wr_dat_valid);
  wire word_need = (fm_words_q != {NW{1'b0}});
  reg [BUS_W-1:0] beat_data;
  reg [BUS_BYTES-1:0] beat_strb;
  reg [TBW-1:0] to_bound;
  reg [4:0] blen;
  wire burst_start = (fm_left_q == 5'd0);
  wire [4:0] blen_eff = burst_start ? blen : fm_left_q;
  wire [4:0] btot = burst_start ? blen : fm_btot_q;
  wire [31:0] baddr = burst_start ? fm_addr_q : fm_baddr_q;
  wire room_now;
  wire push;
  wire burst_end;
  wire drop_take;
  wire fm_finish;
  wire fm_free;

  // ISSUE SELECTION
  reg [CW-1:0] sel_rr_q;
  reg [NWC-1:0] sel_elig;
  reg [NWC-1:0] sel_drop_c;
  reg [NWC-1:0] sel_head_ok;
  reg [NWC-1:0] sel_taking;
  reg sel_valid;
  reg [CW-1:0] sel_client;
  reg [EW-1:0] sel_entry;
  reg sel_drop;
  reg sel_bypass;  // the request accepted in this cycle is taken at once

  // WRITE DATA BUFFER
  reg [BUS_W+BUS_BYTES:0] wb_mem[0:WDEPTH-1];
  reg [WPW-1:0] wb_wptr_q;
  reg [WPW-1:0] wb_rptr_q;
  reg [WPW:0] wb_count_q;
  reg [WPW:0] wb_commit_q;
  reg w_valid_q;
  reg [BUS_W-1:0] w_data_q;
  reg [BUS_BYTES-1:0] w_strb_q;
  reg w_last_q;
  wire w_pop = w_valid_q & mem_w_ready;
  wire [WPW:0] wb_count_after_pop = wb_count_q - {{WPW{1'b0}}, w_pop};
  wire [WPW:0] wb_count_n = wb_count_after_pop + {{WPW{1'b0}}, push};
  wire [WPW:0] wb_commit_n;
  wire [WPW-1:0] wb_rptr_n = wb_rptr_q + {{(WPW - 1) {1'b0}}, w_pop};

  // ADDRESS QUEUE
  reg [AWCW-1:0] aw_count_q;
  wire aw_in_ready;
  wire [AW_REC-1:0] aw_out;
  reg [LDM_IDW-1:0] aw_id_rec;
  wire aw_pop = mem_aw_valid & mem_aw_ready;
  wire [AWCW-1:0] aw_count_n;

  // RESPONSES AND ERRORS
  reg b_ready_q;
  wire b_fire = mem_b_valid & b_ready_q;
  wire [EW-1:0] b_entry = mem_b_id[EW-1:0];
  reg err_valid_q;
  reg [27:0] err_tag_q;
  reg [31:0] err_addr_q;
  reg [15:0] err_count_q;

  // ACCEPTED REQUEST FIELDS
  always @* begin
    acc_client  = {CW{1'b0}};
    acc_addr    = 32'd0;
    acc_bytes   = 9'd0;
    acc_item    = 24'd0;
    acc_more    = 1'b0;
    acc_barrier = 1'b0;
    for (i = 0; i < NWC; i = i + 1) begin
      if (req_fire[i]) begin
        acc_client  = i[CW-1:0];
        acc_addr    = wr_req_addr[i*32+:32];
        acc_bytes   = wr_req_bytes[i*9+:9];
        acc_item    = wr_req_item[i*24+:24];
        acc_more    = wr_req_more[i];
        acc_barrier = wr_req_barrier[i];
      end
    end
  end

  wire [9:0] acc_words_sum = {1'b0, acc_bytes} + BUS_BYTES[9:0] - 10'd1;
  wire [9:0] acc_beats_sum = acc_words_sum + {{(10 - LB) {1'b0}}, acc_addr[LB-1:0]};
  wire [NW-1:0] acc_words = acc_words_sum[9:LB];
  wire [NW-1:0] acc_beats = acc_beats_sum[9:LB];
  wire unused_bits = &{1'b0, aw_in_ready, acc_beats_sum[LB-1:0]};
  wire [31:0] acc_hi = acc_addr + {23'd0, acc_bytes};

  // ORDER QUEUE HEADS
  always @* begin
    for (c = 0; c < NWC; c = c + 1) begin
      iss_head[c]    = ord_mem[c][ord_iss_q[c][EW-1:0]];
      ack_head[c]    = ord_mem[c][ord_ack_q[c][EW-1:0]];
      iss_pending[c] = (ord_iss_q[c] != ord_wr_q[c]);
    end
  end

  // ACKNOWLEDGEMENTS IN CLIENT ORDER
  always @* begin
    ack_free = {NHAZ{1'b0}};
    for (c = 0; c < NWC; c = c + 1) begin
      ack_go[c] = (ord_ack_q[c] != ord_iss_q[c]) && ent_fin[ack_head[c]];
      if (ack_go[c]) ack_free[ack_head[c]] = 1'b1;
    end
  end

  // BURST LENGTH
  // A burst ends at 16 beats, at the end of the request or at the burst boundary.
  always @* begin
    to_bound = BOUND_BEATS[TBW-1:0] - {1'b0, fm_addr_q[BLOG-1:LB]};
    blen = 5'd16;
    if ({{(TBW - 5) {1'b0}}, blen} > to_bound) blen = to_bound[4:0];
    if ({{(NW - 5) {1'b0}}, blen} > fm_beats_q) blen = fm_beats_q[4:0];
  end

  // REALIGNMENT AND STROBES
  always @* begin
    word_in = {BUS_W{1'b0}};
    for (c = 0; c < NWC; c = c + 1) begin
      if (dat_ready_q[c]) word_in = word_in | wr_dat_data[c*BUS_W+:BUS_W];
    end
  end

  // A beat is the pair of the new word and the carried one, shifted down by
  // the whole bytes that the start offset leaves over.
  wire [2*BUS_W-1:0] word_pair = {word_in, fm_carry_q};

  always @* begin
    off = {{(32 - LB) {1'b0}}, fm_off_q};
    endoff = {{(32 - LB) {1'b0}}, fm_endoff_q};
    beat_data = {BUS_W{1'b0}};
    for (i = 0; i < BUS_BYTES; i = i + 1) begin
      if (fm_off_q == i[LB-1:0]) beat_data = word_pair[(BUS_BYTES-i)*8+:BUS_W];
      beat_strb[i] = (!fm_first_q || i >= off) &&
          (fm_beats_q != NW_ONE || endoff == 0 || i < endoff);
    end
  end

  assign room_now = (wb_count_q != W_FULL) && (aw_count_q != AW_FULL);
  assign push = fm_active_q && !fm_drop_q && (word_need ? dat_fire : room_now);
  assign burst_end = push && (blen_eff == 5'd1);
  assign drop_take = fm_active_q && fm_drop_q && dat_fire;
  assign fm_finish = (push && fm_beats_q == NW_ONE) || (drop_take && fm_words_q == NW_ONE);
  assign fm_free = !fm_active_q || fm_finish;

  // ISSUE SELECTION
  // A queued request is taken only once its data has arrived, so a slow client does not hold
  // the former. Two cases go ahead of their data to keep one client's requests back to back:
  // the request accepted in this cycle (unless it is a barrier), and the next request of the
  // client whose last word is taken now. Clients deliver the data of an accepted request
  // without waiting on memory, so the former waits a few cycles at most.
  always @* begin
    for (c = 0; c < NWC; c = c + 1) begin
      sel_drop_c[c] = unit_q[c] == UNIT_DROP || (unit_q[c] == UNIT_IDLE && wr_stop);
      sel_taking[c] = fm_active_q && fm_client_q == c[CW-1:0] && dat_fire;
      sel_head_ok[c] = iss_pending[c] ?
          (sel_drop_c[c] || ent_wait_q[iss_head[c]] == {NHAZ{1'b0}}) :
          (req_fire[c] && (sel_drop_c[c] || !wr_req_barrier[c]));
      sel_elig[c] = sel_head_ok[c] && (wr_dat_valid[c] || sel_taking[c] || !iss_pending[c]);
    end
    sel_valid  = 1'b0;
    sel_client = {CW{1'b0}};
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (sel_elig[c]) begin
        sel_valid  = 1'b1;
        sel_client = c[CW-1:0];
      end
    end
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (sel_elig[c] && c[CW-1:0] >= sel_rr_q) sel_client = c[CW-1:0];
    end
    sel_valid  = sel_valid && fm_free;
    sel_entry  = {EW{1'b0}};
    sel_drop   = 1'b0;
    sel_bypass = 1'b0;
    for (c = 0; c < NWC; c = c + 1) begin
      if (sel_client == c[CW-1:0]) begin
        sel_entry  = iss_pending[c] ? iss_head[c] : acc_entry_q;
        sel_drop   = sel_drop_c[c];
        sel_bypass = !iss_pending[c];
      end
    end
  end

  // Fields of the selected request, from the table or straight from the client
  wire [31:0] sel_lo = sel_bypass ? acc_addr : ent_lo_q[sel_entry];
  wire [LB-1:0] sel_endoff = sel_bypass ? acc_hi[LB-1:0] : ent_hi_q[sel_entry][LB-1:0];
  wire [NW-1:0] sel_words = sel_bypass ? acc_words : ent_words_q[sel_entry];
  wire [NW-1:0] sel_beats = sel_bypass ? acc_beats : ent_beats_q[sel_entry];
  wire sel_more = sel_bypass ? acc_more : ent_more_q[sel_entry];

  // ACCEPTANCE ARBITER
  // The ready of the next cycle goes to one client that holds a request now. A client
  // that is accepted in this cycle gets it again only when no other client waits.
  always @* begin
    acc_cand = wr_req_valid & ~req_fire;
    if (acc_cand == {NWC{1'b0}}) acc_cand = req_fire;
    acc_pick_valid = 1'b0;
    acc_pick = {CW{1'b0}};
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (acc_cand[c]) begin
        acc_pick_valid = 1'b1;
        acc_pick = c[CW-1:0];
      end
    end
    for (c = NWC - 1; c >= 0; c = c - 1) begin
      if (acc_cand[c] && c[CW-1:0] >= acc_rr_q) acc_pick = c[CW-1:0];
    end
    acc_free_any   = 1'b0;
    acc_free_entry = {EW{1'b0}};
    for (e = NHAZ - 1; e >= 0; e = e - 1) begin
      if (!ent_inuse_n[e]) begin
        acc_free_any   = 1'b1;
        acc_free_entry = e[EW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= {NWC{1'b0}};
      acc_entry_q <= {EW{1'b0}};
      acc_rr_q    <= {CW{1'b0}};
    end else begin
      req_ready_q <= {NWC{1'b0}};
      if (acc_pick_valid && acc_free_any) begin
        req_ready_q[acc_pick] <= 1'b1;
        acc_entry_q <= acc_free_entry;
        acc_rr_q <= (acc_pick == NWC[CW-1:0] - 1'b1) ? {CW{1'b0}} : acc_pick + 1'b1;
      end
    end
  end

  // ENTRY NEXT STATE
  // An entry is acknowledged in the cycle its last response returns. Its finish flag is kept
  // apart from the in-use flags, which the acknowledgements clear.
  always @* begin
    for (e = 0; e < NHAZ; e = e + 1) begin
      ent_bout_n[e] = ent_bout_q[e];
      if (burst_end && fm_entry_q == e[EW-1:0]) ent_bout_n[e] = ent_bout_n[e] + 1'b1;
      if (b_fire && b_entry == e[EW-1:0]) ent_bout_n[e] = ent_bout_n[e] - 1'b1;
      ent_issued_n[e] = ent_issued_q[e] | (fm_finish && fm_entry_q == e[EW-1:0]);
      if (acc_fire && acc_entry_q == e[EW-1:0]) ent_issued_n[e] = 1'b0;
      ent_fin[e]   = ent_inuse_q[e] && ent_issued_n[e] && ent_bout_n[e] == {BOW{1'b0}};
      ent_err_n[e] = ent_err_q[e] || (b_fire && mem_b_err && b_entry == e[EW-1:0]);
    end
  end

  always @* begin
    for (e = 0; e < NHAZ; e = e + 1) begin
      ent_inuse_n[e] = (ent_inuse_q[e] & ~ack_free[e]) || (acc_fire && acc_entry_q == e[EW-1:0]);
      ent_done_n[e]  = ent_inuse_n[e] && ent_issued_n[e] && ent_bout_n[e] == {BOW{1'b0}};
    end
  end

  // ENTRY TABLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_inuse_q  <= {NHAZ{1'b0}};
      ent_haz_q    <= {NHAZ{1'b0}};
      ent_issued_q <= {NHAZ{1'b0}};
      ent_drop_q   <= {NHAZ{1'b0}};
      ent_err_q    <= {NHAZ{1'b0}};
      for (e = 0; e < NHAZ; e = e + 1) begin
        ent_wait_q[e] <= {NHAZ{1'b0}};
        ent_bout_q[e] <= {BOW{1'b0}};
      end
    end else begin
      ent_inuse_q  <= ent_inuse_n;
      ent_haz_q    <= ent_inuse_n & ~ent_done_n;
      ent_issued_q <= ent_issued_n;
      for (e = 0; e < NHAZ; e = e + 1) begin
        ent_bout_q[e] <= ent_bout_n[e];
        ent_wait_q[e] <= ent_wait_q[e] & ~ack_free;
        if (b_fire && mem_b_err && b_entry == e[EW-1:0]) ent_err_q[e] <= 1'b1;
        if (acc_fire && acc_entry_q == e[EW-1:0]) begin
          ent_err_q[e]  <= 1'b0;
          ent_drop_q[e] <= 1'b0;
          ent_wait_q[e] <= acc_barrier ? (ent_inuse_q & ~ack_free) : {NHAZ{1'b0}};
        end
        if (sel_valid && sel_entry == e[EW-1:0]) ent_drop_q[e] <= sel_drop;
      end
    end
  end

  // Request fields are data and need no reset.
  always @(posedge clk) begin
    if (acc_fire) begin
      ent_lo_q[acc_entry_q]     <= acc_addr;
      ent_hi_q[acc_entry_q]     <= acc_hi;
      ent_item_q[acc_entry_q]   <= acc_item;
      ent_client_q[acc_entry_q] <= acc_client;
      ent_more_q[acc_entry_q]   <= acc_more;
      ent_words_q[acc_entry_q]  <= acc_words;
      ent_beats_q[acc_entry_q]  <= acc_beats;
    end
  end

  // ORDER QUEUES AND UNITS
  always @(posedge clk) begin
    for (c = 0; c < NWC; c = c + 1) begin
      if (acc_fire && acc_client == c[CW-1:0]) ord_mem[c][ord_wr_q[c][EW-1:0]] <= acc_entry_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NWC; c = c + 1) begin
        ord_wr_q[c]  <= {(EW + 1) {1'b0}};
        ord_iss_q[c] <= {(EW + 1) {1'b0}};
        ord_ack_q[c] <= {(EW + 1) {1'b0}};
        unit_q[c]    <= UNIT_IDLE;
      end
    end else begin
      for (c = 0; c < NWC; c = c + 1) begin
        if (acc_fire && acc_client == c[CW-1:0]) ord_wr_q[c] <= ord_wr_q[c] + 1'b1;
        if (ack_go[c]) ord_ack_q[c] <= ord_ack_q[c] + 1'b1;
        if (sel_valid && sel_client == c[CW-1:0]) begin
          ord_iss_q[c] <= ord_iss_q[c] + 1'b1;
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
  wire fm_active_n = sel_valid || (fm_active_q && !fm_finish);
  wire [CW-1:0] fm_client_n = sel_valid ? sel_client : fm_client_q;
  wire fm_drop_n = sel_valid ? sel_drop : fm_drop_q;
  wire [NW-1:0] fm_words_n = sel_valid ? sel_words : fm_words_q - {{(NW - 1) {1'b0}}, dat_fire};
  wire fm_room_n = (wb_count_n != W_FULL) && (aw_count_n != AW_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_active_q <= 1'b0;
      fm_drop_q   <= 1'b0;
      fm_client_q <= {CW{1'b0}};
      fm_entry_q  <= {EW{1'b0}};
      fm_addr_q   <= 32'd0;
      fm_baddr_q  <= 32'd0;
      fm_off_q    <= {LB{1'b0}};
      fm_endoff_q <= {LB{1'b0}};
      fm_beats_q  <= {NW{1'b0}};
      fm_words_q  <= {NW{1'b0}};
      fm_left_q   <= 5'd0;
      fm_btot_q   <= 5'd0;
      fm_first_q  <= 1'b0;
      dat_ready_q <= {NWC{1'b0}};
      sel_rr_q    <= {CW{1'b0}};
    end else begin
      fm_active_q <= fm_active_n;
      fm_drop_q   <= fm_drop_n;
      fm_client_q <= fm_client_n;
      fm_words_q  <= fm_words_n;
      if (sel_valid) begin
        fm_entry_q  <= sel_entry;
        fm_addr_q   <= {sel_lo[31:LB], {LB{1'b0}}};
        fm_off_q    <= sel_lo[LB-1:0];
        fm_endoff_q <= sel_endoff;
        fm_beats_q  <= sel_drop ? {NW{1'b0}} : sel_beats;
        fm_left_q   <= 5'd0;
        fm_first_q  <= 1'b1;
        sel_rr_q    <= (sel_client == NWC[CW-1:0] - 1'b1) ? {CW{1'b0}} : sel_client + 1'b1;
      end else if (push) begin
        fm_addr_q  <= fm_addr_q + BUS_BYTES;
        fm_beats_q <= fm_beats_q - 1'b1;
        fm_first_q <= 1'b0;
        fm_left_q  <= blen_eff - 5'd1;
        if (burst_start) begin
          fm_baddr_q <= fm_addr_q;
          fm_btot_q  <= blen;
        end
      end
      dat_ready_q <= {NWC{1'b0}};
      if (fm_active_n && fm_words_n != {NW{1'b0}} && (fm_drop_n || fm_room_n)) begin
        dat_ready_q[fm_client_n] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dat_fire) fm_carry_q <= word_in;
  end

  // WRITE DATA BUFFER
  // W is shown only for beats of complete bursts, so a burst leaves without gaps.
  assign wb_commit_n = wb_commit_q - {{WPW{1'b0}}, w_pop} + (burst_end ? {{(WPW - 4) {1'b0}}, btot} : {(WPW + 1) {1'b0}});

  always @(posedge clk) begin
    if (push) wb_mem[wb_wptr_q] <= {burst_end, beat_strb, beat_data};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_wptr_q   <= {WPW{1'b0}};
      wb_rptr_q   <= {WPW{1'b0}};
      wb_count_q  <= {(WPW + 1) {1'b0}};
      wb_commit_q <= {(WPW + 1) {1'b0}};
      w_valid_q   <= 1'b0;
      w_data_q    <= {BUS_W{1'b0}};
      w_strb_q    <= {BUS_BYTES{1'b0}};
      w_last_q    <= 1'b0;
    end else begin
      if (push) wb_wptr_q <= wb_wptr_q + 1'b1;
      wb_rptr_q   <= wb_rptr_n;
      wb_count_q  <= wb_count_n;
      wb_commit_q <= wb_commit_n;
      w_valid_q   <= (wb_commit_n != {(WPW + 1) {1'b0}});
      if (wb_count_after_pop == {(WPW + 1) {1'b0}}) begin
        if (push) {w_last_q, w_strb_q, w_data_q} <= {burst_end, beat_strb, beat_data};
      end else begin
        {w_last_q, w_strb_q, w_data_q} <= wb_mem[wb_rptr_n];
      end
    end
  end

  assign mem_w_valid = w_valid_q;
  assign mem_w_data  = w_data_q;
  assign mem_w_strb  = w_strb_q;
  assign mem_w_last  = w_last_q;

  // ADDRESS QUEUE
  always @* begin
    aw_id_rec = {LDM_IDW{1'b0}};
    aw_id_rec[EW-1:0] = fm_entry_q;
  end

  assign aw_count_n = aw_count_q + {{(AWCW - 1) {1'b0}}, burst_end} - {{(AWCW - 1) {1'b0}}, aw_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_count_q <= {AWCW{1'b0}};
    else aw_count_q <= aw_count_n;
  end

  ldm_fifo #(
      .WIDTH(AW_REC),
      .DEPTH(AWDEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_end),
      .in_ready (aw_in_ready),
      .in_data  ({aw_id_rec, baddr, btot[3:0] - 4'd1}),
      .out_valid(mem_aw_valid),
      .out_ready(mem_aw_ready),
      .out_data (aw_out)
  );

  assign mem_aw_id   = aw_out[AW_REC-1-:LDM_IDW];
  assign mem_aw_addr = aw_out[LDM_BLENW+:32];
  assign mem_aw_len  = aw_out[LDM_BLENW-1:0];

  // WRITE RESPONSES AND ERROR CAPTURE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ready_q   <= 1'b0;
      err_valid_q <= 1'b0;
      err_tag_q   <= 28'd0;
      err_addr_q  <= 32'd0;
      err_count_q <= 16'd0;
    end else begin
      b_ready_q <= 1'b1;
      if (wr_err_clear) begin
        err_valid_q <= 1'b0;
        err_tag_q   <= 28'd0;
        err_addr_q  <= 32'd0;
        err_count_q <= 16'd0;
      end
      if (b_fire && mem_b_err && !ent_err_q[b_entry]) begin
        if (wr_err_clear || err_count_q != 16'hFFFF) begin
          err_count_q <= (wr_err_clear ? 16'd0 : err_count_q) + 16'd1;
        end
        if (wr_err_clear || !err_valid_q) begin
          err_valid_q <= 1'b1;
          err_tag_q   <= {{(LDM_CLIW - CW) {1'b0}}, ent_client_q[b_entry], ent_item_q[b_entry]};
          err_addr_q  <= ent_lo_q[b_entry];
        end
      end
    end
  end

  // ACK OUTPUTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= {NWC{1'b0}};
      ack_err_q   <= {NWC{1'b0}};
    end else begin
      ack_valid_q <= ack_go;
      for (c = 0; c < NWC; c = c + 1) begin
        ack_err_q[c] <= ack_go[c] && (ent_err_n[ack_head[c]] || ent_drop_q[ack_head[c]]);
      end
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < NHAZ; g = g + 1) begin : g_haz
      assign haz_lo[g*32+:32] = ent_lo_q[g];
      assign haz_hi[g*32+:32] = ent_hi_q[g];
    end
  endgenerate

  assign haz_valid = ent_haz_q;
  assign wr_req_ready = req_ready_q;
  assign wr_dat_ready = dat_ready_q;
  assign wr_ack_valid = ack_valid_q;
  assign wr_ack_err = ack_err_q;
  assign mem_b_ready = b_ready_q;
  assign wr_err_valid = err_valid_q;
  assign wr_err_tag = err_tag_q;
  assign wr_err_addr = err_addr_q;
  assign wr_err_count = err_count_q;

  // Pending pulses and readies keep the gated clock running until they settle.
  assign wr_busy = (|ent_inuse_q) || fm_active_q || (wb_count_q != {(WPW + 1) {1'b0}}) ||
      (aw_count_q != {AWCW{1'b0}}) || (|ack_valid_q) || (|req_ready_q) || (|dat_ready_q);

endmodule
