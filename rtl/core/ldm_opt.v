// Optimizer: reads each read-out row and its state, applies SGD or Adagrad and writes both back.
module ldm_opt #(
    parameter integer ELEM_FMT  = 0,
    parameter integer LANES     = 2,
    parameter integer BUS_W     = 32,
    parameter integer BUF_WORDS = 512  // elements of the gradient and row-value buffers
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
    /* verilator lint_on UNUSEDSIGNAL */
    // In BACKWARD an abort takes effect upstream at bag boundaries, and
    // read-outs already issued complete. In UPDATE it starts no further row.
    input wire         job_abort,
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
    output wire       sf_valid,
    output wire [7:0] sf_slot,
    output wire       sf_ok,

    // TABLE ROWS, READ CLIENT 4
    output wire             orow_req_valid,
    input  wire             orow_req_ready,
    output wire [     31:0] orow_req_addr,
    output wire [      8:0] orow_req_bytes,
    input  wire             orow_rsp_valid,
    output wire             orow_rsp_ready,
    input  wire [BUS_W-1:0] orow_rsp_data,
    input  wire             orow_rsp_last,
    input  wire             orow_rsp_err,

    // STATE WORDS, READ CLIENT 5
    output wire             ostate_req_valid,
    input  wire             ostate_req_ready,
    output wire [     31:0] ostate_req_addr,
    output wire [      8:0] ostate_req_bytes,
    input  wire             ostate_rsp_valid,
    output wire             ostate_rsp_ready,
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
    input  wire             orow_wack_drop,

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
    input  wire             ostate_wack_drop,

    // WRITE ENGINE CAPTURE
    input wire        wr_err_valid,
    input wire [27:0] wr_err_tag,

    // REPORT
    output wire        opt_done,
    output wire        opt_fail,
    output wire [ 7:0] opt_code,
    output wire [23:0] opt_item,
    output wire [31:0] opt_addr,
    output wire [ 3:0] opt_client,
    output wire        opt_busy,
    output wire        opt_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"
  `include "ldm_fp32.vh"

  // SIZES
  // LB answers rows in two beats at dim 8 on separate read and write channels,
  // so it holds more rows and cuts the buffers finer than LQ, whose single bus
  // bounds UPDATE at eight data phases a row.
  localparam integer GRP_W = LANES * 32;  // gradient group
  localparam integer ROW_W = LANES * 16;  // row elements of a group, one bus word
  localparam integer LANE_LOG = $clog2(LANES);
  localparam integer BUF_DEPTH = BUF_WORDS / LANES;  // groups of a buffer
  localparam integer GA_W = $clog2(BUF_DEPTH);
  localparam integer NENT = (ELEM_FMT == LDM_FMT_INT16) ? 16 : 32;  // rows from read-out to slot free
  localparam integer ENT_W = $clog2(NENT);
  localparam integer NSPAN = (ELEM_FMT == LDM_FMT_INT16) ? 8 : 32;  // spans of the narrowest rows
  localparam integer SPAN_W = $clog2(NSPAN);
  localparam integer BUF_LOG = $clog2(BUF_WORDS);
  localparam integer SPAN_MIN_LOG = BUF_LOG - SPAN_W;  // elements of the smallest span
  localparam integer GC_W = 8;
  localparam integer IN_W = 3 + 16 + 8 + GRP_W;
  localparam integer DQ_DEPTH = 16;
  localparam integer DQ_W = $clog2(DQ_DEPTH + 1);
  localparam [DQ_W-1:0] DQ_FULL = DQ_DEPTH[DQ_W-1:0];
  localparam integer WINDOW = 8;  // rows written back at a time with no held row
  localparam integer NHELD = 8;
  localparam integer HELD_W = $clog2(NHELD);
  localparam integer LANE_LAT = (ELEM_FMT == LDM_FMT_INT16) ? 5 : LDM_OPT_LANE_BF16_LAT;
  localparam integer LEAD = LANE_LAT - 2;  // from a row's first group issue to its start

  genvar lane;
  integer k;

  // JOB CONFIGURATION
  wire go = job_go && ((job_op == LDM_OP_BACKWARD) || (job_op == LDM_OP_UPDATE));
  wire [7:0] desc_dim = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
  wire [LDM_TD_OPT_W-1:0] desc_opt = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_OPT_LSB+:LDM_TD_OPT_W];
  wire [7:0] desc_groups = (desc_dim + LANES[7:0] - 8'd1) >> LANE_LOG;
  wire [8:0] last_group_start = {1'b0, desc_groups - 8'd1} << LANE_LOG;

  // Span size
  // A span holds the dimension rounded up to a power of two, and never less
  // than the buffer over NSPAN, so the span count is a power of two as well.
  function automatic [3:0] ceil_log2;
    input [7:0] value;
    integer bit_index;
    begin
      ceil_log2 = 4'd0;
      for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
        if ((ceil_log2 == 4'd0) && (((value - 8'd1) >> bit_index) != 8'd0))
          ceil_log2 = bit_index[3:0] + 4'd1;
      end
    end
  endfunction

  wire [3:0] dim_log = ceil_log2(desc_dim);
  wire [3:0] span_log = (dim_log > SPAN_MIN_LOG[3:0]) ? dim_log : SPAN_MIN_LOG[3:0];
  wire [3:0] span_group_log = span_log - LANE_LOG[3:0];
  wire [SPAN_W-1:0] span_mask = {SPAN_W{1'b1}} >> (span_log - SPAN_MIN_LOG[3:0]);

  wire active;
  reg [31:0] cfg_base;
  reg [15:0] cfg_stride;
  reg [31:0] cfg_state;
  reg [7:0] cfg_dim;
  reg [7:0] cfg_groups;
  reg cfg_adagrad;
  reg [3:0] cfg_span_log;  // groups of a span, log2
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
      cfg_span_log  <= 4'd0;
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
      cfg_span_log  <= span_group_log;
      cfg_lr        <= job_tdesc[LDM_TD_LR*32+:16];
      cfg_eps       <= job_tdesc[LDM_TD_EPS*32+:32];
      cfg_shift     <= job_tdesc[LDM_TD_OPTCFG*32+:6];
      cfg_q         <= job_tdesc[LDM_TD_OPTCFG*32+8+:5];
      cfg_last_mask <= last_mask;
      cfg_span_mask <= span_mask;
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
    input [3:0] shift;
    begin
      span_base = {{(GA_W - SPAN_W) {1'b0}}, span} << shift;
    end
  endfunction

  // ENTRY TABLE
  wire              halt;
  wire              wb_halt;
  wire              row_stop;
  wire              can_alloc;
  wire [ ENT_W-1:0] alloc_ptr;
  wire [SPAN_W-1:0] span_ptr;
  wire [  NENT-1:0] ent_valid;
  wire [SPAN_W-1:0] rsp_row_span;
  wire              launch;
  wire [ ENT_W-1:0] launch_ptr;
  wire [      37:0] launch_sumsq;
  wire [      31:0] launch_state;
  wire              comp_ready;
  wire [ ENT_W-1:0] comp_ptr;
  wire              comp_read;
  wire              comp_rd_err;
  wire              comp_row_err;
  wire [SPAN_W-1:0] comp_span;
  wire [      15:0] comp_row;
  wire [      31:0] comp_addr;
  wire [      31:0] comp_mult;
  wire [       6:0] comp_shift;
  wire [      31:0] comp_state;
  wire              free_cut;
  wire              comp_held;
  wire              comp_held_state;
  wire [HELD_W-1:0] comp_held_index;

  // READ-OUT INPUT
  reg               end_seen;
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

  assign in_pop = active && in_valid && (hd_end || !hd_first || can_alloc);
  wire              take_group = in_pop && !hd_end;
  wire              alloc = take_group && hd_first;

  // HELD ROWS
  // A read-out of a held row is neither read nor written, and it cuts the
  // write-backs as a failed read does.
  wire              held_hit;
  wire              held_state;
  wire [HELD_W-1:0] held_index;
  wire              held_clear;
  wire [HELD_W-1:0] held_clear_index;
  wire [  HELD_W:0] held_count;
  wire              fail_valid;
  wire [       7:0] fail_slot;
  wire [      15:0] fail_row;
  wire              fail_row_err;
  wire              entries_left = end_seen && (ent_valid == {NENT{1'b0}});

  ldm_opt_held #(
      .NHELD (NHELD),
      .HELD_W(HELD_W)
  ) u_held (
      .clk         (clk),
      .rst_n       (rst_n),
      .look_slot   (hd_slot),
      .look_row    (hd_row),
      .look_hit    (held_hit),
      .look_index  (held_index),
      .look_state  (held_state),
      .clear_valid (held_clear),
      .clear_index (held_clear_index),
      .fail_valid  (fail_valid),
      .fail_slot   (fail_slot),
      .fail_row    (fail_row),
      .fail_row_err(fail_row_err),
      .wr_err_valid(wr_err_valid),
      .wr_err_tag  (wr_err_tag),
      .held_count  (held_count)
  );

  // GRADIENT INGEST
  reg  [ ENT_W-1:0] ing_ent;
  reg  [SPAN_W-1:0] ing_span;
  reg  [  GC_W-1:0] ing_grp;

  wire [ ENT_W-1:0] grp_ent = hd_first ? alloc_ptr : ing_ent;
  wire [SPAN_W-1:0] grp_span = hd_first ? span_ptr : ing_span;
  wire [  GC_W-1:0] grp_index = hd_first ? {GC_W{1'b0}} : ing_grp;
  wire [  GA_W-1:0] grad_wr_addr = span_base(grp_span, cfg_span_log) + grp_index[GA_W-1:0];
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

  // ROW AND STATE READS
  wire             addr_valid;
  wire [ENT_W-1:0] addr_ent;
  wire [     31:0] addr_row;
  wire             row_rsp_end;
  wire             row_rsp_bad;
  wire             state_rsp_end;
  wire             row_rd_en;
  wire [ GA_W-1:0] row_rd_addr;
  wire [ROW_W-1:0] row_rd_data;
  wire             row_sel;

  ldm_opt_fetch #(
      .LANES    (LANES),
      .BUS_W    (BUS_W),
      .ENT_W    (ENT_W),
      .NSPAN    (NSPAN),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_base        (cfg_base),
      .cfg_stride      (cfg_stride),
      .cfg_state       (cfg_state),
      .cfg_dim         (cfg_dim),
      .cfg_adagrad     (cfg_adagrad),
      .alloc           (alloc),
      .alloc_read      (!halt && !held_hit),
      .alloc_ent       (alloc_ptr),
      .alloc_row       (hd_row),
      .addr_valid      (addr_valid),
      .addr_ent        (addr_ent),
      .addr_row        (addr_row),
      .orow_req_valid  (orow_req_valid),
      .orow_req_ready  (orow_req_ready),
      .orow_req_addr   (orow_req_addr),
      .orow_req_bytes  (orow_req_bytes),
      .orow_rsp_valid  (orow_rsp_valid),
      .orow_rsp_ready  (orow_rsp_ready),
      .orow_rsp_data   (orow_rsp_data),
      .orow_rsp_last   (orow_rsp_last),
      .orow_rsp_err    (orow_rsp_err),
      .ostate_req_valid(ostate_req_valid),
      .ostate_req_ready(ostate_req_ready),
      .ostate_req_addr (ostate_req_addr),
      .ostate_req_bytes(ostate_req_bytes),
      .ostate_rsp_valid(ostate_rsp_valid),
      .ostate_rsp_ready(ostate_rsp_ready),
      .ostate_rsp_last (ostate_rsp_last),
      .row_wr_base     (span_base(rsp_row_span, cfg_span_log)),
      .row_rsp_end     (row_rsp_end),
      .row_rsp_bad     (row_rsp_bad),
      .state_rsp_end   (state_rsp_end),
      .row_rd_en       (row_rd_en),
      .row_rd_addr     (row_rd_addr),
      .row_rd_data     (row_rd_data),
      .row_sel         (row_sel)
  );

  // SUM OF SQUARES AND PER-ROW PARAMETERS
  wire sq_valid;
  wire [ENT_W-1:0] sq_ent;
  wire [37:0] sq_sum;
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
  wire decide = comp_ready && (!wb_run || (wb_issue && wb_last));
  wire decide_write = comp_read && !comp_rd_err && !wb_halt;

  assign grad_rd_en   = wb_issue;
  assign grad_rd_addr = span_base(wb_span, cfg_span_log) + wb_grp[GA_W-1:0];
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
        wb_mult  <= comp_mult;
        wb_shift <= comp_shift;
      end else if (wb_issue) begin
        wb_grp <= wb_grp + 1'b1;
        if (wb_last) wb_run <= 1'b0;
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

  // ROW START TIMING
  // A row's first data word reaches the write-back queue LANE_LAT + 2 cycles
  // after its first group issues, because the lanes never stall. The row may
  // start four cycles before that, which covers the request handshake and the
  // write engine's selection, so the engine takes the word as it arrives. A
  // row started at its decision would hold its place in the window through
  // the lanes' latency, and the window would then bound the rate.
  reg  [LEAD-1:0] row_due;
  wire            row_soon = row_due[LEAD-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_due <= {LEAD{1'b0}};
    else row_due <= {row_due[LEAD-2:0], wb_issue && (wb_grp == {GC_W{1'b0}})};
  end

  // DATAPATH OF THE ELEMENT FORMAT
  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] lane_last;
  wire [ROW_W-1:0] lane_row;

  generate
    if (ELEM_FMT == LDM_FMT_INT16) begin : g_i16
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
          .in_sumsq   (launch_sumsq),
          .in_state   (launch_state),
          .out_valid  (par_valid),
          .out_ent    (par_ent),
          .out_mult   (par_mult),
          .out_shift  (par_shift),
          .out_state  (par_state)
      );
    end else begin : g_bf16
      // LB rounds to nearest even and scales by the multiplier alone
      wire unused_i16_cfg = &{1'b0, cfg_lr, cfg_shift, cfg_q, cfg_rd, feed2_shift, feed2_mask};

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
          .in_sumsq   (launch_sumsq),
          .in_state   (launch_state),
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
  wire             drop_ack_valid;
  wire [ENT_W-1:0] drop_ack_ent;
  wire             wb_req_push = decide && decide_write;

  ldm_opt_wb #(
      .LANES (LANES),
      .BUS_W (BUS_W),
      .ENT_W (ENT_W),
      .NENT  (NENT),
      .NREQ  (NSPAN),
      .WINDOW(WINDOW),
      .HELD_W(HELD_W)
  ) u_wb (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_dim            (cfg_dim),
      .cfg_state          (cfg_state),
      .cfg_adagrad        (cfg_adagrad),
      .stop               (row_stop),
      .held_count         (held_count),
      .row_due            (row_soon),
      .req_push           (wb_req_push),
      .req_addr           (comp_addr),
      .req_row            (comp_row),
      .req_more           (cfg_adagrad),
      .req_ent            (comp_ptr),
      .req_state          (comp_state),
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
      .drop_ack_valid     (drop_ack_valid),
      .drop_ack_ent       (drop_ack_ent),
      .state_push         (wb_state_push),
      .state_room         (wb_state_room)
  );

  // ENTRIES AND SPANS
  ldm_opt_entries #(
      .NENT  (NENT),
      .ENT_W (ENT_W),
      .NSPAN (NSPAN),
      .SPAN_W(SPAN_W),
      .HELD_W(HELD_W)
  ) u_entries (
      .clk             (clk),
      .rst_n           (rst_n),
      .go              (go),
      .halt            (halt),
      .cfg_adagrad     (cfg_adagrad),
      .cfg_span_mask   (cfg_span_mask),
      .alloc           (alloc),
      .grad_end        (take_group && hd_last),
      .grad_ent        (grp_ent),
      .hd_row          (hd_row),
      .hd_slot         (hd_slot),
      .alloc_held      (held_hit),
      .alloc_held_state(held_state),
      .alloc_held_index(held_index),
      .can_alloc       (can_alloc),
      .alloc_ptr       (alloc_ptr),
      .span_ptr        (span_ptr),
      .ent_valid       (ent_valid),
      .sq_valid        (sq_valid),
      .sq_ent          (sq_ent),
      .sq_sum          (sq_sum),
      .addr_valid      (addr_valid),
      .addr_ent        (addr_ent),
      .addr_row        (addr_row),
      .row_rsp_end     (row_rsp_end),
      .row_rsp_bad     (row_rsp_bad),
      .state_rsp_end   (state_rsp_end),
      .state_rsp_err   (ostate_rsp_err),
      .state_rsp_word  (ostate_rsp_data[31:0]),
      .rsp_row_span    (rsp_row_span),
      .launch          (launch),
      .launch_ptr      (launch_ptr),
      .launch_sumsq    (launch_sumsq),
      .launch_state    (launch_state),
      .par_valid       (par_valid),
      .par_ent         (par_ent),
      .par_mult        (par_mult),
      .par_shift       (par_shift),
      .par_state       (par_state),
      .decide          (decide),
      .decide_write    (decide_write),
      .comp_ready      (comp_ready),
      .comp_ptr        (comp_ptr),
      .comp_read       (comp_read),
      .comp_rd_err     (comp_rd_err),
      .comp_row_err    (comp_row_err),
      .comp_held       (comp_held),
      .comp_held_state (comp_held_state),
      .comp_held_index (comp_held_index),
      .comp_span       (comp_span),
      .comp_row        (comp_row),
      .comp_addr       (comp_addr),
      .comp_mult       (comp_mult),
      .comp_shift      (comp_shift),
      .comp_state      (comp_state),
      .wb_issue        (wb_issue),
      .wb_last         (wb_last),
      .wb_span         (wb_span),
      .row_ack_valid   (orow_wack_valid),
      .row_ack_err     (orow_wack_err),
      .row_ack_drop    (orow_wack_drop),
      .row_ack_ent     (row_ack_ent),
      .state_ack_valid (ostate_wack_valid),
      .state_ack_err   (ostate_wack_err),
      .state_ack_drop  (ostate_wack_drop),
      .state_ack_ent   (state_ack_ent),
      .drop_ack_valid  (drop_ack_valid),
      .drop_ack_ent    (drop_ack_ent),
      .fail_valid      (fail_valid),
      .fail_slot       (fail_slot),
      .fail_row        (fail_row),
      .fail_row_err    (fail_row_err),
      .free_cut        (free_cut),
      .sf_valid        (sf_valid),
      .sf_slot         (sf_slot),
      .sf_ok           (sf_ok)
  );

  // JOB STATE AND REPORT
  ldm_opt_report #(
      .HELD_W(HELD_W)
  ) u_report (
      .clk             (clk),
      .rst_n           (rst_n),
      .go              (go),
      .go_update       (job_op == LDM_OP_UPDATE),
      .job_stop        (job_stop),
      .job_abort       (job_abort),
      .cfg_state       (cfg_state),
      .finish          (entries_left),
      .free_cut        (free_cut),
      .read_cut        (decide && ((comp_read && comp_rd_err) || comp_held)),
      .cut_row_err     (comp_row_err),
      .cut_held        (comp_held),
      .cut_held_state  (comp_held_state),
      .cut_held_index  (comp_held_index),
      .held_reach      (alloc && held_hit),
      .held_clear      (held_clear),
      .held_clear_index(held_clear_index),
      .cut_row         (comp_row),
      .cut_addr        (comp_addr),
      .active          (active),
      .halt            (halt),
      .wb_halt         (wb_halt),
      .row_stop        (row_stop),
      .row_rsp_bad     (row_rsp_bad),
      .state_rsp_bad   (state_rsp_end && ostate_rsp_err),
      .row_ack_valid   (orow_wack_valid),
      .row_ack_err     (orow_wack_err),
      .row_ack_drop    (orow_wack_drop),
      .state_ack_valid (ostate_wack_valid),
      .state_ack_err   (ostate_wack_err),
      .state_ack_drop  (ostate_wack_drop),
      .opt_done        (opt_done),
      .opt_fail        (opt_fail),
      .opt_code        (opt_code),
      .opt_item        (opt_item),
      .opt_addr        (opt_addr),
      .opt_client      (opt_client)
  );

  // POWER
  assign opt_busy    = active || opt_done || sf_valid || in_valid;
  assign opt_ram_sel = grad_sel || row_sel;

  wire unused_ready = &{1'b0, wb_req_room, wb_dat_room, wb_state_push, wb_state_room};

  generate
    if (BUS_W > 32) begin : g_state_pad
      wire unused_state_bits = &{1'b0, ostate_rsp_data[BUS_W-1:32]};
    end
  endgenerate

endmodule
