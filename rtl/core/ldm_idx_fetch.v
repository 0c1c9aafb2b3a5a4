// Bag-list fetch of GATHER and BACKWARD: offsets, indices and weights with per-bag checks.
module ldm_idx_fetch #(
    parameter integer BUS_W = 32
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    // Only a few descriptor words concern this unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire         job_go,
    input wire [  3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         job_abort,
    input wire         job_stop,

    // BAG LIST READ CLIENT
    output reg              bag_req_valid,
    input  wire             bag_req_ready,
    output reg  [     31:0] bag_req_addr,
    output reg  [      8:0] bag_req_bytes,
    input  wire             bag_rsp_valid,
    output reg              bag_rsp_ready,
    input  wire [BUS_W-1:0] bag_rsp_data,
    input  wire             bag_rsp_last,
    input  wire             bag_rsp_err,

    // ROW READ CLIENT
    output wire        row_req_valid,
    input  wire        row_req_ready,
    output wire [31:0] row_req_addr,
    output wire [ 8:0] row_req_bytes,

    // LOOKUP STREAM
    output wire        lk_valid,
    input  wire        lk_ready,
    output wire [15:0] lk_weight,
    output wire [ 5:0] lk_count,
    output wire        lk_first,
    output wire        lk_last,
    output wire        lk_empty,
    output wire        lk_end,
    output wire [15:0] lk_bag,
    output wire [23:0] lk_pos,
    output wire [31:0] lk_addr,
    output wire [15:0] lk_row,

    // REPORT
    output reg         idx_done,
    output wire        idx_fail,
    output wire [ 7:0] idx_code,
    output wire [23:0] idx_item,
    output wire [31:0] idx_addr,
    output wire        idx_busy
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  localparam integer IPW = BUS_W / 32;  // offsets or indices per beat
  localparam integer WPW = BUS_W / 16;  // weights per beat
  localparam integer IPWW = $clog2(IPW + 1);
  localparam integer WPWW = $clog2(WPW + 1);

  localparam integer OFF_DEPTH = 32;
  localparam integer OFF_CHUNK = 16;  // offset words per request
  localparam integer IDX_DEPTH = 64;
  localparam integer WGT_DEPTH = 64;
  localparam integer BAG_DEPTH = 8;
  localparam integer ROUTE_DEPTH = 8;
  localparam integer CREDW = 7;

  // ROUTE KINDS
  localparam [1:0] KIND_OFF = 2'd0;
  localparam [1:0] KIND_IDX = 2'd1;
  localparam [1:0] KIND_WGT = 2'd2;

  // FIFO ENTRY LAYOUTS
  localparam integer OFF_W = 33;  // err, value
  localparam integer BAG_W = 32;  // err, long, n, pos
  localparam integer VD_W = 58;  // err, addr, bad, pos
  localparam integer ROUTE_W = 65;  // kind, addr, words, pos

  localparam [16:0] MAX_BAG = LDM_MAX_BAG[16:0];

  // JOB CONFIGURATION
  wire        go = job_go && ((job_op == LDM_OP_GATHER) || (job_op == LDM_OP_BACKWARD));
  reg         active;
  reg         stop_q;
  reg  [15:0] cfg_bags;
  reg  [31:0] cfg_idx_base;
  reg  [31:0] cfg_wgt_base;
  reg         cfg_weighted;
  reg         cfg_fetch_rows;
  reg  [31:0] cfg_row_base;
  reg  [16:0] cfg_rows;
  reg  [ 7:0] cfg_dim;
  reg  [15:0] cfg_stride;

  wire [ 1:0] desc_pool = job_desc[LDM_JD_CTRL*32+LDM_CTRL_POOL_LSB+:LDM_CTRL_POOL_W];
  wire [15:0] desc_bags = job_desc[LDM_JD_BAGS*32+:16];
  wire [15:0] desc_start = job_desc[LDM_JD_START*32+:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_bags       <= 16'd0;
      cfg_idx_base   <= 32'd0;
      cfg_wgt_base   <= 32'd0;
      cfg_weighted   <= 1'b0;
      cfg_fetch_rows <= 1'b0;
      cfg_row_base   <= 32'd0;
      cfg_rows       <= 17'd0;
      cfg_dim        <= 8'd0;
      cfg_stride     <= 16'd0;
    end else if (go) begin
      cfg_bags       <= desc_bags;
      cfg_idx_base   <= job_desc[LDM_JD_INDICES*32+:32];
      cfg_wgt_base   <= job_desc[LDM_JD_WEIGHTS*32+:32];
      cfg_weighted   <= desc_pool == LDM_POOL_WEIGHTED;
      cfg_fetch_rows <= job_op == LDM_OP_GATHER;
      cfg_row_base   <= job_tdesc[LDM_TD_BASE*32+:32];
      cfg_rows       <= job_tdesc[LDM_TD_ROWS*32+:17];
      cfg_dim        <= job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
      cfg_stride     <= job_tdesc[LDM_TD_STRIDE*32+:16];
    end
  end

  // RELEASE SIDE
  wire rows_stop;
  wire rows_idle;
  wire bag_pop;
  wire vd_pop;
  wire idx_pop;
  wire wgt_pop;

  // Once the release stops, every later bag-list word is dropped.
  wire halt = rows_stop || !active;

  // FIFO SIGNALS
  wire [IPWW-1:0] off_push_count;
  wire [IPW*OFF_W-1:0] off_push_data;
  wire [OFF_W-1:0] off_head;
  wire off_empty;
  wire off_pop;

  wire [IPWW-1:0] idx_push_count;
  wire [IPW*16-1:0] idx_push_data;
  wire [15:0] idx_head;

  wire [WPWW-1:0] wgt_push_count;
  wire [BUS_W-1:0] wgt_push_data;
  wire [15:0] wgt_head;

  wire bag_push;
  wire [BAG_W-1:0] bag_push_data;
  wire [BAG_W-1:0] bag_head;
  wire bag_empty;
  wire bag_full;

  wire vd_push;
  wire [VD_W-1:0] vd_push_data;
  wire [VD_W-1:0] vd_head;
  wire vd_empty;

  wire route_push;
  wire [ROUTE_W-1:0] route_push_data;
  wire [ROUTE_W-1:0] route_head;
  wire route_empty;
  wire route_full;
  wire route_pop;

  // Queue levels read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire off_full;
  wire [$clog2(OFF_DEPTH):0] off_count;
  wire idx_empty;
  wire idx_full;
  wire [$clog2(IDX_DEPTH):0] idx_count;
  wire wgt_empty;
  wire wgt_full;
  wire [$clog2(WGT_DEPTH):0] wgt_count;
  wire [$clog2(BAG_DEPTH):0] bag_count;
  wire vd_full;
  wire [$clog2(BAG_DEPTH):0] vd_count;
  wire [$clog2(ROUTE_DEPTH):0] route_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // OFFSET REQUESTS
  reg [31:0] off_next_addr;
  reg [16:0] off_left;
  reg [CREDW-1:0] off_credit;
  wire [16:0] off_chunk = (off_left < OFF_CHUNK[16:0]) ? off_left : OFF_CHUNK[16:0];
  wire off_want;

  // BAG SETUP
  reg setup_have_prev;
  reg [31:0] setup_prev;
  reg setup_prev_err;
  reg [16:0] setup_bag;
  reg setup_halt;
  reg pend_idx;
  reg pend_wgt;
  reg [31:0] pend_idx_addr;
  reg [31:0] pend_wgt_addr;
  reg [5:0] pend_n;
  reg [23:0] pend_pos;
  reg [CREDW-1:0] idx_credit;
  reg [CREDW-1:0] wgt_credit;

  wire [31:0] off_head_value = off_head[31:0];
  wire off_head_err = off_head[32];
  wire [31:0] setup_len = off_head_value - setup_prev;
  wire setup_long = setup_len > {15'd0, MAX_BAG};
  wire setup_err = setup_prev_err || off_head_err;
  wire setup_open = active && !halt && !setup_halt;
  wire setup_first = setup_open && !setup_have_prev && !off_empty;
  wire                        setup_step = setup_open && setup_have_prev && !off_empty &&
      (setup_bag != {1'b0, cfg_bags}) && !bag_full && !pend_idx && !pend_wgt;
  wire setup_fetch = !setup_long && !setup_err && (setup_len != 32'd0);

  assign off_want = active && !halt && !setup_halt && (off_left != 17'd0) &&
      ({{(17 - CREDW) {1'b0}}, off_credit} >= off_chunk);
  assign off_pop = setup_first || setup_step;
  assign bag_push = setup_step;
  assign bag_push_data = {setup_err, setup_long, setup_len[5:0], setup_prev[23:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_have_prev <= 1'b0;
      setup_prev      <= 32'd0;
      setup_prev_err  <= 1'b0;
      setup_bag       <= 17'd0;
      setup_halt      <= 1'b0;
    end else if (go) begin
      setup_have_prev <= 1'b0;
      setup_prev_err  <= 1'b0;
      setup_bag       <= {1'b0, desc_start};
      setup_halt      <= 1'b0;
    end else if (setup_first) begin
      setup_have_prev <= 1'b1;
      setup_prev      <= off_head_value;
      setup_prev_err  <= off_head_err;
    end else if (setup_step) begin
      setup_prev     <= off_head_value;
      setup_prev_err <= off_head_err;
      setup_bag      <= setup_bag + 17'd1;
      // No later bag can be released past a failing one.
      if (setup_long || setup_err) setup_halt <= 1'b1;
    end
  end

  // REQUEST ISSUE
  wire req_slot = !bag_req_valid || bag_req_ready;
  wire can_issue = active && !halt && req_slot && !route_full;
  wire issue_off = can_issue && off_want;
  wire issue_idx = can_issue && !off_want && pend_idx &&
      (idx_credit >= {{(CREDW - 6) {1'b0}}, pend_n});
  wire issue_wgt = can_issue && !off_want && !pend_idx && pend_wgt &&
      (wgt_credit >= {{(CREDW - 6) {1'b0}}, pend_n});

  wire [6:0] off_chunk_words = off_chunk[6:0];

  assign route_push = issue_off || issue_idx || issue_wgt;
  assign route_push_data = issue_off ? {KIND_OFF, off_next_addr, off_chunk_words, 24'd0} :
      issue_idx ? {KIND_IDX, pend_idx_addr, 1'b0, pend_n, pend_pos} :
      {KIND_WGT, pend_wgt_addr, 1'b0, pend_n, pend_pos};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bag_req_valid <= 1'b0;
      bag_req_addr  <= 32'd0;
      bag_req_bytes <= 9'd0;
    end else begin
      if (bag_req_ready) bag_req_valid <= 1'b0;
      if (issue_off) begin
        bag_req_valid <= 1'b1;
        bag_req_addr  <= off_next_addr;
        bag_req_bytes <= {off_chunk_words, 2'b00};
      end else if (issue_idx) begin
        bag_req_valid <= 1'b1;
        bag_req_addr  <= pend_idx_addr;
        bag_req_bytes <= {1'b0, pend_n, 2'b00};
      end else if (issue_wgt) begin
        bag_req_valid <= 1'b1;
        bag_req_addr  <= pend_wgt_addr;
        bag_req_bytes <= {2'b00, pend_n, 1'b0};
      end
    end
  end

  // Offsets cover bags START to B, so one word more than the bags run.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_next_addr <= 32'd0;
      off_left      <= 17'd0;
      off_credit    <= OFF_DEPTH[CREDW-1:0];
    end else if (go) begin
      off_next_addr <= job_desc[LDM_JD_OFFSETS*32+:32] + {14'd0, desc_start, 2'b00};
      off_left <= (desc_bags == desc_start) ? 17'd0 :
          {1'b0, desc_bags} - {1'b0, desc_start} + 17'd1;
      off_credit <= OFF_DEPTH[CREDW-1:0];
    end else begin
      if (issue_off) begin
        off_next_addr <= off_next_addr + {23'd0, off_chunk_words, 2'b00};
        off_left      <= off_left - off_chunk;
      end
      off_credit <= off_credit - (issue_off ? off_chunk_words : 7'd0) + {6'd0, off_pop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_idx      <= 1'b0;
      pend_wgt      <= 1'b0;
      pend_idx_addr <= 32'd0;
      pend_wgt_addr <= 32'd0;
      pend_n        <= 6'd0;
      pend_pos      <= 24'd0;
    end else if (go || halt) begin
      pend_idx <= 1'b0;
      pend_wgt <= 1'b0;
    end else if (setup_step) begin
      pend_idx      <= setup_fetch;
      pend_wgt      <= setup_fetch && cfg_weighted;
      pend_idx_addr <= cfg_idx_base + {setup_prev[29:0], 2'b00};
      pend_wgt_addr <= cfg_wgt_base + {setup_prev[30:0], 1'b0};
      pend_n        <= setup_len[5:0];
      pend_pos      <= setup_prev[23:0];
    end else begin
      if (issue_idx) pend_idx <= 1'b0;
      if (issue_wgt) pend_wgt <= 1'b0;
    end
  end

  // Index and weight space is reserved at request time, so the response
  // stream never waits on the release side.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_credit <= IDX_DEPTH[CREDW-1:0];
      wgt_credit <= WGT_DEPTH[CREDW-1:0];
    end else if (go) begin
      idx_credit <= IDX_DEPTH[CREDW-1:0];
      wgt_credit <= WGT_DEPTH[CREDW-1:0];
    end else begin
      idx_credit <= idx_credit - (issue_idx ? {1'b0, pend_n} : 7'd0) + {6'd0, idx_pop};
      wgt_credit <= wgt_credit - (issue_wgt ? {1'b0, pend_n} : 7'd0) + {6'd0, wgt_pop};
    end
  end

  // RESPONSE ROUTING
  wire [ 1:0] rt_kind = route_head[64:63];
  wire [31:0] rt_addr = route_head[62:31];
  wire [ 6:0] rt_words = route_head[30:24];
  wire [23:0] rt_pos = route_head[23:0];
  reg  [ 6:0] rsp_cnt;
  wire [ 6:0] rsp_left = rt_words - rsp_cnt;
  wire        rsp_take = bag_rsp_valid && bag_rsp_ready;
  wire        rsp_keep = rsp_take && !halt;
  wire        rsp_off = rsp_keep && (rt_kind == KIND_OFF);
  wire        rsp_idx = rsp_keep && (rt_kind == KIND_IDX);
  wire        rsp_wgt = rsp_keep && (rt_kind == KIND_WGT);
  wire [ 6:0] beat_words = (rsp_left < IPW[6:0]) ? rsp_left : IPW[6:0];
  wire [ 6:0] beat_halves = (rsp_left < WPW[6:0]) ? rsp_left : WPW[6:0];
  wire [ 6:0] beat_step = (rt_kind == KIND_WGT) ? beat_halves : beat_words;

  assign route_pop = rsp_take && bag_rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_cnt       <= 7'd0;
      bag_rsp_ready <= 1'b0;
    end else begin
      bag_rsp_ready <= 1'b1;
      if (go) rsp_cnt <= 7'd0;
      else if (rsp_take) rsp_cnt <= bag_rsp_last ? 7'd0 : rsp_cnt + beat_step;
    end
  end

  // BEAT ENTRIES
  genvar lane;
  generate
    for (lane = 0; lane < IPW; lane = lane + 1) begin : g_off_lane
      assign off_push_data[lane*OFF_W+:OFF_W] = {bag_rsp_err, bag_rsp_data[lane*32+:32]};
      assign idx_push_data[lane*16+:16] = bag_rsp_data[lane*32+:16];
    end
  endgenerate

  assign off_push_count = rsp_off ? beat_words[IPWW-1:0] : {IPWW{1'b0}};
  assign idx_push_count = rsp_idx ? beat_words[IPWW-1:0] : {IPWW{1'b0}};
  assign wgt_push_count = rsp_wgt ? beat_halves[WPWW-1:0] : {WPWW{1'b0}};
  assign wgt_push_data  = bag_rsp_data;

  // First failing offset word, kept for the bag that consumes it
  reg        off_err_seen;
  reg [31:0] off_err_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_err_seen <= 1'b0;
      off_err_addr <= 32'd0;
    end else if (go) begin
      off_err_seen <= 1'b0;
      off_err_addr <= 32'd0;
    end else if (rsp_off && bag_rsp_err && !off_err_seen) begin
      off_err_seen <= 1'b1;
      off_err_addr <= rt_addr;
    end
  end

  // INDEX CHECKS
  reg     [IPW-1:0] beat_bad;
  reg     [   23:0] beat_bad_pos;
  reg               beat_found;
  integer           k;

  always @(*) begin
    beat_bad     = {IPW{1'b0}};
    beat_bad_pos = 24'd0;
    beat_found   = 1'b0;
    for (k = 0; k < IPW; k = k + 1) begin
      beat_bad[k] = (k < beat_words) && ((bag_rsp_data[k*32+17+:15] != 15'd0) ||
                                         (bag_rsp_data[k*32+:17] >= cfg_rows));
      if (beat_bad[k] && !beat_found) begin
        beat_found   = 1'b1;
        beat_bad_pos = rt_pos + {17'd0, rsp_cnt} + k[23:0];
      end
    end
  end

  // Verdict of the bag whose indices and weights are arriving
  reg         vd_bad;
  reg  [23:0] vd_pos;
  reg         vd_err;
  reg  [31:0] vd_addr;
  wire        vd_bad_next = vd_bad || (rsp_idx && beat_found);
  wire [23:0] vd_pos_next = vd_bad ? vd_pos : beat_bad_pos;
  wire        vd_err_next = vd_err || bag_rsp_err;
  wire [31:0] vd_addr_next = vd_err ? vd_addr : rt_addr;
  wire        vd_close = bag_rsp_last && ((rsp_idx && !cfg_weighted) || rsp_wgt);

  assign vd_push = vd_close;
  assign vd_push_data = {vd_err_next, vd_addr_next, vd_bad_next, vd_pos_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vd_bad  <= 1'b0;
      vd_pos  <= 24'd0;
      vd_err  <= 1'b0;
      vd_addr <= 32'd0;
    end else if (go || vd_close) begin
      vd_bad  <= 1'b0;
      vd_pos  <= 24'd0;
      vd_err  <= 1'b0;
      vd_addr <= 32'd0;
    end else if (rsp_idx || rsp_wgt) begin
      vd_bad  <= vd_bad_next;
      vd_pos  <= vd_pos_next;
      vd_err  <= vd_err_next;
      vd_addr <= vd_addr_next;
    end
  end

  // QUEUES
  ldm_idx_fifo #(
      .WIDTH(ROUTE_W),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(route_push),
      .push_data (route_push_data),
      .pop       (route_pop),
      .head      (route_head),
      .count     (route_count),
      .empty     (route_empty),
      .full      (route_full)
  );

  ldm_idx_fifo #(
      .WIDTH    (OFF_W),
      .DEPTH    (OFF_DEPTH),
      .PUSH     (IPW),
      .HEAD_FLOP(1)
  ) u_off (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(off_push_count),
      .push_data (off_push_data),
      .pop       (off_pop),
      .head      (off_head),
      .count     (off_count),
      .empty     (off_empty),
      .full      (off_full)
  );

  ldm_idx_fifo #(
      .WIDTH(16),
      .DEPTH(IDX_DEPTH),
      .PUSH (IPW)
  ) u_index (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(idx_push_count),
      .push_data (idx_push_data),
      .pop       (idx_pop),
      .head      (idx_head),
      .count     (idx_count),
      .empty     (idx_empty),
      .full      (idx_full)
  );

  ldm_idx_fifo #(
      .WIDTH(16),
      .DEPTH(WGT_DEPTH),
      .PUSH (WPW)
  ) u_weight (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(wgt_push_count),
      .push_data (wgt_push_data),
      .pop       (wgt_pop),
      .head      (wgt_head),
      .count     (wgt_count),
      .empty     (wgt_empty),
      .full      (wgt_full)
  );

  ldm_idx_fifo #(
      .WIDTH(BAG_W),
      .DEPTH(BAG_DEPTH)
  ) u_bag (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(bag_push),
      .push_data (bag_push_data),
      .pop       (bag_pop),
      .head      (bag_head),
      .count     (bag_count),
      .empty     (bag_empty),
      .full      (bag_full)
  );

  ldm_idx_fifo #(
      .WIDTH(VD_W),
      .DEPTH(BAG_DEPTH)
  ) u_verdict (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(vd_push),
      .push_data (vd_push_data),
      .pop       (vd_pop),
      .head      (vd_head),
      .count     (vd_count),
      .empty     (vd_empty),
      .full      (vd_full)
  );

  // RELEASE AND ROW ISSUE
  ldm_idx_rows u_rows (
      .clk           (clk),
      .rst_n         (rst_n),
      .go            (go),
      .active        (active),
      .stop          (stop_q),
      .job_abort     (job_abort),
      .cfg_bags      (cfg_bags),
      .cfg_start     (desc_start),
      .cfg_weighted  (cfg_weighted),
      .cfg_fetch_rows(cfg_fetch_rows),
      .cfg_row_base  (cfg_row_base),
      .cfg_stride    (cfg_stride),
      .cfg_dim       (cfg_dim),
      .bag_valid     (!bag_empty),
      .bag_err       (bag_head[31]),
      .bag_long      (bag_head[30]),
      .bag_n         (bag_head[29:24]),
      .bag_pos       (bag_head[23:0]),
      .bag_pop       (bag_pop),
      .bag_err_addr  (off_err_addr),
      .vd_valid      (!vd_empty),
      .vd_err        (vd_head[57]),
      .vd_addr       (vd_head[56:25]),
      .vd_bad        (vd_head[24]),
      .vd_pos        (vd_head[23:0]),
      .vd_pop        (vd_pop),
      .idx_row       (idx_head),
      .idx_pop       (idx_pop),
      .wgt_value     (wgt_head),
      .wgt_pop       (wgt_pop),
      .row_req_valid (row_req_valid),
      .row_req_ready (row_req_ready),
      .row_req_addr  (row_req_addr),
      .row_req_bytes (row_req_bytes),
      .lk_valid      (lk_valid),
      .lk_ready      (lk_ready),
      .lk_weight     (lk_weight),
      .lk_count      (lk_count),
      .lk_first      (lk_first),
      .lk_last       (lk_last),
      .lk_empty      (lk_empty),
      .lk_end        (lk_end),
      .lk_bag        (lk_bag),
      .lk_pos        (lk_pos),
      .lk_addr       (lk_addr),
      .lk_row        (lk_row),
      .fail          (idx_fail),
      .fail_code     (idx_code),
      .fail_item     (idx_item),
      .fail_addr     (idx_addr),
      .rows_stop     (rows_stop),
      .rows_idle     (rows_idle)
  );

  // JOB STATE
  wire finish = active && rows_idle && !bag_req_valid && route_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active   <= 1'b0;
      stop_q   <= 1'b0;
      idx_done <= 1'b0;
    end else begin
      idx_done <= finish;
      if (go) begin
        active <= 1'b1;
        stop_q <= 1'b0;
      end else begin
        if (finish) active <= 1'b0;
        if (job_stop && active) stop_q <= 1'b1;
      end
    end
  end

  // The done pulse needs one more clock edge to clear, so busy covers it.
  assign idx_busy = active || idx_done;

endmodule
