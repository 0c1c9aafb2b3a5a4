// Formal environment and properties of the read engine, bound into ldm_gather.
module ldm_gather_fv #(
    parameter int NRC         = 3,
    parameter int BUS_BYTES   = 4,
    parameter int BURST_BOUND = 1024,
    parameter int NHAZ        = 2,
    parameter int NSLOT       = 3,
    parameter int BURST_BEATS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NRC-1:0] rd_active,

    input logic [            NRC-1:0] rd_req_valid,
    input logic [            NRC-1:0] rd_req_ready,
    input logic [         NRC*32-1:0] rd_req_addr,
    input logic [          NRC*9-1:0] rd_req_bytes,
    input logic [            NRC-1:0] rd_rsp_valid,
    input logic [            NRC-1:0] rd_rsp_ready,
    input logic [            NRC-1:0] rd_rsp_last,

    input logic [   NHAZ-1:0] haz_valid,
    input logic [NHAZ*32-1:0] haz_lo,
    input logic [NHAZ*32-1:0] haz_hi,
    input logic [   NHAZ-1:0] haz_next,
    input logic [       31:0] haz_next_lo,
    input logic [       31:0] haz_next_hi,

    input logic        mem_ar_valid,
    input logic        mem_ar_ready,
    input logic [ 2:0] mem_ar_id,
    input logic [ 3:0] mem_ar_len,
    input logic        mem_r_valid,
    input logic        mem_r_ready,
    input logic [ 2:0] mem_r_id,
    input logic        mem_r_last,

    input logic                            issue_fire,
    input logic [                 NRC-1:0] issue_grant,
    input logic [32-$clog2(BUS_BYTES)-1:0] issue_word,
    input logic [                     3:0] issue_len,
    input logic                            issue_last,
    input logic [(NSLOT > 1 ? $clog2(NSLOT) : 1)-1:0] free_slot,
    input logic [                           NSLOT-1:0] slot_busy,
    input logic [                 NRC-1:0] lacking,
    input logic [                 NRC-1:0] slot_ok,
    input logic                            sched_fire,
    input logic [                 NRC-1:0] sched_grant,
    input logic [(NSLOT > 1 ? $clog2(NSLOT) : 1)-1:0] sched_slot,
    input logic [                     3:0] sched_beat,
    input logic                            sched_end,
    input logic                            beat_in,
    input logic                            op2_valid,
    input logic [ (NRC > 1 ? $clog2(NRC) : 1)-1:0] op2_client,

    // Design state for the induction invariants
    input logic                                    op1_valid,
    input logic [ (NRC > 1 ? $clog2(NRC) : 1)-1:0] op1_client,
    input logic [                         NRC-1:0] cand_valid,
    input logic [  NRC*(32-$clog2(BUS_BYTES))-1:0] cand_word,
    input logic [                         NRC-1:0] head_new,
    input logic [                         NRC-1:0] haz_hit_table,
    input logic [                         NRC-1:0] haz_hit_q,
    input logic [                        NHAZ-1:0] haz_seen,
    input logic [                        NHAZ-1:0] haz_announced,
    input logic                                    haz_new
);

  localparam int BOFF = $clog2(BUS_BYTES);
  localparam int WORDW = 32 - BOFF;
  localparam int SLOTW = (NSLOT > 1) ? $clog2(NSLOT) : 1;
  localparam int ORDER_DEPTH = 1 << SLOTW;
  localparam int CNTW = SLOTW + 1;
  localparam int CLIW = (NRC > 1) ? $clog2(NRC) : 1;
  localparam int BOUND_WORDS = BURST_BOUND / BUS_BYTES;
  localparam int BOUNDW = $clog2(BOUND_WORDS);
  localparam int ADDR_LIMIT = 1 << 16;  // size of the lowest and the highest address window
  localparam logic [32:0] ADDR_TOP = 33'h1_0000_0000;

  function automatic logic [CLIW-1:0] client_of(input logic [NRC-1:0] onehot);
    client_of = '0;
    for (int k = 0; k < NRC; k++) if (onehot[k]) client_of = client_of | CLIW'(k);
  endfunction

  // DESIGN STATE
  // Slot, queue and splitter registers, read by name for the invariants.
  logic [               NSLOT*4-1:0] rtl_slot_len;
  logic [               NSLOT*5-1:0] rtl_slot_rcvd;
  logic [NRC*ORDER_DEPTH*SLOTW-1:0] rtl_order_list;
  logic [             NRC*SLOTW-1:0] rtl_order_wp;
  logic [             NRC*SLOTW-1:0] rtl_order_rp;
  logic [              NRC*CNTW-1:0] rtl_order_count;
  logic [                 NRC*4-1:0] rtl_read_beat;
  logic [                 NRC*2-1:0] rtl_req_count;
  logic [                   NRC-1:0] rtl_req_ready;
  logic [                   NRC-1:0] rtl_req_started;
  logic [                 NRC*7-1:0] rtl_req_rem;
  logic [         NRC*2*WORDW-1:0] rtl_entry_word;
  logic [         NRC*2*WORDW-1:0] rtl_entry_last;
  logic [               NRC*2*7-1:0] rtl_entry_beats;
  logic [                     6:0] free_count;

  assign free_count = 7'(ldm_gather.free_count);

  for (genvar s = 0; s < NSLOT; s++) begin : g_rtl_slot
    assign rtl_slot_len[4*s+:4]  = ldm_gather.slot_len[s];
    assign rtl_slot_rcvd[5*s+:5] = ldm_gather.slot_rcvd[s];
  end

  for (genvar k = 0; k < NRC; k++) begin : g_rtl_client
    assign rtl_order_list[ORDER_DEPTH*SLOTW*k+:ORDER_DEPTH*SLOTW] = ldm_gather.order_list[k];
    assign rtl_order_wp[SLOTW*k+:SLOTW] = ldm_gather.order_wp[k];
    assign rtl_order_rp[SLOTW*k+:SLOTW] = ldm_gather.order_rp[k];
    assign rtl_order_count[CNTW*k+:CNTW] = ldm_gather.order_count[k];
    assign rtl_read_beat[4*k+:4] = ldm_gather.read_beat[k];
    assign rtl_req_count[2*k+:2] = ldm_gather.g_client[k].u_req.count;
    assign rtl_req_ready[k] = ldm_gather.g_client[k].u_req.req_ready;
    assign rtl_req_started[k] = ldm_gather.g_client[k].u_req.started;
    assign rtl_req_rem[7*k+:7] = ldm_gather.g_client[k].u_req.cur_rem;
    for (genvar i = 0; i < 2; i++) begin : g_entry
      assign rtl_entry_word[WORDW*(2*k+i)+:WORDW] = ldm_gather.g_client[k].u_req.entry_word[i];
      assign rtl_entry_last[WORDW*(2*k+i)+:WORDW] = ldm_gather.g_client[k].u_req.entry_last[i];
      assign rtl_entry_beats[7*(2*k+i)+:7] = ldm_gather.g_client[k].u_req.entry_beats[i];
    end
  end

  // RESET
  // The first cycle is in reset and the engine runs from the second on.
  logic start = 1'b1;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    start    <= 1'b0;
    checking <= !start;
  end

  always_comb begin
    if (start) assume (!rst_n);
    else assume (rst_n);
  end

  // JOB SCOPE
  // The set of active clients is one job's and holds still.
  logic [NRC-1:0] active_q;

  always_ff @(posedge clk) active_q <= rd_active;

  always_comb if (!start) assume (rd_active == active_q);

  // CLIENT REQUESTS
  logic [NRC-1:0] req_wait_q;
  logic [NRC*32-1:0] req_addr_q;
  logic [NRC*9-1:0] req_bytes_q;

  always_ff @(posedge clk) begin
    req_wait_q  <= rd_req_valid & ~rd_req_ready;
    req_addr_q  <= rd_req_addr;
    req_bytes_q <= rd_req_bytes;
  end

  for (genvar c = 0; c < NRC; c++) begin : g_req_env
    wire [31:0] addr = rd_req_addr[32*c+:32];
    wire [ 8:0] bytes = rd_req_bytes[9*c+:9];

    always_comb begin
      if (rst_n && rd_req_valid[c]) begin
        assume (!addr[0] && !bytes[0] && bytes >= 9'd2 && bytes <= 9'd256);
        // The lowest or the highest 64 KB, so a request can end at 2^32
        assume ({1'b0, addr} + 33'(bytes) <= 33'(ADDR_LIMIT) ||
            ({1'b0, addr} >= ADDR_TOP - 33'(ADDR_LIMIT) && {1'b0, addr} + 33'(bytes) <= ADDR_TOP));
      end
      if (!start && req_wait_q[c]) begin
        assume (rd_req_valid[c]);
        assume (addr == req_addr_q[32*c+:32] && bytes == req_bytes_q[9*c+:9]);
      end
    end
  end

  // HAZARD ENTRIES
  // The write engine changes an entry's bounds only while it is invalid. It
  // announces at most one entry a cycle, and an announced entry that turns
  // valid at the next edge takes the announced bounds. Entries may also turn
  // valid unannounced, and announced ones may stay invalid.
  logic [NHAZ-1:0] haz_valid_q;
  logic [NHAZ*32-1:0] haz_lo_q;
  logic [NHAZ*32-1:0] haz_hi_q;
  logic [NHAZ-1:0] haz_next_q;
  logic [31:0] haz_next_lo_q;
  logic [31:0] haz_next_hi_q;

  always_ff @(posedge clk) begin
    haz_valid_q   <= haz_valid;
    haz_lo_q      <= haz_lo;
    haz_hi_q      <= haz_hi;
    haz_next_q    <= haz_next;
    haz_next_lo_q <= haz_next_lo;
    haz_next_hi_q <= haz_next_hi;
  end

  always_comb assume ((haz_next & (haz_next - 1'b1)) == '0);

  for (genvar e = 0; e < NHAZ; e++) begin : g_haz_env
    always_comb begin
      if (!start && haz_valid_q[e] && haz_valid[e]) begin
        assume (haz_lo[32*e+:32] == haz_lo_q[32*e+:32]);
        assume (haz_hi[32*e+:32] == haz_hi_q[32*e+:32]);
      end
      if (!start && haz_next_q[e] && !haz_valid_q[e] && haz_valid[e]) begin
        assume (haz_lo[32*e+:32] == haz_next_lo_q && haz_hi[32*e+:32] == haz_next_hi_q);
      end
    end
  end

  // MEMORY MODEL
  // Responses come only for open IDs, len + 1 beats each, in any order and
  // interleaving.
  logic [NSLOT-1:0] id_open;
  logic [      4:0] id_beats[NSLOT];
  logic [      4:0] id_len  [NSLOT];
  wire ar_take = mem_ar_valid && mem_ar_ready;
  wire r_take = mem_r_valid && mem_r_ready;
  wire [SLOTW-1:0] ar_slot = mem_ar_id[SLOTW-1:0];
  wire [SLOTW-1:0] r_slot = mem_r_id[SLOTW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open <= '0;
      for (int s = 0; s < NSLOT; s++) begin
        id_beats[s] <= '0;
        id_len[s]   <= '0;
      end
    end else begin
      if (r_take) begin
        id_beats[r_slot] <= id_beats[r_slot] + 5'd1;
        if (mem_r_last) id_open[r_slot] <= 1'b0;
      end
      if (ar_take) begin
        id_open[ar_slot]  <= 1'b1;
        id_beats[ar_slot] <= '0;
        id_len[ar_slot]   <= {1'b0, mem_ar_len} + 5'd1;
      end
    end
  end

  always_comb begin
    if (mem_r_valid) begin
      assume (mem_r_ready);
      assume (32'(mem_r_id) < NSLOT && id_open[r_slot]);
      assume (mem_r_last == (id_beats[r_slot] + 5'd1 == id_len[r_slot]));
    end
  end

  // SLOT SHADOW
  logic [CLIW-1:0] slot_owner[NSLOT];
  logic [     4:0] slot_len  [NSLOT];
  logic [     4:0] slot_in   [NSLOT];
  logic [     4:0] slot_out  [NSLOT];
  logic [     3:0] slot_seq  [NSLOT];
  logic [     3:0] seq_take  [NRC];
  logic [     3:0] seq_done  [NRC];
  logic [     7:0] pending   [NRC];
  logic [CLIW-1:0] op1_owner;
  logic [CLIW-1:0] op2_owner;
  logic            op1_live;
  logic            op2_live;
  wire  [CLIW-1:0] issue_client = client_of(issue_grant);
  wire  [CLIW-1:0] sched_client = client_of(sched_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NSLOT; s++) begin
        slot_owner[s] <= '0;
        slot_len[s]   <= '0;
        slot_in[s]    <= '0;
        slot_out[s]   <= '0;
        slot_seq[s]   <= '0;
      end
      for (int k = 0; k < NRC; k++) begin
        seq_take[k] <= '0;
        seq_done[k] <= '0;
        pending[k]  <= '0;
      end
      op1_live  <= 1'b0;
      op2_live  <= 1'b0;
      op1_owner <= '0;
      op2_owner <= '0;
    end else begin
      if (beat_in) slot_in[r_slot] <= slot_in[r_slot] + 5'd1;
      if (sched_fire) slot_out[sched_slot] <= slot_out[sched_slot] + 5'd1;
      if (sched_fire && sched_end) seq_done[sched_client] <= seq_done[sched_client] + 4'd1;
      if (issue_fire) begin
        slot_owner[free_slot] <= issue_client;
        slot_len[free_slot]   <= {1'b0, issue_len} + 5'd1;
        slot_in[free_slot]    <= '0;
        slot_out[free_slot]   <= '0;
        slot_seq[free_slot]   <= seq_take[issue_client];
        seq_take[issue_client] <= seq_take[issue_client] + 4'd1;
      end
      for (int k = 0; k < NRC; k++) begin
        pending[k] <= pending[k] + 8'(beat_in && (slot_owner[r_slot] == CLIW'(k))) -
            8'(op2_valid && (op2_client == CLIW'(k)));
      end
      op1_live  <= sched_fire;
      op1_owner <= sched_client;
      op2_live  <= op1_live;
      op2_owner <= op1_owner;
    end
  end

  // INDUCTION INVARIANTS
  // These tie the environment's counters and the slot shadow to the design
  // state, so that k-induction closes. Each one is checked like a property,
  // and each task takes only the groups its properties need.
  function automatic logic [3:0] d_len(input int s);
    d_len = rtl_slot_len[4*s+:4];
  endfunction

  function automatic logic [4:0] d_rcvd(input int s);
    d_rcvd = rtl_slot_rcvd[5*s+:5];
  endfunction

  function automatic logic [SLOTW-1:0] d_list(input int k, input logic [SLOTW-1:0] i);
    d_list = rtl_order_list[ORDER_DEPTH*SLOTW*k+SLOTW*i+:SLOTW];
  endfunction

`ifdef FV_INV_IDS
  // IDs against slots
  for (genvar s = 0; s < NSLOT; s++) begin : g_inv_id
    wire ar_wait = mem_ar_valid && mem_ar_id == 3'(s);

    always_comb begin
      if (!start) begin
        ap_inv_open_busy : assert (!id_open[s] || slot_busy[s]);
        if (id_open[s]) begin
          ap_inv_open_len : assert (id_len[s] == {1'b0, d_len(s)} + 5'd1);
          ap_inv_open_beats : assert (id_beats[s] == d_rcvd(s) && id_beats[s] < id_len[s]);
        end
        if (slot_busy[s]) begin
          ap_inv_shadow_len : assert (slot_len[s] == {1'b0, d_len(s)} + 5'd1);
          if (!id_open[s] && !ar_wait) ap_inv_all_in : assert (d_rcvd(s) == slot_len[s]);
        end
        if (ar_wait) begin
          ap_inv_ar_slot : assert (slot_busy[s] && !id_open[s] && d_rcvd(s) == 5'd0);
          ap_inv_ar_len : assert (d_len(s) == mem_ar_len);
        end
      end
    end
  end
`endif

`ifdef FV_INV_LIST
  // Order queues
  for (genvar k = 0; k < NRC; k++) begin : g_inv_client
    wire [CNTW-1:0] count = rtl_order_count[CNTW*k+:CNTW];
    wire [SLOTW-1:0] rp = rtl_order_rp[SLOTW*k+:SLOTW];

    for (genvar i = 0; i < NSLOT; i++) begin : g_place
      wire [SLOTW-1:0] slot = d_list(k, rp + SLOTW'(i));

      always_comb begin
        if (!start && CNTW'(i) < count) begin
          ap_inv_list_slot : assert (slot_busy[slot] && slot_owner[slot] == CLIW'(k) &&
              slot_seq[slot] == seq_done[k] + 4'(i));
        end
      end
    end

    always_comb begin
      if (!start) begin
        ap_inv_count : assert (32'(count) <= NSLOT);
        ap_inv_wp : assert (rtl_order_wp[SLOTW*k+:SLOTW] == rp + count[SLOTW-1:0]);
        ap_inv_seq : assert (4'(seq_take[k] - seq_done[k]) == 4'(count));
        if (count == 4'd0) ap_inv_beat_idle : assert (rtl_read_beat[4*k+:4] == 4'd0);
      end
    end
  end

  // The queues together hold exactly the busy slots. A count per client
  // would need a counting argument that the solver finds hard.
  logic [5:0] queued;

  always_comb begin
    queued = '0;
    for (int k = 0; k < NRC; k++) queued = queued + 6'(rtl_order_count[CNTW*k+:CNTW]);
    if (!start) ap_inv_queued : assert (queued + 6'(free_count) == 6'(NSLOT));
  end

`endif

`ifdef FV_INV_SHADOW
  // Slot shadow against the order queues
  for (genvar s = 0; s < NSLOT; s++) begin : g_inv_slot
    wire [CLIW-1:0] owner = slot_owner[s];
    wire [3:0] place = slot_seq[s] - seq_done[owner];
    wire [SLOTW-1:0] list_at = rtl_order_rp[SLOTW*owner+:SLOTW] + place[SLOTW-1:0];

    always_comb begin
      if (!start && slot_busy[s]) begin
        ap_inv_owner : assert (32'(owner) < NRC);
        ap_inv_shadow_in : assert (slot_in[s] == d_rcvd(s));
        ap_inv_out_le_in : assert (slot_out[s] <= slot_in[s] &&
            slot_out[s] <= {1'b0, d_len(s)} && slot_in[s] <= {1'b0, d_len(s)} + 5'd1);
        ap_inv_in_list : assert (5'(place) < 5'(rtl_order_count[CNTW*owner+:CNTW]) &&
            d_list(owner, list_at) == SLOTW'(s));
        if (place != 4'd0) ap_inv_out_unread : assert (slot_out[s] == 5'd0);
        else ap_inv_out_head : assert (slot_out[s] == {1'b0, rtl_read_beat[4*owner+:4]});
      end
    end
  end

  // Read pipeline
  always_comb begin
    if (!start) begin
      ap_inv_op1 : assert (op1_live == op1_valid && (!op1_valid || op1_owner == op1_client));
      ap_inv_op2 : assert (op2_live == op2_valid && (!op2_valid || op2_owner == op2_client));
    end
  end

`endif

`ifdef FV_INV_REQ
  // Request queues and the splitter
  // bus words of one request at most, 256 bytes from the last halfword of a word
  localparam int REQ_BEATS = (256 + 2 * BUS_BYTES - 3) / BUS_BYTES;
  localparam int WORD_LIMIT = ADDR_LIMIT / BUS_BYTES;
  localparam logic [WORDW-1:0] TOP_WORD = WORDW'(0) - WORDW'(WORD_LIMIT);  // first word of the top window

  for (genvar k = 0; k < NRC; k++) begin : g_inv_req
    wire [1:0] count = rtl_req_count[2*k+:2];
    wire [WORDW-1:0] word = cand_word[WORDW*k+:WORDW];
    wire [6:0] rem = rtl_req_rem[7*k+:7];
    wire [WORDW-1:0] last0 = rtl_entry_last[WORDW*(2*k)+:WORDW];
    wire [6:0] beats0 = rtl_entry_beats[7*(2*k)+:7];

    for (genvar i = 0; i < 2; i++) begin : g_entry
      wire [WORDW-1:0] e_word = rtl_entry_word[WORDW*(2*k+i)+:WORDW];
      wire [WORDW-1:0] e_last = rtl_entry_last[WORDW*(2*k+i)+:WORDW];
      wire [6:0] e_beats = rtl_entry_beats[7*(2*k+i)+:7];

      always_comb begin
        if (!start && 2'(i) < count) begin
          ap_inv_entry : assert (e_beats != 7'd0 && e_beats <= 7'(REQ_BEATS) &&
              (WORDW + 1)'(e_word) + (WORDW + 1)'(e_beats) == (WORDW + 1)'(e_last) + 1'b1 &&
              (e_last < WORDW'(WORD_LIMIT) || e_word >= TOP_WORD));
        end
      end
    end

    always_comb begin
      if (!start) begin
        ap_inv_req_count : assert (count <= 2'd2 && (!rtl_req_ready[k] || count < 2'd2));
        ap_inv_cand : assert (cand_valid[k] == (count != 2'd0));
        if (count == 2'd0) ap_inv_idle : assert (!rtl_req_started[k]);
        if (rtl_req_started[k]) begin
          ap_inv_split : assert (rem != 7'd0 && rem < beats0 &&
              (WORDW + 1)'(word) + (WORDW + 1)'(rem) == (WORDW + 1)'(last0) + 1'b1);
        end
      end
    end

`ifdef FV_HAZARD
    // The registered hazard result of a head that has not just changed covers
    // every valid entry, unless one turned valid unannounced.
    always_comb begin
      if (!start && cand_valid[k] && !head_new[k] && !haz_new && haz_hit_table[k]) begin
        ap_inv_hit_held : assert (haz_hit_q[k]);
      end
    end
`endif
  end

`ifdef FV_HAZARD
  always_comb begin
    if (checking) begin
      ap_inv_seen : assert (haz_seen == haz_valid_q);
      ap_inv_announced : assert (haz_announced == haz_next_q);
    end
  end
`endif
`endif

`ifdef FV_IDS
  // ID LIFETIME
  always_comb begin
    if (checking && ar_take) begin
      ap_id_not_reused : assert (!id_open[ar_slot]);
      ap_id_reserved : assert (32'(mem_ar_id) < NSLOT && slot_busy[ar_slot] &&
          slot_len[ar_slot] == {1'b0, mem_ar_len} + 5'd1);
    end
  end
`endif

`ifdef FV_HAZARD
  // HAZARD RULE
  // An entry's high bound is its last byte. A burst may end at 2^32, so its
  // end is formed in 33 bits.
  wire [31:0] issue_lo = {issue_word, {BOFF{1'b0}}};
  wire [32:0] issue_end = 33'(issue_lo) + ((33'(issue_len) + 33'd1) << BOFF);
  logic [NHAZ-1:0] issue_overlap;

  always_comb begin
    for (int e = 0; e < NHAZ; e++) begin
      issue_overlap[e] = haz_valid[e] && (issue_lo <= haz_hi[32*e+:32]) &&
          (33'(haz_lo[32*e+:32]) < issue_end);
    end
  end

  always_comb begin
    if (checking && issue_fire) begin
      ap_no_issue_over_hazard : assert (issue_overlap == '0);
      ap_inside_bound : assert (32'(issue_word[BOUNDW-1:0]) + 32'(issue_len) < BOUND_WORDS);
    end
  end
`endif

`ifdef FV_BEATS
  // BEAT ACCOUNTING
  // Every beat lands in a reserved slot of its burst, is read out once in
  // beat order, for the slot's owner, and the slot is freed only after its
  // last beat.
  always_comb begin
    if (!start && beat_in) begin
      ap_beat_to_busy_slot : assert (slot_busy[r_slot]);
      ap_beat_within_len : assert (slot_in[r_slot] < slot_len[r_slot]);
    end
    if (!start && sched_fire) begin
      ap_read_busy_slot : assert (slot_busy[sched_slot]);
      ap_read_owner : assert (slot_owner[sched_slot] == sched_client);
      ap_read_once_in_order : assert ({1'b0, sched_beat} == slot_out[sched_slot]);
      ap_read_arrived : assert (slot_out[sched_slot] < slot_in[sched_slot]);
      ap_free_after_last : assert (sched_end == (slot_out[sched_slot] + 5'd1 == slot_len[sched_slot]));
    end
    if (!start && op2_valid) begin
      ap_handed_to_reader : assert (op2_live && op2_client == op2_owner);
    end
  end

`ifdef FV_REACH
  // A slot of one longest burst retires with its last beat.
  always_comb begin
    if (!start) cp_burst_retired : cover (sched_fire && sched_end && slot_len[sched_slot] == 5'(BURST_BEATS));
  end
`endif

`ifdef FV_COUNT
  // Per client, beats in the engine equal beats owned in slots plus beats in
  // the read pipeline.
  logic [7:0] held[NRC];

  always_comb begin
    for (int k = 0; k < NRC; k++) begin
      held[k] = 8'(op1_live && op1_owner == CLIW'(k)) + 8'(op2_valid && op2_client == CLIW'(k));
      for (int s = 0; s < NSLOT; s++) begin
        if (slot_busy[s] && slot_owner[s] == CLIW'(k))
          held[k] = held[k] + 8'(slot_in[s]) - 8'(slot_out[s]);
      end
    end
  end

  for (genvar c = 0; c < NRC; c++) begin : g_count
    always_comb if (!start) ap_client_beats : assert (pending[c] == held[c]);
  end
`endif
`endif

`ifdef FV_ORDER
  // BURST ORDER
  // A client's bursts cover its requests word by word in request order, and
  // its slots are read in the order they were reserved.
  logic [WORDW-1:0] req_start[NRC][2];
  logic [WORDW-1:0] req_last [NRC][2];
  logic [      1:0] req_count[NRC];
  logic [WORDW-1:0] cursor   [NRC];
  logic             started  [NRC];

  for (genvar c = 0; c < NRC; c++) begin : g_order
    wire [31:0] addr = rd_req_addr[32*c+:32];
    wire [ 8:0] bytes = rd_req_bytes[9*c+:9];
    wire [31:0] last_byte = addr + 32'(bytes) - 32'd1;
    wire push = rd_req_valid[c] && rd_req_ready[c];
    wire taken = issue_fire && issue_grant[c];
    wire pop = taken && issue_last;
    wire [WORDW-1:0] head = started[c] ? cursor[c] : req_start[c][0];
    wire [WORDW-1:0] left = req_last[c][0] - head + 1'b1;
    wire [WORDW-1:0] to_bound = WORDW'(BOUND_WORDS) - WORDW'(head[BOUNDW-1:0]);
    wire [WORDW-1:0] expect_beats = (left < BURST_BEATS && left <= to_bound) ? left :
        (to_bound < BURST_BEATS) ? to_bound : WORDW'(BURST_BEATS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_count[c] <= '0;
        started[c]   <= 1'b0;
      end else begin
        if (pop) begin
          req_start[c][0] <= req_start[c][1];
          req_last[c][0]  <= req_last[c][1];
        end
        if (push) begin
          req_start[c][(pop && req_count[c] != 0) ? req_count[c] - 1 : req_count[c]] <=
              addr[31:BOFF];
          req_last[c][(pop && req_count[c] != 0) ? req_count[c] - 1 : req_count[c]] <=
              last_byte[31:BOFF];
        end
        req_count[c] <= req_count[c] + 2'(push) - 2'(pop);
        if (taken) begin
          started[c] <= !issue_last;
          cursor[c]  <= head + WORDW'(issue_len) + 1'b1;
        end
      end
    end

    always_comb begin
      if (!start && push) ap_request_room : assert (req_count[c] < 2 || pop);
      if (!start && taken) begin
        ap_burst_has_request : assert (req_count[c] != 0);
        ap_burst_word : assert (issue_word == head);
        ap_burst_len : assert (WORDW'(issue_len) + 1'b1 == expect_beats);
        ap_burst_last : assert (issue_last == (expect_beats == left));
      end
      if (!start && sched_fire && sched_grant[c]) begin
        ap_slot_order : assert (slot_seq[sched_slot] == seq_done[c]);
      end
    end

`ifdef FV_INV_REQ
    // The request shadow against the client's queue and splitter
    always_comb begin
      if (!start) begin
        ap_inv_req_shadow : assert (req_count[c] == rtl_req_count[2*c+:2] &&
            started[c] == rtl_req_started[c]);
        if (started[c]) ap_inv_cursor : assert (cursor[c] == cand_word[WORDW*c+:WORDW]);
      end
    end

    for (genvar i = 0; i < 2; i++) begin : g_inv_entry
      always_comb begin
        if (!start && 2'(i) < req_count[c]) begin
          ap_inv_req_entry : assert (req_start[c][i] == rtl_entry_word[WORDW*(2*c+i)+:WORDW] &&
              req_last[c][i] == rtl_entry_last[WORDW*(2*c+i)+:WORDW]);
        end
      end
    end
`endif
  end
`endif

`ifdef FV_SLOTS
  // SLOT RESERVATION
  // A client of the job that holds no slot always finds one it may take.
  for (genvar c = 0; c < NRC; c++) begin : g_reserve
    always_comb if (!start && lacking[c]) ap_lacking_may_take : assert (slot_ok[c]);
  end

  int free_after;
  int lacking_others;

  always_comb begin
    free_after = 0;
    for (int s = 0; s < NSLOT; s++) if (!slot_busy[s]) free_after++;
    free_after = free_after - 1;
    lacking_others = $countones(lacking & ~issue_grant);
  end

  always_comb begin
    if (!start && issue_fire) begin
      ap_slot_rule : assert (free_after >= lacking_others);
      ap_take_free_slot : assert (!slot_busy[free_slot]);
    end
  end
`endif

`ifdef FV_WORDS
  // RESPONSE WORDS
  // A request chosen at acceptance returns exactly ceil(bytes / BUS_BYTES)
  // words, after every earlier request of its client has ended.
  for (genvar c = 0; c < NRC; c++) begin : g_words
    logic       pick;  // left undriven, so any acceptance may be chosen
    logic       marked;
    logic       mark_done;
    logic [5:0] ahead;
    logic [5:0] open_requests;
    logic [6:0] mark_words;
    logic [6:0] words_seen;
    wire  [8:0] bytes = rd_req_bytes[9*c+:9];
    wire        push = rd_req_valid[c] && rd_req_ready[c];
    wire        rsp = rd_rsp_valid[c] && rd_rsp_ready[c];
    wire        rsp_end = rsp && rd_rsp_last[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        marked        <= 1'b0;
        mark_done     <= 1'b0;
        ahead         <= '0;
        open_requests <= '0;
        words_seen    <= '0;
        mark_words    <= '0;
      end else begin
        open_requests <= open_requests + 6'(push) - 6'(rsp_end);
        if (marked && !mark_done) begin
          if (ahead != 0) begin
            if (rsp_end) ahead <= ahead - 6'd1;
          end else if (rsp) begin
            words_seen <= words_seen + 7'd1;
            if (rd_rsp_last[c]) mark_done <= 1'b1;
          end
        end
        if (!marked && push && pick) begin
          marked     <= 1'b1;
          ahead      <= open_requests - 6'(rsp_end);
          mark_words <= 7'((bytes + 9'(BUS_BYTES - 1)) >> BOFF);
        end
      end
    end

`ifdef FV_REACH
    // A chosen request that fills one longest burst gets its last word, also
    // when the hazard check has held its burst back first.
    logic held_back;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_back <= 1'b0;
      else if (marked && !mark_done && cand_valid[c] && haz_hit_q[c]) held_back <= 1'b1;
    end

    always_comb begin
      if (checking) begin
        cp_whole_burst : cover (mark_done && mark_words == 7'(BURST_BEATS));
        cp_held_burst : cover (mark_done && mark_words == 7'(BURST_BEATS) && held_back);
      end
    end
`endif

    always_comb begin
      if (checking) begin
        ap_open_requests_bounded : assert (open_requests <= 6'd20);
        if (rsp) ap_response_has_request : assert (open_requests != 0);
        if (marked && !mark_done && ahead == 0 && rsp)
          ap_words_per_request : assert (rd_rsp_last[c] == (words_seen + 7'd1 == mark_words));
      end
    end
  end
`endif

endmodule

bind ldm_gather ldm_gather_fv #(
    .NRC        (NRC),
    .BUS_BYTES  (BUS_BYTES),
    .BURST_BOUND(BURST_BOUND),
    .NHAZ       (NHAZ),
    .NSLOT      (NSLOT),
    .BURST_BEATS(BURST_BEATS)
) u_gather_fv (.*);
