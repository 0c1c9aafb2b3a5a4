// Optimizer: reads each read-out row and its state, applies SGD or Adagrad and writes both back.
module ldm_opt #(
    parameter integer ELEM_FMT = 0,
    parameter integer LANES    = 2,
    parameter integer BUS_W    = 32
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    // Only the seed and a few table words concern this unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire         job_go,
    input wire [  3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    // Abort takes effect upstream at bag boundaries, and read-outs already issued complete.
    input wire         job_abort,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         job_stop,

    // READ-OUTS FROM THE ACCUMULATOR
    input  wire                ro_valid,
    output wire                ro_ready,
    input  wire [        15:0] ro_row,
    input  wire [         7:0] ro_slot,
    input  wire [LANES*32-1:0] ro_data,
    input  wire                ro_first,
    input  wire                ro_last,
    input  wire                ro_flush,
    input  wire                ro_end,

    // SLOT FREES TO THE DEDUPLICATOR
    output reg       sf_valid,
    output reg [7:0] sf_slot,
    output reg       sf_ok,

    // TABLE ROWS, READ CLIENT 4
    output wire             orow_req_valid,
    input  wire             orow_req_ready,
    output wire [     31:0] orow_req_addr,
    output wire [      8:0] orow_req_bytes,
    input  wire             orow_rsp_valid,
    output reg              orow_rsp_ready,
    input  wire [BUS_W-1:0] orow_rsp_data,
    input  wire             orow_rsp_last,
    input  wire             orow_rsp_err,

    // STATE WORDS, READ CLIENT 5
    output wire             ostate_req_valid,
    input  wire             ostate_req_ready,
    output wire [     31:0] ostate_req_addr,
    output wire [      8:0] ostate_req_bytes,
    input  wire             ostate_rsp_valid,
    output reg              ostate_rsp_ready,
    input  wire [BUS_W-1:0] ostate_rsp_data,
    input  wire             ostate_rsp_last,
    input  wire             ostate_rsp_err,

    // TABLE ROWS, WRITE CLIENT 2
    output wire             orow_wreq_valid,
    input  wire             orow_wreq_ready,
    output wire [     31:0] orow_wreq_addr,
    output wire [      8:0] orow_wreq_bytes,
    output wire [     23:0] orow_wreq_item,
    output wire             orow_wreq_more,
    output wire             orow_wreq_barrier,
    output wire             orow_wdat_valid,
    input  wire             orow_wdat_ready,
    output wire [BUS_W-1:0] orow_wdat_data,
    output wire             orow_wdat_last,
    input  wire             orow_wack_valid,
    input  wire             orow_wack_err,

    // STATE WORDS, WRITE CLIENT 3
    output wire             ostate_wreq_valid,
    input  wire             ostate_wreq_ready,
    output wire [     31:0] ostate_wreq_addr,
    output wire [      8:0] ostate_wreq_bytes,
    output wire [     23:0] ostate_wreq_item,
    output wire             ostate_wreq_more,
    output wire             ostate_wreq_barrier,
    output wire             ostate_wdat_valid,
    input  wire             ostate_wdat_ready,
    output wire [BUS_W-1:0] ostate_wdat_data,
    output wire             ostate_wdat_last,
    input  wire             ostate_wack_valid,
    input  wire             ostate_wack_err,

    // REPORT
    output reg         opt_done,
    output reg         opt_fail,
    output reg  [ 7:0] opt_code,
    output reg  [23:0] opt_item,
    output reg  [31:0] opt_addr,
    output reg  [ 3:0] opt_client,
    output reg  [15:0] opt_count,   // rows written back without error
    output wire        opt_busy,
    output wire        opt_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  // SIZES
  localparam integer GRP_W = LANES * 32;  // gradient group
  localparam integer ROW_W = LANES * 16;  // row elements of a group, one bus word
  localparam integer LANE_LOG = $clog2(LANES);
  localparam integer BUF_DEPTH = 512 / LANES;  // groups of the 512-word buffer
  localparam integer GA_W = $clog2(BUF_DEPTH);
  localparam integer NENT = 16;  // rows held from read-out to slot free
  localparam integer ENT_W = 4;
  localparam integer NSPAN = 8;  // buffer spans of 64 elements, or four of 128
  localparam integer SPAN_W = 3;
  localparam integer SPAN_LOG = $clog2(64 / LANES);  // groups of a narrow span
  localparam integer GC_W = 8;
  localparam integer IN_W = 3 + 16 + 8 + GRP_W;
  localparam integer RQ_W = 32 + 9;
  localparam integer DQ_DEPTH = 16;
  localparam integer DQ_W = $clog2(DQ_DEPTH + 1);
  localparam [DQ_W-1:0] DQ_FULL = DQ_DEPTH[DQ_W-1:0];
  localparam [ENT_W-1:0] ENT_ONE = 1;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;

  genvar lane;
  integer e;
  integer k;

  // JOB CONFIGURATION
  wire go = job_go && ((job_op == LDM_OP_BACKWARD) || (job_op == LDM_OP_UPDATE));
  wire [7:0] desc_dim = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
  wire [LDM_TD_OPT_W-1:0] desc_opt = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_OPT_LSB+:LDM_TD_OPT_W];
  wire [7:0] desc_groups = (desc_dim + LANES[7:0] - 8'd1) >> LANE_LOG;
  wire [8:0] last_group_start = {1'b0, desc_groups - 8'd1} << LANE_LOG;

  reg active;
  reg [31:0] cfg_base;
  reg [15:0] cfg_stride;
  reg [31:0] cfg_state;
  reg [7:0] cfg_dim;
  reg [7:0] cfg_groups;
  reg cfg_adagrad;
  reg cfg_wide;  // more than 64 elements, four spans
  reg [15:0] cfg_lr;
  reg [31:0] cfg_eps;
  reg [5:0] cfg_shift;
  reg [4:0] cfg_q;
  reg [LANES-1:0] cfg_last_mask;
  reg [SPAN_W-1:0] cfg_span_mask;
  reg [LANES-1:0] last_mask;

  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      last_mask[k] = (last_group_start + k[8:0]) < {1'b0, desc_dim};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_base      <= 32'd0;
      cfg_stride    <= 16'd0;
      cfg_state     <= 32'd0;
      cfg_dim       <= 8'd0;
      cfg_groups    <= 8'd0;
      cfg_adagrad   <= 1'b0;
      cfg_wide      <= 1'b0;
      cfg_lr        <= 16'd0;
      cfg_eps       <= 32'd0;
      cfg_shift     <= 6'd0;
      cfg_q         <= 5'd0;
      cfg_last_mask <= {LANES{1'b0}};
      cfg_span_mask <= {SPAN_W{1'b1}};
    end else if (go) begin
      cfg_base      <= job_tdesc[LDM_TD_BASE*32+:32];
      cfg_stride    <= job_tdesc[LDM_TD_STRIDE*32+:16];
      cfg_state     <= job_tdesc[LDM_TD_STATE*32+:32];
      cfg_dim       <= desc_dim;
      cfg_groups    <= desc_groups;
      cfg_adagrad   <= desc_opt == LDM_OPT_ADAGRAD;
      cfg_wide      <= desc_dim > 8'd64;
      cfg_lr        <= job_tdesc[LDM_TD_LR*32+:16];
      cfg_eps       <= job_tdesc[LDM_TD_EPS*32+:32];
      cfg_shift     <= job_tdesc[LDM_TD_OPTCFG*32+:6];
      cfg_q         <= job_tdesc[LDM_TD_OPTCFG*32+8+:5];
      cfg_last_mask <= last_mask;
      cfg_span_mask <= (desc_dim > 8'd64) ? 3'b011 : 3'b111;
    end
  end

  // RD lookup
  // The table output is registered to keep the lookup out of the first
  // multiplier stage. A row reaches that stage many cycles after go.
  wire [15:0] rd_lookup;
  reg  [15:0] cfg_rd;

  ldm_opt_rd_table u_rd (
      .dim(cfg_dim),
      .rd (rd_lookup)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_rd <= 16'd0;
    else cfg_rd <= rd_lookup;
  end

  function automatic [GA_W-1:0] span_base;
    input [SPAN_W-1:0] span;
    input wide;
    begin
      if (wide) span_base = {{(GA_W - SPAN_W) {1'b0}}, span} << (SPAN_LOG + 1);
      else span_base = {{(GA_W - SPAN_W) {1'b0}}, span} << SPAN_LOG;
    end
  endfunction

  // STOP AND FAILURE
  // After a stop, rows already decided are written back and no further row is decided.
  reg               fail_q;
  reg               stopped_q;
  wire              halt = stopped_q || job_stop || fail_q;

  // ENTRIES
  reg  [  NENT-1:0] ent_valid;
  reg  [  NENT-1:0] ent_read;  // row and state reads issued
  reg  [  NENT-1:0] ent_grad_done;
  reg  [  NENT-1:0] ent_row_done;
  reg  [  NENT-1:0] ent_state_done;
  reg  [  NENT-1:0] ent_rd_err;
  reg  [  NENT-1:0] ent_launched;
  reg  [  NENT-1:0] ent_param_done;
  reg  [  NENT-1:0] ent_decided;
  reg  [  NENT-1:0] ent_write;
  reg  [  NENT-1:0] ent_row_acked;
  reg  [  NENT-1:0] ent_state_acked;
  reg  [  NENT-1:0] ent_wr_err;
  reg  [      15:0] ent_row                                 [ 0:NENT-1];
  reg  [       7:0] ent_slot                                [ 0:NENT-1];
  reg  [      31:0] ent_addr                                [ 0:NENT-1];
  reg  [SPAN_W-1:0] ent_span                                [ 0:NENT-1];

  reg  [ ENT_W-1:0] alloc_ptr;
  reg  [ ENT_W-1:0] launch_ptr;
  reg  [ ENT_W-1:0] comp_ptr;
  reg  [ ENT_W-1:0] free_ptr;
  reg  [ ENT_W-1:0] rsp_row_ptr;
  reg  [ ENT_W-1:0] rsp_state_ptr;

  // BUFFER SPANS
  // A span holds a row's gradient, row words and parameters until the lanes
  // have read its last group. The entry stays until the acknowledgements.
  reg  [ NSPAN-1:0] span_busy;
  reg  [ NSPAN-1:0] span_release;
  reg  [SPAN_W-1:0] span_ptr;
  reg  [      37:0] span_sumsq                              [0:NSPAN-1];
  reg  [      31:0] span_old_state                          [0:NSPAN-1];
  reg  [      31:0] span_mult                               [0:NSPAN-1];
  reg  [       6:0] span_shift                              [0:NSPAN-1];
  reg  [      31:0] span_new_state                          [0:NSPAN-1];

  // READ-OUT INPUT
  wire              in_valid;
  wire [  IN_W-1:0] in_data;
  wire              in_pop;

  ldm_fifo #(
      .WIDTH(IN_W),
      .DEPTH(2)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ro_valid),
      .in_ready (ro_ready),
      .in_data  ({ro_end, ro_first, ro_last, ro_row, ro_slot, ro_data}),
      .out_valid(in_valid),
      .out_ready(in_pop),
      .out_data (in_data)
  );

  wire             hd_end = in_data[IN_W-1];
  wire             hd_first = in_data[IN_W-2];
  wire             hd_last = in_data[IN_W-3];
  wire [     15:0] hd_row = in_data[IN_W-4-:16];
  wire [      7:0] hd_slot = in_data[GRP_W+:8];
  wire [GRP_W-1:0] hd_grad = in_data[GRP_W-1:0];
  wire             unused_flush = ro_flush;

  // HELD ROWS
  // A read-out of a row that an entry still holds waits until that entry frees,
  // so the row is read again only after its write-back is acknowledged.
  reg              held;

  always @* begin
    held = 1'b0;
    for (e = 0; e < NENT; e = e + 1) begin
      if (ent_valid[e] && ent_row[e] == hd_row) held = 1'b1;
    end
  end

  wire can_alloc = !ent_valid[alloc_ptr] && !span_busy[span_ptr] && !held;
  assign in_pop = active && in_valid && (hd_end || !hd_first || can_alloc);
  wire              take_group = in_pop && !hd_end;
  wire              alloc = take_group && hd_first;

  // GRADIENT INGEST
  reg  [ ENT_W-1:0] ing_ent;
  reg  [SPAN_W-1:0] ing_span;
  reg  [  GC_W-1:0] ing_grp;
  reg               end_seen;

  wire [ ENT_W-1:0] grp_ent = hd_first ? alloc_ptr : ing_ent;
  wire [SPAN_W-1:0] grp_span = hd_first ? span_ptr : ing_span;
  wire [  GC_W-1:0] grp_index = hd_first ? {GC_W{1'b0}} : ing_grp;
  wire [  GA_W-1:0] grad_wr_addr = span_base(grp_span, cfg_wide) + grp_index[GA_W-1:0];
  wire [ LANES-1:0] grp_mask = hd_last ? cfg_last_mask : {LANES{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ent  <= {ENT_W{1'b0}};
      ing_span <= {SPAN_W{1'b0}};
      ing_grp  <= {GC_W{1'b0}};
      end_seen <= 1'b0;
    end else if (go) begin
      end_seen <= 1'b0;
    end else begin
      if (in_pop && hd_end) end_seen <= 1'b1;
      if (take_group) begin
        ing_ent  <= grp_ent;
        ing_span <= grp_span;
        ing_grp  <= grp_index + 1'b1;
      end
    end
  end

  // GRADIENT BUFFER
  wire             grad_rd_en;
  wire [ GA_W-1:0] grad_rd_addr;
  wire [GRP_W-1:0] grad_rd_data;
  wire             grad_sel;

  ldm_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(GRP_W)
  ) u_grad_buf (
      .clk    (clk),
      .wr_en  (take_group),
      .wr_addr(grad_wr_addr),
      .wr_data(hd_grad),
      .rd_en  (grad_rd_en),
      .rd_addr(grad_rd_addr),
      .rd_data(grad_rd_data),
      .sel    (grad_sel)
  );

  // ROW ADDRESS
  // Row times stride takes the two multiplier stages, so the read requests
  // leave two cycles after the read-out starts.
  reg              addr1_valid;
  reg              addr2_valid;
  reg              addr1_read;
  reg              addr2_read;
  reg  [ENT_W-1:0] addr1_ent;
  reg  [ENT_W-1:0] addr2_ent;
  reg  [     15:0] addr1_row;
  reg  [     15:0] addr2_row;
  wire [     31:0] row_offset;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_row_offset (
      .clk   (clk),
      .in_en (alloc),
      .mid_en(addr1_valid),
      .a     (hd_row),
      .b     (cfg_stride),
      .p     (row_offset)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr1_valid <= 1'b0;
      addr2_valid <= 1'b0;
    end else begin
      addr1_valid <= alloc;
      addr2_valid <= addr1_valid;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      addr1_read <= !halt;
      addr1_ent  <= alloc_ptr;
      addr1_row  <= hd_row;
    end
    if (addr1_valid) begin
      addr2_read <= addr1_read;
      addr2_ent  <= addr1_ent;
      addr2_row  <= addr1_row;
    end
  end

  wire [    31:0] row_addr = cfg_base + row_offset;
  wire [    31:0] state_addr = cfg_state + {14'd0, addr2_row, 2'b00};
  wire            row_rq_push = addr2_valid && addr2_read;
  wire            state_rq_push = addr2_valid && addr2_read && cfg_adagrad;

  // READ REQUESTS
  // A request waits here only while its span is held, so a queue of spans never overflows.
  wire            row_rq_ready;
  wire            state_rq_ready;
  wire [RQ_W-1:0] row_rq_out;
  wire [RQ_W-1:0] state_rq_out;

  ldm_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(NSPAN)
  ) u_row_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_rq_push),
      .in_ready (row_rq_ready),
      .in_data  ({row_addr, cfg_dim, 1'b0}),
      .out_valid(orow_req_valid),
      .out_ready(orow_req_ready),
      .out_data (row_rq_out)
  );

  ldm_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(NSPAN)
  ) u_state_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_rq_push),
      .in_ready (state_rq_ready),
      .in_data  ({state_addr, 9'd4}),
      .out_valid(ostate_req_valid),
      .out_ready(ostate_req_ready),
      .out_data (state_rq_out)
  );

  assign orow_req_addr    = row_rq_out[RQ_W-1-:32];
  assign orow_req_bytes   = row_rq_out[8:0];
  assign ostate_req_addr  = state_rq_out[RQ_W-1-:32];
  assign ostate_req_bytes = state_rq_out[8:0];

  // ROW RESPONSES
  reg [GC_W-1:0] rsp_row_word;
  reg rsp_row_err;
  wire row_rsp_fire = orow_rsp_valid && orow_rsp_ready;
  wire row_rsp_end = row_rsp_fire && orow_rsp_last;
  wire row_rsp_bad = row_rsp_end && (rsp_row_err || orow_rsp_err);
  wire [GA_W-1:0] row_wr_addr = span_base(ent_span[rsp_row_ptr], cfg_wide) + rsp_row_word[GA_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orow_rsp_ready <= 1'b0;
      rsp_row_word   <= {GC_W{1'b0}};
      rsp_row_err    <= 1'b0;
    end else begin
      orow_rsp_ready <= 1'b1;
      if (row_rsp_end) begin
        rsp_row_word <= {GC_W{1'b0}};
        rsp_row_err  <= 1'b0;
      end else if (row_rsp_fire) begin
        rsp_row_word <= rsp_row_word + 1'b1;
        rsp_row_err  <= rsp_row_err || orow_rsp_err;
      end
    end
  end

  // ROW BUFFER
  wire             row_rd_en;
  wire [ GA_W-1:0] row_rd_addr;
  wire [ROW_W-1:0] row_rd_data;
  wire             row_sel;

  ldm_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(ROW_W)
  ) u_row_buf (
      .clk    (clk),
      .wr_en  (row_rsp_fire),
      .wr_addr(row_wr_addr),
      .wr_data(orow_rsp_data[ROW_W-1:0]),
      .rd_en  (row_rd_en),
      .rd_addr(row_rd_addr),
      .rd_data(row_rd_data),
      .sel    (row_sel)
  );

  // STATE RESPONSES
  wire state_rsp_fire = ostate_rsp_valid && ostate_rsp_ready;
  wire state_rsp_end = state_rsp_fire && ostate_rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ostate_rsp_ready <= 1'b0;
    else ostate_rsp_ready <= 1'b1;
  end

  // SUM OF SQUARES AND PER-ROW PARAMETERS
  wire sq_valid;
  wire [ENT_W-1:0] sq_ent;
  wire [37:0] sq_sum;
  wire             launch = ent_valid[launch_ptr] && ent_grad_done[launch_ptr] &&
      !ent_launched[launch_ptr] &&
      (!cfg_adagrad || !ent_read[launch_ptr] || ent_state_done[launch_ptr]);
  wire [SPAN_W-1:0] launch_span = ent_span[launch_ptr];
  wire par_valid;
  wire [ENT_W-1:0] par_ent;
  wire [31:0] par_mult;
  wire [6:0] par_shift;
  wire [31:0] par_state;

  // LANE ISSUE
  // The next row is decided in the cycle that issues the last group of the
  // current one, so rows follow each other without a gap.
  reg wb_run;
  reg [SPAN_W-1:0] wb_span;
  reg [GC_W-1:0] wb_grp;
  reg [31:0] wb_mult;
  reg [6:0] wb_shift;
  reg [DQ_W-1:0] dq_used;  // data words issued to the lanes and not yet taken
  wire dq_taken;

  wire wb_issue = wb_run && (dq_used != DQ_FULL);
  wire wb_last = wb_grp == cfg_groups - 8'd1;
  wire              comp_ready = ent_valid[comp_ptr] && ent_param_done[comp_ptr] &&
      !ent_decided[comp_ptr] && (ent_row_done[comp_ptr] || !ent_read[comp_ptr]);
  wire decide = comp_ready && (!wb_run || (wb_issue && wb_last));
  wire decide_write = ent_read[comp_ptr] && !ent_rd_err[comp_ptr] && !halt;
  wire [SPAN_W-1:0] comp_span = ent_span[comp_ptr];

  assign grad_rd_en   = wb_issue;
  assign grad_rd_addr = span_base(wb_span, cfg_wide) + wb_grp[GA_W-1:0];
  assign row_rd_en    = wb_issue;
  assign row_rd_addr  = grad_rd_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_run   <= 1'b0;
      wb_span  <= {SPAN_W{1'b0}};
      wb_grp   <= {GC_W{1'b0}};
      wb_mult  <= 32'd0;
      wb_shift <= 7'd0;
      dq_used  <= {DQ_W{1'b0}};
    end else begin
      dq_used <= dq_used + {{(DQ_W - 1) {1'b0}}, wb_issue} - {{(DQ_W - 1) {1'b0}}, dq_taken};
      if (decide && decide_write) begin
        wb_run   <= 1'b1;
        wb_span  <= comp_span;
        wb_grp   <= {GC_W{1'b0}};
        wb_mult  <= span_mult[comp_span];
        wb_shift <= span_shift[comp_span];
      end else if (wb_issue) begin
        wb_grp <= wb_grp + 1'b1;
        if (wb_last) wb_run <= 1'b0;
      end
    end
  end

  // A span is released a cycle after its last read so that a new row never
  // writes a word in the cycle it is read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_release <= {NSPAN{1'b0}};
    end else begin
      for (k = 0; k < NSPAN; k = k + 1) begin
        span_release[k] <= (wb_issue && wb_last && (wb_span == k[SPAN_W-1:0])) ||
            (decide && !decide_write && (comp_span == k[SPAN_W-1:0]));
      end
    end
  end

  // LANE FEED
  // The buffers answer two cycles after the read, and the group's tags wait beside them.
  reg             feed1_valid;
  reg             feed2_valid;
  reg             feed1_last;
  reg             feed2_last;
  reg [LANES-1:0] feed1_mask;
  reg [LANES-1:0] feed2_mask;
  reg [     31:0] feed1_mult;
  reg [     31:0] feed2_mult;
  reg [      6:0] feed1_shift;
  reg [      6:0] feed2_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed1_valid <= 1'b0;
      feed2_valid <= 1'b0;
    end else begin
      feed1_valid <= wb_issue;
      feed2_valid <= feed1_valid;
    end
  end

  always @(posedge clk) begin
    if (wb_issue) begin
      feed1_last  <= wb_last;
      feed1_mask  <= wb_last ? cfg_last_mask : {LANES{1'b1}};
      feed1_mult  <= wb_mult;
      feed1_shift <= wb_shift;
    end
    if (feed1_valid) begin
      feed2_last  <= feed1_last;
      feed2_mask  <= feed1_mask;
      feed2_mult  <= feed1_mult;
      feed2_shift <= feed1_shift;
    end
  end

  // RANDOM BITS
  wire [LANES*16-1:0] random;

  ldm_opt_lfsr #(
      .LANES(LANES)
  ) u_lfsr (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (go),
      .seed     (job_desc[LDM_JD_SEED*32+:32]),
      .step_en  (feed2_valid),
      .step_mask(feed2_mask),
      .bits     (random)
  );

  // DATAPATH OF THE ELEMENT FORMAT
  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] lane_last;
  wire [ROW_W-1:0] lane_row;

  generate
    if (ELEM_FMT == LDM_FMT_INT16) begin : g_i16
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        ldm_opt_lane_i16 u_lane (
            .clk       (clk),
            .rst_n     (rst_n),
            .in_valid  (feed2_valid),
            .in_last   (feed2_last),
            .in_grad   (grad_rd_data[lane*32+:32]),
            .in_weight (row_rd_data[lane*16+:16]),
            .in_mult   (feed2_mult[15:0]),
            .in_shift  (feed2_shift),
            .in_random (random[lane*16+:16]),
            .out_valid (lane_valid[lane]),
            .out_last  (lane_last[lane]),
            .out_weight(lane_row[lane*16+:16])
        );
      end

      wire unused_mult = &{1'b0, feed2_mult[31:16]};

      ldm_opt_sumsq_i16 #(
          .LANES(LANES),
          .ENT_W(ENT_W)
      ) u_sumsq (
          .clk      (clk),
          .rst_n    (rst_n),
          .cfg_q    (cfg_q),
          .in_valid (take_group),
          .in_first (hd_first),
          .in_last  (hd_last),
          .in_ent   (grp_ent),
          .in_mask  (grp_mask),
          .in_grad  (hd_grad),
          .out_valid(sq_valid),
          .out_ent  (sq_ent),
          .out_sumsq(sq_sum)
      );

      ldm_opt_param_i16 #(
          .ENT_W(ENT_W)
      ) u_param (
          .clk        (clk),
          .rst_n      (rst_n),
          .cfg_adagrad(cfg_adagrad),
          .cfg_rd     (cfg_rd),
          .cfg_eps    (cfg_eps),
          .cfg_lr     (cfg_lr),
          .cfg_shift  (cfg_shift),
          .in_valid   (launch),
          .in_ent     (launch_ptr),
          .in_sumsq   (span_sumsq[launch_span]),
          .in_state   (span_old_state[launch_span]),
          .out_valid  (par_valid),
          .out_ent    (par_ent),
          .out_mult   (par_mult),
          .out_shift  (par_shift),
          .out_state  (par_state)
      );
    end else begin : g_bf16
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        ldm_opt_lane_bf16 u_lane (
            .clk       (clk),
            .rst_n     (rst_n),
            .in_valid  (feed2_valid),
            .in_last   (feed2_last),
            .in_grad   (grad_rd_data[lane*32+:32]),
            .in_weight (row_rd_data[lane*16+:16]),
            .in_mult   (feed2_mult),
            .out_valid (lane_valid[lane]),
            .out_last  (lane_last[lane]),
            .out_weight(lane_row[lane*16+:16])
        );
      end

      ldm_opt_sumsq_f32 #(
          .LANES(LANES),
          .ENT_W(ENT_W)
      ) u_sumsq (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (take_group),
          .in_first (hd_first),
          .in_last  (hd_last),
          .in_ent   (grp_ent),
          .in_mask  (grp_mask),
          .in_grad  (hd_grad),
          .out_valid(sq_valid),
          .out_ent  (sq_ent),
          .out_sumsq(sq_sum)
      );

      ldm_opt_param_f32 #(
          .ENT_W(ENT_W)
      ) u_param (
          .clk        (clk),
          .rst_n      (rst_n),
          .cfg_adagrad(cfg_adagrad),
          .cfg_dim    (cfg_dim),
          .cfg_eps    (cfg_eps),
          .cfg_lr     (job_tdesc[LDM_TD_LR*32+:32]),
          .in_valid   (launch),
          .in_ent     (launch_ptr),
          .in_sumsq   (span_sumsq[launch_span]),
          .in_state   (span_old_state[launch_span]),
          .out_valid  (par_valid),
          .out_ent    (par_ent),
          .out_mult   (par_mult),
          .out_shift  (par_shift),
          .out_state  (par_state)
      );
    end
  endgenerate

  wire             unused_lanes = &{1'b0, lane_valid[LANES-1:1], lane_last[LANES-1:1]};

  // WRITE-BACK
  wire             wb_req_room;
  wire             wb_dat_room;
  wire             wb_state_push;
  wire             wb_state_room;
  wire [ENT_W-1:0] row_ack_ent;
  wire [ENT_W-1:0] state_ack_ent;
  wire             wb_req_push = decide && decide_write;

  ldm_opt_wb #(
      .LANES(LANES),
      .BUS_W(BUS_W),
      .ENT_W(ENT_W),
      .NENT (NENT),
      .NREQ (NSPAN)
  ) u_wb (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_dim            (cfg_dim),
      .cfg_state          (cfg_state),
      .req_push           (wb_req_push),
      .req_addr           (ent_addr[comp_ptr]),
      .req_row            (ent_row[comp_ptr]),
      .req_more           (cfg_adagrad),
      .req_ent            (comp_ptr),
      .req_state          (span_new_state[comp_span]),
      .req_room           (wb_req_room),
      .dat_push           (lane_valid[0]),
      .dat_last           (lane_last[0]),
      .dat_row            (lane_row),
      .dat_room           (wb_dat_room),
      .dat_taken          (dq_taken),
      .orow_wreq_valid    (orow_wreq_valid),
      .orow_wreq_ready    (orow_wreq_ready),
      .orow_wreq_addr     (orow_wreq_addr),
      .orow_wreq_bytes    (orow_wreq_bytes),
      .orow_wreq_item     (orow_wreq_item),
      .orow_wreq_more     (orow_wreq_more),
      .orow_wreq_barrier  (orow_wreq_barrier),
      .orow_wdat_valid    (orow_wdat_valid),
      .orow_wdat_ready    (orow_wdat_ready),
      .orow_wdat_data     (orow_wdat_data),
      .orow_wdat_last     (orow_wdat_last),
      .orow_wack_valid    (orow_wack_valid),
      .ostate_wreq_valid  (ostate_wreq_valid),
      .ostate_wreq_ready  (ostate_wreq_ready),
      .ostate_wreq_addr   (ostate_wreq_addr),
      .ostate_wreq_bytes  (ostate_wreq_bytes),
      .ostate_wreq_item   (ostate_wreq_item),
      .ostate_wreq_more   (ostate_wreq_more),
      .ostate_wreq_barrier(ostate_wreq_barrier),
      .ostate_wdat_valid  (ostate_wdat_valid),
      .ostate_wdat_ready  (ostate_wdat_ready),
      .ostate_wdat_data   (ostate_wdat_data),
      .ostate_wdat_last   (ostate_wdat_last),
      .ostate_wack_valid  (ostate_wack_valid),
      .row_ack_ent        (row_ack_ent),
      .state_ack_ent      (state_ack_ent),
      .state_push         (wb_state_push),
      .state_room         (wb_state_room)
  );

  // SLOT FREE
  wire free_ready = ent_valid[free_ptr] && ent_decided[free_ptr] &&
      (!ent_write[free_ptr] ||
       (ent_row_acked[free_ptr] && (!cfg_adagrad || ent_state_acked[free_ptr])));
  wire free_ok = ent_write[free_ptr] && !ent_wr_err[free_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid <= 1'b0;
      sf_slot  <= 8'd0;
      sf_ok    <= 1'b0;
    end else begin
      sf_valid <= free_ready;
      if (free_ready) begin
        sf_slot <= ent_slot[free_ptr];
        sf_ok   <= free_ok;
      end
    end
  end

  // ENTRY AND SPAN STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid       <= {NENT{1'b0}};
      ent_read        <= {NENT{1'b0}};
      ent_grad_done   <= {NENT{1'b0}};
      ent_row_done    <= {NENT{1'b0}};
      ent_state_done  <= {NENT{1'b0}};
      ent_rd_err      <= {NENT{1'b0}};
      ent_launched    <= {NENT{1'b0}};
      ent_param_done  <= {NENT{1'b0}};
      ent_decided     <= {NENT{1'b0}};
      ent_write       <= {NENT{1'b0}};
      ent_row_acked   <= {NENT{1'b0}};
      ent_state_acked <= {NENT{1'b0}};
      ent_wr_err      <= {NENT{1'b0}};
      span_busy       <= {NSPAN{1'b0}};
      span_ptr        <= {SPAN_W{1'b0}};
      alloc_ptr       <= {ENT_W{1'b0}};
      launch_ptr      <= {ENT_W{1'b0}};
      comp_ptr        <= {ENT_W{1'b0}};
      free_ptr        <= {ENT_W{1'b0}};
      rsp_row_ptr     <= {ENT_W{1'b0}};
      rsp_state_ptr   <= {ENT_W{1'b0}};
    end else if (go) begin
      span_ptr      <= {SPAN_W{1'b0}};
      alloc_ptr     <= {ENT_W{1'b0}};
      launch_ptr    <= {ENT_W{1'b0}};
      comp_ptr      <= {ENT_W{1'b0}};
      free_ptr      <= {ENT_W{1'b0}};
      rsp_row_ptr   <= {ENT_W{1'b0}};
      rsp_state_ptr <= {ENT_W{1'b0}};
    end else begin
      span_busy <= span_busy & ~span_release;
      if (alloc) begin
        ent_valid[alloc_ptr]       <= 1'b1;
        ent_read[alloc_ptr]        <= !halt;
        ent_grad_done[alloc_ptr]   <= 1'b0;
        ent_row_done[alloc_ptr]    <= 1'b0;
        ent_state_done[alloc_ptr]  <= 1'b0;
        ent_rd_err[alloc_ptr]      <= 1'b0;
        ent_launched[alloc_ptr]    <= 1'b0;
        ent_param_done[alloc_ptr]  <= 1'b0;
        ent_decided[alloc_ptr]     <= 1'b0;
        ent_write[alloc_ptr]       <= 1'b0;
        ent_row_acked[alloc_ptr]   <= 1'b0;
        ent_state_acked[alloc_ptr] <= 1'b0;
        ent_wr_err[alloc_ptr]      <= 1'b0;
        span_busy[span_ptr]        <= 1'b1;
        alloc_ptr                  <= alloc_ptr + ENT_ONE;
        span_ptr                   <= (span_ptr + SPAN_ONE) & cfg_span_mask;
      end
      if (sq_valid) ent_grad_done[sq_ent] <= 1'b1;
      if (row_rsp_end) begin
        ent_row_done[rsp_row_ptr] <= 1'b1;
        if (row_rsp_bad) ent_rd_err[rsp_row_ptr] <= 1'b1;
        rsp_row_ptr <= rsp_row_ptr + ENT_ONE;
      end
      if (state_rsp_end) begin
        ent_state_done[rsp_state_ptr] <= 1'b1;
        if (ostate_rsp_err) ent_rd_err[rsp_state_ptr] <= 1'b1;
        rsp_state_ptr <= rsp_state_ptr + ENT_ONE;
      end
      if (launch) begin
        ent_launched[launch_ptr] <= 1'b1;
        launch_ptr               <= launch_ptr + ENT_ONE;
      end
      if (par_valid) ent_param_done[par_ent] <= 1'b1;
      if (decide) begin
        ent_decided[comp_ptr] <= 1'b1;
        ent_write[comp_ptr]   <= decide_write;
        comp_ptr              <= comp_ptr + ENT_ONE;
      end
      if (orow_wack_valid) begin
        ent_row_acked[row_ack_ent] <= 1'b1;
        if (orow_wack_err) ent_wr_err[row_ack_ent] <= 1'b1;
      end
      if (ostate_wack_valid) begin
        ent_state_acked[state_ack_ent] <= 1'b1;
        if (ostate_wack_err) ent_wr_err[state_ack_ent] <= 1'b1;
      end
      if (free_ready) begin
        ent_valid[free_ptr] <= 1'b0;
        free_ptr            <= free_ptr + ENT_ONE;
      end
    end
  end

  // Entry and span payloads are data and need no reset.
  always @(posedge clk) begin
    if (alloc) begin
      ent_row[alloc_ptr]  <= hd_row;
      ent_slot[alloc_ptr] <= hd_slot;
      ent_span[alloc_ptr] <= span_ptr;
    end
    if (addr2_valid) ent_addr[addr2_ent] <= row_addr;
    if (sq_valid) span_sumsq[ent_span[sq_ent]] <= sq_sum;
    if (state_rsp_end) span_old_state[ent_span[rsp_state_ptr]] <= ostate_rsp_data[31:0];
    if (par_valid) begin
      span_mult[ent_span[par_ent]]      <= par_mult;
      span_shift[ent_span[par_ent]]     <= par_shift;
      span_new_state[ent_span[par_ent]] <= par_state;
    end
  end

  // FAILURE CAPTURE
  // The first bus error of the job is reported with its row and request address.
  reg err_now;
  reg [7:0] err_code;
  reg [23:0] err_item;
  reg [31:0] err_addr;
  reg [3:0] err_client;

  // State error address
  // A read error of the state row outranks a write ack error, so its row is
  // chosen first. The upper address bits are picked by the carry of the 16-bit
  // row sum to keep the adder off the end of the ack FIFO read.
  wire state_rsp_bad = state_rsp_end && ostate_rsp_err;
  wire [15:0] err_state_row = state_rsp_bad ? ent_row[rsp_state_ptr] : ent_row[state_ack_ent];
  wire [16:0] err_state_sum = {1'b0, cfg_state[17:2]} + {1'b0, err_state_row};
  wire [13:0] cfg_state_next = cfg_state[31:18] + 14'd1;
  wire [31:0] err_state_addr = {
    err_state_sum[16] ? cfg_state_next : cfg_state[31:18], err_state_sum[15:0], cfg_state[1:0]
  };

  always @* begin
    err_now    = 1'b0;
    err_code   = LDM_ST_READ_ERROR;
    err_item   = 24'd0;
    err_addr   = 32'd0;
    err_client = 4'd0;
    if (ostate_wack_valid && ostate_wack_err) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_WRITE_ERROR;
      err_item   = {8'd0, ent_row[state_ack_ent]};
      err_addr   = err_state_addr;
      err_client = LDM_WC_OSTATE[3:0];
    end
    if (orow_wack_valid && orow_wack_err) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_WRITE_ERROR;
      err_item   = {8'd0, ent_row[row_ack_ent]};
      err_addr   = ent_addr[row_ack_ent];
      err_client = LDM_WC_OROW[3:0];
    end
    if (state_rsp_bad) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_READ_ERROR;
      err_item   = {8'd0, ent_row[rsp_state_ptr]};
      err_addr   = err_state_addr;
      err_client = LDM_RC_OSTATE[3:0];
    end
    if (row_rsp_bad) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_READ_ERROR;
      err_item   = {8'd0, ent_row[rsp_row_ptr]};
      err_addr   = ent_addr[rsp_row_ptr];
      err_client = LDM_RC_OROW[3:0];
    end
  end

  // JOB STATE AND REPORT
  wire finished = active && end_seen && (ent_valid == {NENT{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      fail_q     <= 1'b0;
      stopped_q  <= 1'b0;
      opt_done   <= 1'b0;
      opt_fail   <= 1'b0;
      opt_code   <= LDM_ST_OK;
      opt_item   <= 24'd0;
      opt_addr   <= 32'd0;
      opt_client <= 4'd0;
      opt_count  <= 16'd0;
    end else if (go) begin
      active     <= 1'b1;
      fail_q     <= 1'b0;
      stopped_q  <= 1'b0;
      opt_done   <= 1'b0;
      opt_fail   <= 1'b0;
      opt_code   <= LDM_ST_OK;
      opt_item   <= 24'd0;
      opt_addr   <= 32'd0;
      opt_client <= 4'd0;
      opt_count  <= 16'd0;
    end else begin
      opt_done <= finished;
      if (finished) active <= 1'b0;
      if (active && job_stop) stopped_q <= 1'b1;
      if (free_ready && free_ok) opt_count <= opt_count + 16'd1;
      if (err_now && !fail_q) begin
        fail_q     <= 1'b1;
        opt_fail   <= 1'b1;
        opt_code   <= err_code;
        opt_item   <= err_item;
        opt_addr   <= err_addr;
        opt_client <= err_client;
      end
    end
  end

  // POWER
  assign opt_busy    = active || opt_done || sf_valid || in_valid;
  assign opt_ram_sel = grad_sel || row_sel;

  wire unused_ready = &{
    1'b0, row_rq_ready, state_rq_ready, wb_req_room, wb_dat_room, wb_state_push, wb_state_room
  };

  generate
    if (BUS_W > 32) begin : g_state_pad
      wire unused_state_bits = &{1'b0, ostate_rsp_data[BUS_W-1:32]};
    end
  endgenerate

endmodule
