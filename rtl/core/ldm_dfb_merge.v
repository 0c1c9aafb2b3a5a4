// Merge datapath: adds downlink entries into the snapshot rows of a region and writes the table and SNAP_OUT.
module ldm_dfb_merge #(
    parameter integer ELEM_FMT  = 0,
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8
) (
    input wire clk,
    input wire rst_n,

    // JOB
    input wire        go,
    input wire        job_abort,
    input wire        job_stop,
    input wire [31:0] base,
    input wire [31:0] snap,
    input wire [31:0] snap_out,   // sampled on go
    input wire [15:0] stride,
    input wire [ 7:0] dim,
    input wire [20:0] count,

    // REGION START
    input wire        prep,       // start search still running
    input wire        start,
    input wire [15:0] start_row,
    input wire [31:0] start_off,
    input wire [ 7:0] start_elem,

    // ENTRIES
    input  wire        ent_start,
    input  wire        ent_valid,
    output wire        ent_ready,
    input  wire        ent_end,
    input  wire [20:0] ent_index,
    input  wire [31:0] ent_value,

    // SNAPSHOT ROWS
    output reg              snap_req_valid,
    input  wire             snap_req_ready,
    output reg  [     31:0] snap_req_addr,
    output reg  [      8:0] snap_req_bytes,
    input  wire             snap_rsp_valid,
    output wire             snap_rsp_ready,
    input  wire [BUS_W-1:0] snap_rsp_data,
    input  wire             snap_rsp_last,
    input  wire             snap_rsp_err,

    // MERGED TABLE ROWS
    output reg              mtab_req_valid,
    input  wire             mtab_req_ready,
    output reg  [     31:0] mtab_req_addr,
    output wire [      8:0] mtab_req_bytes,
    output wire [     23:0] mtab_req_item,
    output wire [      7:0] mtab_req_row_elem,
    output wire [      7:0] mtab_req_row_dim,
    output wire             mtab_req_more,
    output wire             mtab_req_barrier,
    output reg              mtab_dat_valid,
    input  wire             mtab_dat_ready,
    output reg  [BUS_W-1:0] mtab_dat_data,
    output reg              mtab_dat_last,
    input  wire             mtab_ack_valid,
    input  wire             mtab_ack_err,

    // SNAP_OUT ROWS
    output reg              msnap_req_valid,
    input  wire             msnap_req_ready,
    output reg  [     31:0] msnap_req_addr,
    output wire [      8:0] msnap_req_bytes,
    output wire [     23:0] msnap_req_item,
    output wire [      7:0] msnap_req_row_elem,
    output wire [      7:0] msnap_req_row_dim,
    output wire             msnap_req_more,
    output wire             msnap_req_barrier,
    output reg              msnap_dat_valid,
    input  wire             msnap_dat_ready,
    output reg  [BUS_W-1:0] msnap_dat_data,
    output reg              msnap_dat_last,
    input  wire             msnap_ack_valid,
    input  wire             msnap_ack_err,

    // REPORT
    output reg         done,
    output reg         fail,
    output reg  [ 7:0] code,
    output reg  [23:0] item,
    output reg  [31:0] addr,
    output reg  [ 3:0] client,
    output wire        busy
);

  `include "ldm_defs.vh"
  `include "ldm_fp32.vh"

  // SIZES
  localparam integer LANES = BUS_BYTES / 2;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer LAT = (ELEM_FMT == LDM_FMT_INT16) ? 1 : LDM_FP32_ADD_LAT + LDM_BF16_ROUND_LAT;
  localparam integer SNAP_DEPTH = (ELEM_FMT == LDM_FMT_INT16) ? 8 : 32;  // snapshot words queued
  localparam integer OUT_DEPTH = 256 / BUS_BYTES;  // words of the longest request
  localparam integer OUT_PW = $clog2(OUT_DEPTH);
  localparam integer OUT_CW = OUT_PW + 1;
  localparam integer SQ_W = 2 + LANE_W + 21 + BUS_W;
  localparam [OUT_CW-1:0] OUT_FULL = OUT_DEPTH[OUT_CW-1:0];
  localparam [OUT_CW-1:0] OUT_NONE = {OUT_CW{1'b0}};
  localparam [7:0] LANES8 = LANES[7:0];
  localparam [7:0] SNAP_LIMIT = SNAP_DEPTH[7:0];

  genvar lane;
  integer stage;

  // JOB STATE
  reg running;
  reg opened;  // the decoder passed the check pass
  reg started;
  reg end_seen;
  reg fail_q;
  reg write_failed;  // an acknowledgement of either write client failed
  reg aborted;
  reg [31:0] cfg_snap_out;
  reg packed_rows;  // rows without padding, cut into runs of 128 elements
  wire halt = running && (job_abort || job_stop || fail_q || write_failed);
  wire walk_start = start && running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_snap_out <= 32'd0;
    else if (go) cfg_snap_out <= snap_out;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) packed_rows <= 1'b0;
    else if (walk_start) packed_rows <= (stride == {7'd0, dim, 1'b0});
  end

  // REQUEST WALKS
  // Reads, responses and write requests each follow their own copy of the
  // walk, so no request record has to be queued between them.
  wire        rd_active;
  wire [31:0] rd_offset;
  wire [ 7:0] rd_elems;
  wire        rs_step;
  wire [31:0] rs_offset;
  wire [ 7:0] rs_elems;
  wire [20:0] rs_index;
  wire        wr_step;
  wire [15:0] wr_row;
  wire [ 7:0] wr_lead;
  wire [31:0] wr_offset;
  wire [ 7:0] wr_elems;
  wire        rd_step;

  // Each walk copy serves one side and leaves the other outputs unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] rd_row;
  wire [ 7:0] rd_lead;
  wire        rd_settled;
  wire [20:0] rd_index;
  wire        rs_active;
  wire [15:0] rs_row;
  wire [ 7:0] rs_lead;
  wire        rs_settled;
  wire        wr_active;
  wire        wr_settled;  // read by the checker
  wire [20:0] wr_index;
  /* verilator lint_on UNUSEDSIGNAL */

  ldm_dfb_merge_walk #(
      .ROW_TRACK(0)
  ) u_read_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (walk_start),
      .start_row (start_row),
      .start_off (start_off),
      .start_elem(start_elem),
      .dim       (dim),
      .stride    (stride),
      .count     (count),
      .packed_rows(packed_rows),
      .step      (rd_step),
      .active    (rd_active),
      .row       (rd_row),
      .lead      (rd_lead),
      .settled   (rd_settled),
      .offset    (rd_offset),
      .elems     (rd_elems),
      .index     (rd_index)
  );

  ldm_dfb_merge_walk #(
      .ROW_TRACK(0)
  ) u_response_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (walk_start),
      .start_row (start_row),
      .start_off (start_off),
      .start_elem(start_elem),
      .dim       (dim),
      .stride    (stride),
      .count     (count),
      .packed_rows(packed_rows),
      .step      (rs_step),
      .active    (rs_active),
      .row       (rs_row),
      .lead      (rs_lead),
      .settled   (rs_settled),
      .offset    (rs_offset),
      .elems     (rs_elems),
      .index     (rs_index)
  );

  ldm_dfb_merge_walk #(
      .ROW_TRACK(1)
  ) u_write_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (walk_start),
      .start_row (start_row),
      .start_off (start_off),
      .start_elem(start_elem),
      .dim       (dim),
      .stride    (stride),
      .count     (count),
      .packed_rows(packed_rows),
      .step      (wr_step),
      .active    (wr_active),
      .row       (wr_row),
      .lead      (wr_lead),
      .settled   (wr_settled),
      .offset    (wr_offset),
      .elems     (wr_elems),
      .index     (wr_index)
  );

  // SNAPSHOT READS
  // Reads are issued while fewer than SNAP_DEPTH words wait for the merge,
  // so a request may run past the queue and wait in the read engine.
  reg  [7:0] words_pending;  // requested words not yet merged
  reg  [7:0] rd_open;  // requests without their last word
  wire [7:0] rd_sum = rd_elems + LANES8 - 8'd1;
  wire [7:0] rd_words = rd_sum >> LANE_W;
  wire       snap_req_fire = snap_req_valid && snap_req_ready;
  wire       snap_rsp_fire = snap_rsp_valid && snap_rsp_ready;
  wire       sq_pop;
  wire       load;
  wire       sq_valid;

  assign rd_step = running && opened && started && !halt && rd_active &&
      (!snap_req_valid || snap_req_ready) && (words_pending < SNAP_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_req_valid <= 1'b0;
      words_pending  <= 8'd0;
      rd_open        <= 8'd0;
    end else if (go) begin
      snap_req_valid <= 1'b0;
      words_pending  <= 8'd0;
      rd_open        <= 8'd0;
    end else begin
      if (snap_req_fire) snap_req_valid <= 1'b0;
      if (rd_step) snap_req_valid <= 1'b1;
      words_pending <= words_pending + (rd_step ? rd_words : 8'd0) - {7'd0, load};
      rd_open <= rd_open + {7'd0, snap_req_fire} - {7'd0, snap_rsp_fire && snap_rsp_last};
    end
  end

  always @(posedge clk) begin
    if (rd_step) begin
      snap_req_addr  <= snap + rd_offset;
      snap_req_bytes <= {rd_elems, 1'b0};
    end
  end

  // SNAPSHOT WORDS
  // Word k of a request holds its elements k * LANES onwards, because the
  // read engine packs the words from the request's first byte.
  reg             discard;
  reg  [     7:0] part_left;  // elements of the request still to come
  reg  [    20:0] part_next;  // region index of the request's next word
  reg  [    20:0] part_item;
  reg  [    31:0] part_addr;
  wire            sq_in_ready;
  wire            part_new = (part_left == 8'd0);
  wire [     7:0] word_span = part_new ? rs_elems : part_left;
  wire [     7:0] word_elems = (word_span < LANES8) ? word_span : LANES8;
  wire [    20:0] word_lo = part_new ? rs_index : part_next;
  wire [    20:0] word_hi = word_lo + {13'd0, word_elems};
  wire            word_last = (word_span <= LANES8);
  wire [    20:0] word_item = part_new ? rs_index : part_item;
  wire [    31:0] word_addr = part_new ? snap + rs_offset : part_addr;
  wire            word_take = snap_rsp_fire && !halt && !discard;
  wire            word_keep = word_take && !snap_rsp_err;
  wire            word_bad = word_take && snap_rsp_err;
  wire [SQ_W-1:0] sq_data;

  assign snap_rsp_ready = halt || discard || sq_in_ready;
  assign rs_step = word_take && part_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard   <= 1'b0;
      part_left <= 8'd0;
      part_next <= 21'd0;
      part_item <= 21'd0;
      part_addr <= 32'd0;
    end else if (go) begin
      discard   <= 1'b0;
      part_left <= 8'd0;
    end else begin
      if (word_take) begin
        part_left <= word_span - word_elems;
        part_next <= word_hi;
        if (part_new) begin
          part_item <= rs_index;
          part_addr <= word_addr;
        end
      end
      if (word_bad) discard <= 1'b1;
    end
  end

  ldm_fifo #(
      .WIDTH(SQ_W),
      .DEPTH(SNAP_DEPTH)
  ) u_snap_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_keep),
      .in_ready (sq_in_ready),
      .in_data  ({part_new, word_last, word_lo[LANE_W-1:0], word_hi, snap_rsp_data}),
      .out_valid(sq_valid),
      .out_ready(sq_pop),
      .out_data (sq_data)
  );

  wire              sq_first = sq_data[SQ_W-1];
  wire              sq_last = sq_data[SQ_W-2];
  wire [LANE_W-1:0] sq_lo = sq_data[BUS_W+21+:LANE_W];
  wire [      20:0] sq_hi = sq_data[BUS_W+:21];
  wire [ BUS_W-1:0] sq_word = sq_data[BUS_W-1:0];

  // ENTRY QUEUE
  // The entry channel's ready comes from flops, so no compare of this unit
  // sits on the decoder's advance path. After a stop, entries are taken and
  // dropped at the port, so none is left queued for the next job.
  reg               stopped;
  wire              queue_ready;
  wire              head_valid;
  wire              head_ready;
  wire              head_end;
  wire [      20:0] head_index;
  wire [      31:0] head_value;

  ldm_fifo #(
      .WIDTH(1 + 21 + 32),
      .DEPTH(2)
  ) u_entry_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ent_valid && running && !stopped),
      .in_ready (queue_ready),
      .in_data  ({ent_end, ent_index, ent_value}),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data ({head_end, head_index, head_value})
  );

  assign ent_ready = running && (queue_ready || stopped);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stopped <= 1'b0;
    else if (go) stopped <= 1'b0;
    else if (halt) stopped <= 1'b1;
  end

  // ENTRY MERGE
  // The word in the merge register ends before region index m_hi. It
  // leaves for the lanes once the head entry lies at or past m_hi or the
  // entries have ended. The head entry can join the next word in the same
  // cycle, so a dense region takes one entry every cycle.
  reg m_valid;
  reg m_first;
  reg m_last;
  reg [LANE_W-1:0] m_lo;  // low bits of the first index
  reg [20:0] m_hi;
  reg [BUS_W-1:0] m_word;
  reg [LANES-1:0] m_named;
  reg [31:0] m_value[0:LANES-1];
  reg [2:0] inflight;  // words in the lanes
  reg [OUT_CW-1:0] tab_avail;  // merged words not yet sent to the table client
  reg [OUT_CW-1:0] snp_avail;

  wire lt_cur = head_index < m_hi;
  wire lt_next = head_index < sq_hi;
  wire [OUT_CW-1:0] lane_words = {{(OUT_CW - 3) {1'b0}}, inflight};
  wire out_room = ((tab_avail + lane_words) < OUT_FULL) && ((snp_avail + lane_words) < OUT_FULL);
  wire requests_free = !mtab_req_valid && !msnap_req_valid;
  wire can_issue = !halt && out_room && (!m_first || requests_free);
  wire head_past = end_seen || head_end || !lt_cur;
  wire use_next = !m_valid || (head_past && can_issue);
  wire ent_fits = use_next ? (sq_valid && lt_next) : lt_cur;
  wire issue = m_valid && can_issue && (end_seen || (head_valid && (head_end || !lt_cur)));
  assign load = (!m_valid || issue) && sq_valid && !halt;
  wire [LANE_W-1:0] target_lo = use_next ? sq_lo : m_lo;
  wire [LANE_W-1:0] ent_lane = head_index[LANE_W-1:0] - target_lo;

  // Entries left after a stop are dropped
  assign head_ready = running && (halt || (opened && (head_end || ent_fits)));

  wire head_fire = head_valid && head_ready && !halt;
  wire take_entry = head_fire && !head_end;
  wire take_end = head_fire && head_end;

  assign sq_pop  = load || (halt && sq_valid);
  assign wr_step = issue && m_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_named <= {LANES{1'b0}};
    end else if (go || halt) begin
      m_valid <= 1'b0;
      m_named <= {LANES{1'b0}};
    end else begin
      if (load) begin
        m_valid <= 1'b1;
        m_named <= {LANES{1'b0}};
      end else if (issue) begin
        m_valid <= 1'b0;
      end
      if (take_entry) m_named[ent_lane] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      m_first <= sq_first;
      m_last  <= sq_last;
      m_lo    <= sq_lo;
      m_hi    <= sq_hi;
      m_word  <= sq_word;
    end
    if (take_entry) m_value[ent_lane] <= head_value;
  end

  // LANES
  wire [BUS_W-1:0] lane_out;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      if (ELEM_FMT == LDM_FMT_INT16) begin : g_i16
        ldm_dfb_merge_lane_i16 u_lane (
            .clk     (clk),
            .in_valid(issue),
            .named   (m_named[lane]),
            .snap    (m_word[lane*16+:16]),
            .g       (m_value[lane]),
            .value   (lane_out[lane*16+:16])
        );
      end else begin : g_bf16
        ldm_dfb_merge_lane_bf16 u_lane (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(issue),
            .named   (m_named[lane]),
            .snap    (m_word[lane*16+:16]),
            .g       (m_value[lane]),
            .value   (lane_out[lane*16+:16])
        );
      end
    end
  endgenerate

  reg [LAT-1:0] pipe_valid;
  reg [LAT-1:0] pipe_last;
  wire exit_valid = pipe_valid[LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {LAT{1'b0}};
    end else begin
      pipe_valid[0] <= issue;
      for (stage = 1; stage < LAT; stage = stage + 1) pipe_valid[stage] <= pipe_valid[stage-1];
    end
  end

  always @(posedge clk) begin
    pipe_last[0] <= m_last;
    for (stage = 1; stage < LAT; stage = stage + 1) pipe_last[stage] <= pipe_last[stage-1];
  end

  // MERGED WORDS
  // One buffer feeds both write clients, each from its own read pointer. The
  // write engine takes a whole request from one client before it serves the
  // other, so the buffer holds a whole request, or the two copies of a
  // request could wait on each other.
  reg [   BUS_W:0] out_mem  [0:OUT_DEPTH-1];
  reg [OUT_PW-1:0] out_wptr;
  reg [OUT_PW-1:0] tab_rptr;
  reg [OUT_PW-1:0] snp_rptr;

  always @(posedge clk) begin
    if (exit_valid) out_mem[out_wptr] <= {pipe_last[LAT-1], lane_out};
  end

  // WRITE REQUESTS
  // Both copies of a request go out when its first word enters the lanes, so
  // the write engine holds them before their data. The row and element of
  // the first byte let the write engine name the row of each failing burst.
  reg  [ 8:0] req_bytes;
  reg  [23:0] req_item;
  reg  [ 7:0] req_row_elem;
  reg  [ 7:0] req_words;
  wire [ 7:0] wr_sum = wr_elems + LANES8 - 8'd1;
  wire [ 7:0] wr_words = wr_sum >> LANE_W;
  wire        mtab_req_fire = mtab_req_valid && mtab_req_ready;
  wire        msnap_req_fire = msnap_req_valid && msnap_req_ready;

  assign mtab_req_bytes    = req_bytes;
  assign mtab_req_item     = req_item;
  assign mtab_req_row_elem = req_row_elem;
  assign mtab_req_row_dim  = dim;
  assign mtab_req_more     = 1'b0;
  assign mtab_req_barrier  = 1'b0;
  assign msnap_req_bytes   = req_bytes;
  assign msnap_req_item    = req_item;
  assign msnap_req_row_elem = req_row_elem;
  assign msnap_req_row_dim = dim;
  assign msnap_req_more    = 1'b0;
  assign msnap_req_barrier = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtab_req_valid  <= 1'b0;
      msnap_req_valid <= 1'b0;
    end else if (go) begin
      mtab_req_valid  <= 1'b0;
      msnap_req_valid <= 1'b0;
    end else begin
      if (mtab_req_fire) mtab_req_valid <= 1'b0;
      if (msnap_req_fire) msnap_req_valid <= 1'b0;
      if (wr_step) begin
        mtab_req_valid  <= 1'b1;
        msnap_req_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_step) begin
      mtab_req_addr  <= base + wr_offset;
      msnap_req_addr <= cfg_snap_out + wr_offset;
      req_bytes      <= {wr_elems, 1'b0};
      req_item       <= {8'd0, wr_row};
      req_row_elem   <= wr_lead;
      req_words      <= wr_words;
    end
  end

  // WRITE DATA
  // After a stop, words still owed to accepted requests go out as zeros,
  // because the write engine waits for them. Only the request that was
  // entering the lanes can be short, so the last owed word ends it.
  reg [11:0] tab_credit;  // words owed to accepted table requests
  reg [11:0] snp_credit;
  reg [7:0] tab_open;  // accepted table requests not yet acknowledged
  reg [7:0] snp_open;
  wire tab_has = (tab_avail != OUT_NONE);
  wire snp_has = (snp_avail != OUT_NONE);
  wire lanes_empty = (inflight == 3'd0);
  wire        tab_load = (!mtab_dat_valid || mtab_dat_ready) && (tab_credit != 12'd0) &&
      (tab_has || (halt && lanes_empty));
  wire        snp_load = (!msnap_dat_valid || msnap_dat_ready) && (snp_credit != 12'd0) &&
      (snp_has || (halt && lanes_empty));
  wire tab_word = tab_load && tab_has;
  wire snp_word = snp_load && snp_has;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight        <= 3'd0;
      out_wptr        <= {OUT_PW{1'b0}};
      tab_rptr        <= {OUT_PW{1'b0}};
      snp_rptr        <= {OUT_PW{1'b0}};
      tab_avail       <= OUT_NONE;
      snp_avail       <= OUT_NONE;
      tab_credit      <= 12'd0;
      snp_credit      <= 12'd0;
      tab_open        <= 8'd0;
      snp_open        <= 8'd0;
      mtab_dat_valid  <= 1'b0;
      msnap_dat_valid <= 1'b0;
    end else if (go) begin
      inflight        <= 3'd0;
      out_wptr        <= {OUT_PW{1'b0}};
      tab_rptr        <= {OUT_PW{1'b0}};
      snp_rptr        <= {OUT_PW{1'b0}};
      tab_avail       <= OUT_NONE;
      snp_avail       <= OUT_NONE;
      tab_credit      <= 12'd0;
      snp_credit      <= 12'd0;
      tab_open        <= 8'd0;
      snp_open        <= 8'd0;
      mtab_dat_valid  <= 1'b0;
      msnap_dat_valid <= 1'b0;
    end else begin
      inflight <= inflight + {2'd0, issue} - {2'd0, exit_valid};
      if (exit_valid) out_wptr <= out_wptr + 1'b1;
      if (tab_word) tab_rptr <= tab_rptr + 1'b1;
      if (snp_word) snp_rptr <= snp_rptr + 1'b1;
      tab_avail  <= tab_avail + {{(OUT_CW - 1) {1'b0}}, exit_valid} -
          {{(OUT_CW - 1) {1'b0}}, tab_word};
      snp_avail  <= snp_avail + {{(OUT_CW - 1) {1'b0}}, exit_valid} -
          {{(OUT_CW - 1) {1'b0}}, snp_word};
      tab_credit <= tab_credit + (mtab_req_fire ? {4'd0, req_words} : 12'd0) - {11'd0, tab_load};
      snp_credit <= snp_credit + (msnap_req_fire ? {4'd0, req_words} : 12'd0) - {11'd0, snp_load};
      tab_open <= tab_open + {7'd0, mtab_req_fire} - {7'd0, mtab_ack_valid};
      snp_open <= snp_open + {7'd0, msnap_req_fire} - {7'd0, msnap_ack_valid};
      if (mtab_dat_valid && mtab_dat_ready) mtab_dat_valid <= 1'b0;
      if (msnap_dat_valid && msnap_dat_ready) msnap_dat_valid <= 1'b0;
      if (tab_load) mtab_dat_valid <= 1'b1;
      if (snp_load) msnap_dat_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tab_load) begin
      mtab_dat_data <= tab_has ? out_mem[tab_rptr][BUS_W-1:0] : {BUS_W{1'b0}};
      mtab_dat_last <= tab_has ? out_mem[tab_rptr][BUS_W] : (tab_credit == 12'd1);
    end
    if (snp_load) begin
      msnap_dat_data <= snp_has ? out_mem[snp_rptr][BUS_W-1:0] : {BUS_W{1'b0}};
      msnap_dat_last <= snp_has ? out_mem[snp_rptr][BUS_W] : (snp_credit == 12'd1);
    end
  end


  // JOB END
  wire merged_all = started && end_seen && !rd_active && (rd_open == 8'd0) && !snap_req_valid &&
      !sq_valid && !m_valid && lanes_empty;
  wire drained = !head_valid && !snap_req_valid && (rd_open == 8'd0) && !sq_valid && !m_valid && lanes_empty &&
      !mtab_req_valid && !msnap_req_valid && (tab_credit == 12'd0) && (snp_credit == 12'd0) &&
      !mtab_dat_valid && !msnap_dat_valid && (tab_open == 8'd0) && (snp_open == 8'd0) &&
      !tab_has && !snp_has;
  wire finish = running && !go && !prep && drained && (halt || merged_all);

  assign busy = running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running  <= 1'b0;
      opened   <= 1'b0;
      started  <= 1'b0;
      end_seen <= 1'b0;
      fail_q   <= 1'b0;
      write_failed <= 1'b0;
      aborted  <= 1'b0;
      done     <= 1'b0;
      fail     <= 1'b0;
      code     <= LDM_ST_OK;
      item     <= 24'd0;
      addr     <= 32'd0;
      client   <= 4'd0;
    end else if (go) begin
      running  <= 1'b1;
      opened   <= 1'b0;
      started  <= 1'b0;
      end_seen <= 1'b0;
      fail_q   <= 1'b0;
      write_failed <= 1'b0;
      aborted  <= 1'b0;
      done     <= 1'b0;
      fail     <= 1'b0;
      code     <= LDM_ST_OK;
      item     <= 24'd0;
      addr     <= 32'd0;
      client   <= 4'd0;
    end else begin
      done <= 1'b0;
      if (running && ent_start) opened <= 1'b1;
      if (walk_start) started <= 1'b1;
      if (take_end) end_seen <= 1'b1;
      if (running && job_abort && !merged_all && !fail_q) aborted <= 1'b1;
      // A failed write only stops the unit. The write engine's capture names
      // it in the job's status, so only snapshot reads are reported here.
      if (running && ((mtab_ack_valid && mtab_ack_err) || (msnap_ack_valid && msnap_ack_err))) begin
        write_failed <= 1'b1;
      end
      if (running && word_bad && !fail_q && !aborted) begin
        fail_q <= 1'b1;
        code   <= LDM_ST_READ_ERROR;
        item   <= {3'd0, word_item};
        addr   <= word_addr;
        client <= LDM_RC_SNAP[3:0];
      end
      if (finish) begin
        running <= 1'b0;
        done    <= 1'b1;
        fail    <= fail_q || aborted;
        if (!fail_q && aborted) code <= LDM_ST_ABORTED;
      end
    end
  end

endmodule
