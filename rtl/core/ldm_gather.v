// Read engine: burst issue, reorder buffer and in-order return per client.
module ldm_gather #(
    parameter integer NRC         = 10,
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024,
    parameter integer NHAZ        = 8,
    parameter integer NSLOT       = 8,   // reorder slots
    parameter integer BURST_BEATS = 16   // longest burst
) (
    input wire clk,
    input wire rst_n,

    input wire [NRC-1:0] rd_active,

    // READ CLIENTS
    input  wire [            NRC-1:0] rd_req_valid,
    output wire [            NRC-1:0] rd_req_ready,
    input  wire [         NRC*32-1:0] rd_req_addr,
    input  wire [          NRC*9-1:0] rd_req_bytes,
    output wire [            NRC-1:0] rd_rsp_valid,
    input  wire [            NRC-1:0] rd_rsp_ready,
    output wire [NRC*BUS_BYTES*8-1:0] rd_rsp_data,
    output wire [            NRC-1:0] rd_rsp_last,
    output wire [            NRC-1:0] rd_rsp_err,

    // HAZARD TABLE
    input wire [   NHAZ-1:0] haz_valid,
    input wire [NHAZ*32-1:0] haz_lo,
    input wire [NHAZ*32-1:0] haz_hi,       // last byte of each entry, inclusive
    input wire [   NHAZ-1:0] haz_next,     // entry that turns valid at the next edge
    input wire [       31:0] haz_next_lo,
    input wire [       31:0] haz_next_hi,

    // MEMORY PORT
    output reg                    mem_ar_valid,
    input  wire                   mem_ar_ready,
    output reg  [            2:0] mem_ar_id,
    output reg  [           31:0] mem_ar_addr,
    output reg  [            3:0] mem_ar_len,
    input  wire                   mem_r_valid,
    output reg                    mem_r_ready,
    input  wire [            2:0] mem_r_id,
    input  wire [BUS_BYTES*8-1:0] mem_r_data,
    // The slot's beat count marks the last beat, and the checker compares the two.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   mem_r_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   mem_r_err,

    output reg  gather_busy,
    output wire gather_ram_sel
);

  localparam integer BUS_W = BUS_BYTES * 8;
  localparam integer BOFF = $clog2(BUS_BYTES);
  localparam integer OFFW = BOFF - 1;
  localparam integer WORDW = 32 - BOFF;
  localparam integer IDW = 3;
  localparam integer SLOTW = (NSLOT > 1) ? $clog2(NSLOT) : 1;
  localparam integer ORDER_DEPTH = 1 << SLOTW;  // a queue place per slot index
  localparam integer BEATW = 4;
  localparam integer ROB_BEATW = $clog2(BURST_BEATS);
  localparam integer CLIW = (NRC > 1) ? $clog2(NRC) : 1;
  localparam integer ROB_DEPTH = NSLOT * BURST_BEATS;
  localparam integer CNTW = ((CLIW > SLOTW) ? CLIW : SLOTW) + 1;

  // CLIENT SIDE SIGNALS
  wire [        NRC-1:0] cand_valid;
  wire [  NRC*WORDW-1:0] cand_word;
  wire [      NRC*4-1:0] cand_len;
  wire [        NRC-1:0] cand_first;
  wire [        NRC-1:0] cand_last;
  wire [   NRC*OFFW-1:0] cand_offset;
  wire [      NRC*9-1:0] cand_bytes;
  wire [        NRC-1:0] cand_flush;
  wire [     NRC*32-1:0] range_lo;
  wire [     NRC*32-1:0] range_hi;
  wire [        NRC-1:0] req_busy;
  wire [        NRC-1:0] head_new;
  wire [      NRC*2-1:0] space;
  wire [        NRC-1:0] align_busy;
  reg  [      NRC*2-1:0] reserve;
  wire [        NRC-1:0] take;

  // READ PIPELINE
  reg                    op1_valid;
  reg  [       CLIW-1:0] op1_client;
  reg                    op1_first;
  reg                    op1_last;
  reg  [       OFFW-1:0] op1_offset;
  reg  [            8:0] op1_bytes;
  reg                    op1_flush;
  reg                    op1_err;
  reg                    op2_valid;
  reg  [       CLIW-1:0] op2_client;
  reg                    op2_first;
  reg                    op2_last;
  reg  [       OFFW-1:0] op2_offset;
  reg  [            8:0] op2_bytes;
  reg                    op2_flush;
  reg                    op2_err;
  wire [      BUS_W-1:0] rob_rd_data;

  // SLOT STATE
  reg  [      NSLOT-1:0] slot_busy;
  reg  [      BEATW-1:0] slot_len     [0:NSLOT-1];  // beats minus one
  reg  [        BEATW:0] slot_rcvd    [0:NSLOT-1];
  reg                    slot_err     [0:NSLOT-1];
  reg  [      BEATW-1:0] slot_err_beat[0:NSLOT-1];  // first beat that returned an error
  reg                    slot_first   [0:NSLOT-1];
  reg                    slot_last    [0:NSLOT-1];
  reg  [       OFFW-1:0] slot_offset  [0:NSLOT-1];
  reg  [            8:0] slot_bytes   [0:NSLOT-1];
  reg                    slot_flush   [0:NSLOT-1];

  // PER-CLIENT BURST ORDER
  reg  [ORDER_DEPTH*SLOTW-1:0] order_list[0:NRC-1];
  reg  [      SLOTW-1:0] order_wp     [  0:NRC-1];
  reg  [      SLOTW-1:0] order_rp     [  0:NRC-1];
  reg  [        SLOTW:0] order_count  [  0:NRC-1];
  reg  [      BEATW-1:0] read_beat    [  0:NRC-1];
  reg  [        NRC-1:0] flush_block;

  // CLIENT INSTANCES
  genvar c;
  generate
    for (c = 0; c < NRC; c = c + 1) begin : g_client
      ldm_gather_req #(
          .BUS_BYTES  (BUS_BYTES),
          .BURST_BOUND(BURST_BOUND),
          .BURST_BEATS(BURST_BEATS),
          .OFFW       (OFFW),
          .WORDW      (WORDW)
      ) u_req (
          .clk        (clk),
          .rst_n      (rst_n),
          .req_valid  (rd_req_valid[c]),
          .req_ready  (rd_req_ready[c]),
          .req_addr   (rd_req_addr[32*c+:32]),
          .req_bytes  (rd_req_bytes[9*c+:9]),
          .cand_valid (cand_valid[c]),
          .cand_word  (cand_word[WORDW*c+:WORDW]),
          .cand_len   (cand_len[4*c+:4]),
          .cand_first (cand_first[c]),
          .cand_last  (cand_last[c]),
          .cand_offset(cand_offset[OFFW*c+:OFFW]),
          .cand_bytes (cand_bytes[9*c+:9]),
          .cand_flush (cand_flush[c]),
          .range_lo   (range_lo[32*c+:32]),
          .range_hi   (range_hi[32*c+:32]),
          .take       (take[c]),
          .head_new   (head_new[c]),
          .busy       (req_busy[c])
      );

      ldm_gather_align #(
          .BUS_BYTES(BUS_BYTES),
          .BUS_W    (BUS_W),
          .OFFW     (OFFW)
      ) u_align (
          .clk        (clk),
          .rst_n      (rst_n),
          .beat_valid (op2_valid && (op2_client == c)),
          .beat_first (op2_first),
          .beat_last  (op2_last),
          .beat_offset(op2_offset),
          .beat_bytes (op2_bytes),
          .beat_flush (op2_flush),
          .beat_err   (op2_err),
          .beat_data  (rob_rd_data),
          .reserve    (reserve[2*c+:2]),
          .space      (space[2*c+:2]),
          .rsp_valid  (rd_rsp_valid[c]),
          .rsp_ready  (rd_rsp_ready[c]),
          .rsp_data   (rd_rsp_data[BUS_W*c+:BUS_W]),
          .rsp_last   (rd_rsp_last[c]),
          .rsp_err    (rd_rsp_err[c]),
          .busy       (align_busy[c])
      );
    end
  endgenerate

  // ROUND-ROBIN PICK
  function [NRC-1:0] rr_pick;
    input [NRC-1:0] request;
    input [NRC-1:0] above;
    reg [NRC-1:0] upper;
    begin
      upper   = request & above;
      rr_pick = (|upper) ? (upper & (~upper + 1'b1)) : (request & (~request + 1'b1));
    end
  endfunction

  function [CLIW-1:0] client_index;
    input [NRC-1:0] onehot;
    integer k;
    begin
      client_index = {CLIW{1'b0}};
      for (k = 0; k < NRC; k = k + 1) if (onehot[k]) client_index = client_index | k[CLIW-1:0];
    end
  endfunction

  // SLOT RESERVATION
  // A client may take a free slot only while the slots left after it still
  // cover every other active client that holds none, so no active client can
  // be starved of reorder space by the others.
  reg [NSLOT-1:0] free_onehot;
  reg [SLOTW-1:0] free_slot;
  reg [ CNTW-1:0] free_count;
  reg [  NRC-1:0] client_holds;
  reg [  NRC-1:0] lacking;
  reg [ CNTW-1:0] lacking_count;
  reg [  NRC-1:0] slot_ok;

  always @(*) begin : b_reserve
    integer s;
    integer k;
    free_onehot = ~slot_busy & (slot_busy + 1'b1);
    free_slot   = {SLOTW{1'b0}};
    free_count  = {CNTW{1'b0}};
    for (s = 0; s < NSLOT; s = s + 1) begin
      if (free_onehot[s]) free_slot = free_slot | s[SLOTW-1:0];
      free_count = free_count + {{(CNTW - 1) {1'b0}}, !slot_busy[s]};
    end
    lacking_count = {CNTW{1'b0}};
    for (k = 0; k < NRC; k = k + 1) begin
      client_holds[k] = (order_count[k] != {(SLOTW + 1) {1'b0}});
      lacking[k] = rd_active[k] && !client_holds[k];
      lacking_count = lacking_count + {{(CNTW - 1) {1'b0}}, lacking[k]};
    end
    for (k = 0; k < NRC; k = k + 1) begin
      slot_ok[k] = free_count > (lacking_count - {{(CNTW - 1) {1'b0}}, lacking[k]});
    end
  end

  // HAZARD CHECK
  // Each queue head's bus-aligned range is compared with the valid entries
  // and with the write that the write engine accepts in this cycle, whose
  // entry turns valid at the next edge. The result is registered to keep the
  // comparators off the issue path and already covers that entry when it
  // turns valid. A newly loaded head holds its own client for one cycle, and
  // an entry that turns valid unannounced holds every client for one cycle.
  // An entry's bounds change only while its valid bit is low, so every burst
  // is checked against the table of its own cycle. Both ranges name their
  // last byte, so one that ends at the top of memory needs no carry.
  reg  [ NRC-1:0] haz_hit_table;
  reg  [ NRC-1:0] haz_hit_next;
  wire [ NRC-1:0] haz_hit = haz_hit_table | haz_hit_next;
  reg  [ NRC-1:0] haz_hit_q;
  reg  [NHAZ-1:0] haz_seen;
  reg  [NHAZ-1:0] haz_announced;  // entries announced in the last cycle
  wire            haz_new = |(haz_valid & ~haz_seen & ~haz_announced);

  always @(*) begin : b_hazard
    integer k;
    integer e;
    for (k = 0; k < NRC; k = k + 1) begin
      haz_hit_next[k] = (|haz_next) && (range_lo[32*k+:32] <= haz_next_hi) &&
          (haz_next_lo <= range_hi[32*k+:32]);
      haz_hit_table[k] = 1'b0;
      for (e = 0; e < NHAZ; e = e + 1) begin
        if (haz_valid[e] && (range_lo[32*k+:32] <= haz_hi[32*e+:32]) &&
            (haz_lo[32*e+:32] <= range_hi[32*k+:32]))
          haz_hit_table[k] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_hit_q     <= {NRC{1'b0}};
      haz_seen      <= {NHAZ{1'b0}};
      haz_announced <= {NHAZ{1'b0}};
    end else begin
      haz_hit_q     <= haz_hit;
      haz_seen      <= haz_valid;
      haz_announced <= haz_next;
    end
  end

  // BURST ISSUE
  reg  [  NRC-1:0] issue_above;
  wire [  NRC-1:0] issue_request = cand_valid & ~haz_hit_q & ~head_new & slot_ok & {NRC{!haz_new}};
  wire             ar_free = !mem_ar_valid || mem_ar_ready;
  wire [  NRC-1:0] issue_grant = rr_pick(issue_request, issue_above);
  wire             issue_fire = ar_free && (|issue_request);
  reg  [WORDW-1:0] issue_word;
  reg  [BEATW-1:0] issue_len;
  reg              issue_first;
  reg              issue_last;
  reg  [ OFFW-1:0] issue_offset;
  reg  [      8:0] issue_bytes;
  reg              issue_flush;

  assign take = issue_fire ? issue_grant : {NRC{1'b0}};

  always @(*) begin : b_issue_fields
    integer k;
    issue_word   = {WORDW{1'b0}};
    issue_len    = {BEATW{1'b0}};
    issue_first  = 1'b0;
    issue_last   = 1'b0;
    issue_offset = {OFFW{1'b0}};
    issue_bytes  = 9'd0;
    issue_flush  = 1'b0;
    for (k = 0; k < NRC; k = k + 1) begin
      issue_word   = issue_word | ({WORDW{issue_grant[k]}} & cand_word[WORDW*k+:WORDW]);
      issue_len    = issue_len | ({BEATW{issue_grant[k]}} & cand_len[4*k+:4]);
      issue_first  = issue_first | (issue_grant[k] & cand_first[k]);
      issue_last   = issue_last | (issue_grant[k] & cand_last[k]);
      issue_offset = issue_offset | ({OFFW{issue_grant[k]}} & cand_offset[OFFW*k+:OFFW]);
      issue_bytes  = issue_bytes | ({9{issue_grant[k]}} & cand_bytes[9*k+:9]);
      issue_flush  = issue_flush | (issue_grant[k] & cand_flush[k]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_ar_valid <= 1'b0;
      issue_above  <= {NRC{1'b0}};
    end else if (issue_fire) begin
      mem_ar_valid <= 1'b1;
      issue_above  <= ~((issue_grant << 1) - 1'b1);
    end else if (mem_ar_ready) begin
      mem_ar_valid <= 1'b0;
    end
  end

  wire [IDW-1:0] free_id;

  generate
    if (SLOTW < IDW) begin : g_id_pad
      assign free_id = {{(IDW - SLOTW) {1'b0}}, free_slot};
    end else begin : g_id_full
      assign free_id = free_slot;
    end
  endgenerate

  always @(posedge clk) begin
    if (issue_fire) begin
      mem_ar_id   <= free_id;
      mem_ar_addr <= {issue_word, {BOFF{1'b0}}};
      mem_ar_len  <= issue_len;
    end
  end

  // BEAT WRITE
  wire                       beat_in = mem_r_valid && mem_r_ready;
  wire [          SLOTW-1:0] beat_slot = mem_r_id[SLOTW-1:0];
  wire [          BEATW-1:0] beat_index = slot_rcvd[beat_slot][BEATW-1:0];
  wire [SLOTW+ROB_BEATW-1:0] rob_wr_addr = {beat_slot, beat_index[ROB_BEATW-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_r_ready <= 1'b0;
    else mem_r_ready <= 1'b1;
  end

  // READ SCHEDULE
  reg [      NRC-1:0] sched_request;
  reg [NRC*SLOTW-1:0] head_slot;
  reg [      NRC-1:0] head_end;
  reg [      NRC-1:0] head_first;
  reg [      NRC-1:0] head_last;
  reg [      NRC-1:0] head_flush;
  reg [      NRC-1:0] head_err;
  reg [    NRC*2-1:0] head_need;
  reg [      NRC-1:0] sched_above;

  always @(*) begin : b_head
    integer k;
    reg [SLOTW-1:0] hs;
    reg [BEATW-1:0] hb;
    for (k = 0; k < NRC; k = k + 1) begin
      hs = order_list[k][SLOTW*order_rp[k]+:SLOTW];
      hb = read_beat[k];
      head_slot[SLOTW*k+:SLOTW] = hs;
      head_end[k] = (hb == slot_len[hs]);
      head_first[k] = slot_first[hs] && (hb == {BEATW{1'b0}});
      head_last[k] = slot_last[hs] && head_end[k];
      head_flush[k] = slot_flush[hs] && head_last[k];
      head_err[k] = slot_err[hs] && (hb >= slot_err_beat[hs]);
      if ((slot_offset[hs] != {OFFW{1'b0}}) && head_first[k] && !head_last[k])
        head_need[2*k+:2] = 2'd0;
      else if (head_flush[k]) head_need[2*k+:2] = 2'd2;
      else head_need[2*k+:2] = 2'd1;
      sched_request[k] = (order_count[k] != {(SLOTW + 1) {1'b0}}) &&
          (slot_rcvd[hs] > {1'b0, hb}) && !flush_block[k] &&
          (head_need[2*k+:2] <= space[2*k+:2]);
    end
  end

  wire [        NRC-1:0] sched_grant = rr_pick(sched_request, sched_above);
  wire                   sched_fire = |sched_request;
  wire [       CLIW-1:0] sched_client = client_index(sched_grant);
  reg  [      SLOTW-1:0] sched_slot;
  reg  [      BEATW-1:0] sched_beat;
  reg                    sched_end;
  reg                    sched_first;
  reg                    sched_last;
  reg                    sched_flush;
  reg                    sched_err;
  wire [SLOTW+ROB_BEATW-1:0] rob_rd_addr = {sched_slot, sched_beat[ROB_BEATW-1:0]};

  always @(*) begin : b_sched_fields
    integer k;
    sched_slot  = {SLOTW{1'b0}};
    sched_beat  = {BEATW{1'b0}};
    sched_end   = 1'b0;
    sched_first = 1'b0;
    sched_last  = 1'b0;
    sched_flush = 1'b0;
    sched_err   = 1'b0;
    for (k = 0; k < NRC; k = k + 1) begin
      sched_slot  = sched_slot | ({SLOTW{sched_grant[k]}} & head_slot[SLOTW*k+:SLOTW]);
      sched_beat  = sched_beat | ({BEATW{sched_grant[k]}} & read_beat[k]);
      sched_end   = sched_end | (sched_grant[k] & head_end[k]);
      sched_first = sched_first | (sched_grant[k] & head_first[k]);
      sched_last  = sched_last | (sched_grant[k] & head_last[k]);
      sched_flush = sched_flush | (sched_grant[k] & head_flush[k]);
      sched_err   = sched_err | (sched_grant[k] & head_err[k]);
    end
  end

  always @(*) begin : b_credit
    integer k;
    for (k = 0; k < NRC; k = k + 1) begin
      reserve[2*k+:2] = sched_grant[k] ? head_need[2*k+:2] : 2'd0;
    end
  end

  // REORDER BUFFER
  ldm_ram_2p #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(BUS_W)
  ) u_rob (
      .clk    (clk),
      .wr_en  (beat_in),
      .wr_addr(rob_wr_addr),
      .wr_data(mem_r_data),
      .rd_en  (sched_fire),
      .rd_addr(rob_rd_addr),
      .rd_data(rob_rd_data),
      .sel    (gather_ram_sel)
  );

  // READ PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op1_valid   <= 1'b0;
      op2_valid   <= 1'b0;
      sched_above <= {NRC{1'b0}};
      flush_block <= {NRC{1'b0}};
    end else begin
      op1_valid   <= sched_fire;
      op2_valid   <= op1_valid;
      flush_block <= sched_grant & head_flush;
      if (sched_fire) sched_above <= ~((sched_grant << 1) - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (sched_fire) begin
      op1_client <= sched_client;
      op1_first  <= sched_first;
      op1_last   <= sched_last;
      op1_offset <= slot_offset[sched_slot];
      op1_bytes  <= slot_bytes[sched_slot];
      op1_flush  <= sched_flush;
      op1_err    <= sched_err;
    end
    op2_client <= op1_client;
    op2_first  <= op1_first;
    op2_last   <= op1_last;
    op2_offset <= op1_offset;
    op2_bytes  <= op1_bytes;
    op2_flush  <= op1_flush;
    op2_err    <= op1_err;
  end

  // SLOT UPDATE
  genvar slot;
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_slot
      localparam [SLOTW-1:0] ID = slot;
      wire alloc = issue_fire && (free_slot == ID);
      wire retire = sched_fire && sched_end && (sched_slot == ID);
      wire arrive = beat_in && (beat_slot == ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_busy[slot] <= 1'b0;
          slot_rcvd[slot] <= {(BEATW + 1) {1'b0}};
          slot_err[slot]  <= 1'b0;
        end else if (alloc) begin
          slot_busy[slot] <= 1'b1;
          slot_rcvd[slot] <= {(BEATW + 1) {1'b0}};
          slot_err[slot]  <= 1'b0;
        end else begin
          if (retire) slot_busy[slot] <= 1'b0;
          if (arrive) begin
            slot_rcvd[slot] <= slot_rcvd[slot] + 1'b1;
            if (mem_r_err) slot_err[slot] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (alloc) begin
          slot_len[slot]    <= issue_len;
          slot_first[slot]  <= issue_first;
          slot_last[slot]   <= issue_last;
          slot_offset[slot] <= issue_offset;
          slot_bytes[slot]  <= issue_bytes;
          slot_flush[slot]  <= issue_flush;
        end
        if (arrive && mem_r_err && !slot_err[slot]) slot_err_beat[slot] <= beat_index;
      end
    end
  endgenerate

  // ORDER QUEUES
  genvar client;
  generate
    for (client = 0; client < NRC; client = client + 1) begin : g_order
      wire served = sched_fire && sched_grant[client];
      wire retire = served && head_end[client];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          order_wp[client]    <= {SLOTW{1'b0}};
          order_rp[client]    <= {SLOTW{1'b0}};
          order_count[client] <= {(SLOTW + 1) {1'b0}};
          read_beat[client]   <= {BEATW{1'b0}};
        end else begin
          if (take[client]) order_wp[client] <= order_wp[client] + 1'b1;
          if (retire) order_rp[client] <= order_rp[client] + 1'b1;
          if (retire) read_beat[client] <= {BEATW{1'b0}};
          else if (served) read_beat[client] <= read_beat[client] + 1'b1;
          order_count[client] <= order_count[client] + {{SLOTW{1'b0}}, take[client]} -
              {{SLOTW{1'b0}}, retire};
        end
      end

      always @(posedge clk) begin
        if (take[client]) order_list[client][SLOTW*order_wp[client]+:SLOTW] <= free_slot;
      end
    end
  endgenerate

  // BUSY
  // Registered one cycle late, so input activity of this cycle is included
  // to keep the clock gate open across the first cycle of new work.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gather_busy <= 1'b0;
    else
      gather_busy <= (|req_busy) || (|slot_busy) || (|align_busy) || mem_ar_valid ||
          op1_valid || op2_valid || (|(rd_req_valid & rd_req_ready)) || mem_r_valid;
  end

endmodule
