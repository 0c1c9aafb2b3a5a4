// Pooling lanes: pair row words with lookups, accumulate bags and write them out.
module ldm_pool #(
    parameter integer ELEM_FMT = 0,
    parameter integer LANES    = 2,
    parameter integer BUS_W    = 32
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
    input wire         job_stop,
    input wire         job_abort,
    input wire         job_failed,

    // LOOKUP STREAM
    input  wire        lk_valid,
    output wire        lk_ready,
    input  wire [15:0] lk_weight,
    input  wire [ 5:0] lk_count,
    input  wire        lk_first,
    input  wire        lk_last,
    input  wire        lk_empty,
    input  wire        lk_end,
    input  wire [15:0] lk_bag,
    input  wire [23:0] lk_pos,
    input  wire [31:0] lk_addr,

    // ROW RESPONSES
    input  wire             row_rsp_valid,
    output wire             row_rsp_ready,
    input  wire [BUS_W-1:0] row_rsp_data,
    input  wire             row_rsp_last,
    input  wire             row_rsp_err,

    // POOLED VECTOR WRITE CLIENT
    output wire             out_req_valid,
    input  wire             out_req_ready,
    output wire [     31:0] out_req_addr,
    output wire [      8:0] out_req_bytes,
    output wire [     23:0] out_req_item,
    output wire             out_req_more,
    output wire             out_req_barrier,
    output wire             out_dat_valid,
    input  wire             out_dat_ready,
    output wire [BUS_W-1:0] out_dat_data,
    output wire             out_dat_last,
    input  wire             out_ack_valid,
    input  wire             out_ack_err,

    // POOLED-VECTOR STREAM (LB)
    output wire                vec_valid,
    input  wire                vec_ready,
    output wire [LANES*32-1:0] vec_data,
    output wire                vec_last,
    output wire [        15:0] vec_bag,
    output wire [         7:0] vec_dim,
    output wire                vec_cut,    // a failed job ended, complete any open packet
    input  wire                vec_busy,   // the port holds beats

    // REPORT
    output reg         pool_done,
    output reg         pool_fail,
    output reg  [ 7:0] pool_code,
    output reg  [23:0] pool_item,
    output reg  [31:0] pool_addr,
    output reg  [15:0] pool_count,
    output wire        pool_busy,
    output wire        pool_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"
  `include "ldm_fp32.vh"

  localparam integer DEPTH = LDM_MAX_DIM / LANES;  // elements of one bag per lane
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer WORD_W = 7;  // row word index
  localparam integer LK_DEPTH = 4;
  localparam integer LK_W = 98;
  localparam integer REC_DEPTH = 2;
  localparam integer REC_W = 24;  // empty, buf, count, bag
  localparam BF16 = (ELEM_FMT == LDM_FMT_BF16);

  // A bag's record follows its last element until the lane has written it.
  localparam integer LANE_LAT = BF16 ? LDM_POOL_BF16_LAT : 3;
  localparam integer CLOSE_LAT = LANE_LAT + 1;

  // The binary32 adder takes three cycles, so a row of two words is followed
  // by an idle cycle before the same lane address comes back.
  localparam integer GAP_ELEMS = BF16 ? 2 * LANES : 0;
  localparam [7:0] GAP_DIM = GAP_ELEMS[7:0];

  // JOB CONFIGURATION
  wire        go = job_go && (job_op == LDM_OP_GATHER);
  wire [ 1:0] desc_pool = job_desc[LDM_JD_CTRL*32+LDM_CTRL_POOL_LSB+:LDM_CTRL_POOL_W];
  reg         active;
  reg         stop_q;
  reg         end_seen;
  reg         cfg_weighted;
  reg         cfg_mean;
  reg  [ 7:0] cfg_dim;
  reg  [31:0] cfg_pooled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_weighted <= 1'b0;
      cfg_mean     <= 1'b0;
      cfg_dim      <= 8'd0;
      cfg_pooled   <= 32'd0;
    end else if (go) begin
      cfg_weighted <= desc_pool == LDM_POOL_WEIGHTED;
      cfg_mean     <= desc_pool == LDM_POOL_MEAN;
      cfg_dim      <= job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
      cfg_pooled   <= job_desc[LDM_JD_POOLED*32+:32];
    end
  end

  // After a failure or a stop, row words and lookups are taken and dropped
  // until the end entry, so nothing is left in the read engine.
  wire                       halt = pool_fail || stop_q;

  // LOOKUP QUEUE
  wire [           LK_W-1:0] lk_head;
  wire                       lk_q_empty;
  wire                       lk_q_full;
  wire                       lk_q_pop;

  // Queue levels read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ $clog2(LK_DEPTH):0] lk_q_count;
  wire                       rec_full;
  wire [$clog2(REC_DEPTH):0] rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ldm_idx_fifo #(
      .WIDTH(LK_W),
      .DEPTH(LK_DEPTH)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .clear(go),
      .push_count(lk_valid && lk_ready),
      .push_data({
        lk_weight, lk_count, lk_first, lk_last, lk_empty, lk_end, lk_bag, lk_pos, lk_addr
      }),
      .pop(lk_q_pop),
      .head(lk_head),
      .count(lk_q_count),
      .empty(lk_q_empty),
      .full(lk_q_full)
  );

  assign lk_ready = active && !lk_q_full;

  wire [      15:0] head_weight = lk_head[97:82];
  wire [       5:0] head_count = lk_head[81:76];
  wire              head_first = lk_head[75];
  wire              head_last = lk_head[74];
  wire              head_empty = lk_head[73];
  wire              head_end = lk_head[72];
  wire [      15:0] head_bag = lk_head[71:56];
  wire [      23:0] head_pos = lk_head[55:32];
  wire [      31:0] head_addr = lk_head[31:0];

  // INTAKE
  reg  [       1:0] buf_busy;
  wire [       1:0] buf_free;
  reg               in_buf;  // buffer of the bag at the queue head
  reg               in_open;  // that bag holds its buffer
  reg  [WORD_W-1:0] in_word;
  wire              head_row = !lk_q_empty && !head_empty && !head_end;
  wire              buf_ok = halt || in_open || !buf_busy[in_buf];
  reg               row_gap;

  assign row_rsp_ready = active && head_row && buf_ok && !row_gap;

  wire row_take = row_rsp_valid && row_rsp_ready;
  wire row_keep = row_take && !halt && !row_rsp_err;
  wire row_bad = row_take && !halt && row_rsp_err;
  wire empty_take = !lk_q_empty && head_empty && buf_ok;
  wire empty_keep = empty_take && !halt;
  wire end_take = !lk_q_empty && head_end;
  wire bag_close = (row_keep && row_rsp_last && head_last) || empty_keep;

  assign lk_q_pop = (row_take && row_rsp_last) || empty_take || end_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy <= 2'b00;
      in_buf   <= 1'b0;
      in_open  <= 1'b0;
      in_word  <= {WORD_W{1'b0}};
      end_seen <= 1'b0;
    end else if (go) begin
      buf_busy <= 2'b00;
      in_buf   <= 1'b0;
      in_open  <= 1'b0;
      in_word  <= {WORD_W{1'b0}};
      end_seen <= 1'b0;
    end else begin
      buf_busy <= (buf_busy & ~buf_free) | ((row_keep || empty_keep) ? (2'b01 << in_buf) : 2'b00);
      if (row_take) in_word <= row_rsp_last ? {WORD_W{1'b0}} : in_word + 1'b1;
      if (row_keep) in_open <= !(row_rsp_last && head_last);
      if (bag_close) in_buf <= !in_buf;
      if (end_take) end_seen <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_gap <= 1'b0;
    else row_gap <= BF16 && row_take && row_rsp_last && (cfg_dim <= GAP_DIM);
  end

  // STAGE 0, LANE OPERANDS
  reg               el_valid_s0;
  reg  [ LANES-1:0] el_en_s0;
  reg  [ BUS_W-1:0] el_x_s0;
  reg  [      15:0] el_weight_s0;
  reg  [ADDR_W-1:0] el_addr_s0;
  reg               el_buf_s0;
  reg               el_first_s0;

  wire [ LANES-1:0] lane_live;
  wire [      15:0] word_elem = {{(16 - WORD_W) {1'b0}}, in_word} * LANES[15:0];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_live
      assign lane_live[lane] = (word_elem + lane) < {8'd0, cfg_dim};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      el_valid_s0 <= 1'b0;
      el_en_s0    <= {LANES{1'b0}};
    end else begin
      el_valid_s0 <= row_keep;
      el_en_s0    <= row_keep ? lane_live : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (row_keep) begin
      el_x_s0      <= row_rsp_data;
      el_weight_s0 <= head_weight;
      el_addr_s0   <= in_word[ADDR_W-1:0];
      el_buf_s0    <= in_buf;
      el_first_s0  <= head_first;
    end
  end

  // Finished bags follow their last element through the lane pipeline.
  reg     [CLOSE_LAT-1:0] close_valid;
  reg     [    REC_W-1:0] close_rec   [0:CLOSE_LAT-1];
  integer                 stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) close_valid <= {CLOSE_LAT{1'b0}};
    else if (go) close_valid <= {CLOSE_LAT{1'b0}};
    else close_valid <= {close_valid[CLOSE_LAT-2:0], bag_close};
  end

  always @(posedge clk) begin
    if (bag_close) close_rec[0] <= {empty_keep, in_buf, head_count, head_bag};
    for (stage = 1; stage < CLOSE_LAT; stage = stage + 1) begin
      if (close_valid[stage-1]) close_rec[stage] <= close_rec[stage-1];
    end
  end

  wire [REC_W-1:0] rec_head;
  wire             rec_empty;
  wire             rec_pop;

  ldm_idx_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(close_valid[CLOSE_LAT-1]),
      .push_data (close_rec[CLOSE_LAT-1]),
      .pop       (rec_pop),
      .head      (rec_head),
      .count     (rec_count),
      .empty     (rec_empty),
      .full      (rec_full)
  );

  // DATAPATH
  wire             bag_done;
  wire             bag_error;
  wire [     15:0] ack_bag;
  wire             wr_idle;
  wire [LANES-1:0] lane_sel;
  wire             finish;
  wire             drain = job_abort || job_failed || halt;

  generate
    if (ELEM_FMT == LDM_FMT_INT16) begin : g_int16
      wire [   LANES-1:0] rd_en;
      wire                rd_buf;
      wire [  ADDR_W-1:0] rd_addr;
      wire [LANES*32-1:0] rd_data;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        ldm_pool_lane_i16 #(
            .DEPTH(DEPTH)
        ) u_lane (
            .clk         (clk),
            .rst_n       (rst_n),
            .cfg_weighted(cfg_weighted),
            .in_en       (el_en_s0[lane]),
            .in_x        (el_x_s0[lane*16+:16]),
            .in_weight   (el_weight_s0),
            .in_addr     (el_addr_s0),
            .in_buf      (el_buf_s0),
            .in_first    (el_first_s0),
            .out_rd_en   (rd_en[lane]),
            .out_rd_buf  (rd_buf),
            .out_rd_addr (rd_addr),
            .out_rd_data (rd_data[lane*32+:32]),
            .ram_sel     (lane_sel[lane])
        );
      end

      ldm_pool_wr #(
          .LANES (LANES),
          .ADDR_W(ADDR_W)
      ) u_wr (
          .clk          (clk),
          .rst_n        (rst_n),
          .go           (go),
          .cfg_pooled   (cfg_pooled),
          .cfg_dim      (cfg_dim),
          .cfg_mean     (cfg_mean),
          .halt         (halt),
          .rec_valid    (!rec_empty),
          .rec_bag      (rec_head[15:0]),
          .rec_count    (rec_head[21:16]),
          .rec_buf      (rec_head[22]),
          .rec_empty    (rec_head[23]),
          .rec_pop      (rec_pop),
          .buf_free     (buf_free),
          .rd_en        (rd_en),
          .rd_buf       (rd_buf),
          .rd_addr      (rd_addr),
          .rd_data      (rd_data),
          .out_req_valid(out_req_valid),
          .out_req_ready(out_req_ready),
          .out_req_addr (out_req_addr),
          .out_req_bytes(out_req_bytes),
          .out_req_item (out_req_item),
          .out_dat_valid(out_dat_valid),
          .out_dat_ready(out_dat_ready),
          .out_dat_data (out_dat_data),
          .out_dat_last (out_dat_last),
          .out_ack_valid(out_ack_valid),
          .out_ack_err  (out_ack_err),
          .bag_done     (bag_done),
          .bag_error    (bag_error),
          .ack_bag      (ack_bag),
          .wr_idle      (wr_idle)
      );

      assign out_req_more    = 1'b0;
      assign out_req_barrier = 1'b0;

      // Pooled vectors go to memory, so the stream port stays idle.
      assign vec_valid       = 1'b0;
      assign vec_data        = {(LANES * 32) {1'b0}};
      assign vec_last        = 1'b0;
      assign vec_bag         = 16'd0;
      assign vec_cut         = 1'b0;

      wire unused_stream = &{1'b0, vec_ready, vec_busy, drain};
    end else begin : g_bf16
      wire [   LANES-1:0] rd_en;
      wire                rd_buf;
      wire [  ADDR_W-1:0] rd_addr;
      wire [LANES*32-1:0] rd_data;
      wire                bag_sent;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        ldm_pool_lane_bf16 #(
            .DEPTH(DEPTH)
        ) u_lane (
            .clk         (clk),
            .rst_n       (rst_n),
            .cfg_weighted(cfg_weighted),
            .in_en       (el_en_s0[lane]),
            .in_x        (el_x_s0[lane*16+:16]),
            .in_weight   (el_weight_s0),
            .in_addr     (el_addr_s0),
            .in_buf      (el_buf_s0),
            .in_first    (el_first_s0),
            .out_rd_en   (rd_en[lane]),
            .out_rd_buf  (rd_buf),
            .out_rd_addr (rd_addr),
            .out_rd_data (rd_data[lane*32+:32]),
            .ram_sel     (lane_sel[lane])
        );
      end

      ldm_pool_vec #(
          .LANES (LANES),
          .ADDR_W(ADDR_W)
      ) u_vec (
          .clk      (clk),
          .rst_n    (rst_n),
          .go       (go),
          .cfg_dim  (cfg_dim),
          .cfg_mean (cfg_mean),
          .drain    (drain),
          .flush    (finish && drain),
          .rec_valid(!rec_empty),
          .rec_bag  (rec_head[15:0]),
          .rec_count(rec_head[21:16]),
          .rec_buf  (rec_head[22]),
          .rec_empty(rec_head[23]),
          .rec_pop  (rec_pop),
          .buf_free (buf_free),
          .rd_en    (rd_en),
          .rd_buf   (rd_buf),
          .rd_addr  (rd_addr),
          .rd_data  (rd_data),
          .vec_valid(vec_valid),
          .vec_ready(vec_ready),
          .vec_data (vec_data),
          .vec_last (vec_last),
          .vec_bag  (vec_bag),
          .vec_busy (vec_busy),
          .bag_sent (bag_sent),
          .out_idle (wr_idle)
      );

      // A packet counts once its last beat is on the port, because the port
      // then delivers it whole whatever happens to the job.
      assign bag_done = bag_sent;
      assign bag_error = 1'b0;
      assign ack_bag = vec_bag;

      // The pooled vectors leave on the stream, so the write client stays idle.
      assign out_req_valid = 1'b0;
      assign out_req_addr = 32'd0;
      assign out_req_bytes = 9'd0;
      assign out_req_item = 24'd0;
      assign out_req_more = 1'b0;
      assign out_req_barrier = 1'b0;
      assign out_dat_valid = 1'b0;
      assign out_dat_data = {BUS_W{1'b0}};
      assign out_dat_last = 1'b0;

      wire unused_write = &{1'b0, out_req_ready, out_dat_ready, out_ack_valid, out_ack_err,
          cfg_pooled};

      reg cut_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) cut_q <= 1'b0;
        else cut_q <= finish && drain;
      end

      assign vec_cut = cut_q;
    end
  endgenerate

  assign vec_dim = cfg_dim;

  assign pool_ram_sel = |lane_sel;

  // REPORT
  // Bags complete in order, so the count stops at the first write error.
  reg  count_frozen;
  wire pipe_idle = !el_valid_s0 && (close_valid == {CLOSE_LAT{1'b0}}) && rec_empty;
  assign finish = active && end_seen && pipe_idle && wr_idle && lk_q_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_fail    <= 1'b0;
      pool_code    <= LDM_ST_OK;
      pool_item    <= 24'd0;
      pool_addr    <= 32'd0;
      pool_count   <= 16'd0;
      count_frozen <= 1'b0;
    end else if (go) begin
      pool_fail    <= 1'b0;
      pool_code    <= LDM_ST_OK;
      pool_item    <= 24'd0;
      pool_addr    <= 32'd0;
      pool_count   <= job_desc[LDM_JD_START*32+:16];
      count_frozen <= 1'b0;
    end else begin
      if (bag_error) count_frozen <= 1'b1;
      else if (bag_done && !count_frozen) pool_count <= ack_bag + 16'd1;

      // A write dropped after a stop is not this unit's failure. A write error
      // keeps no bag or address, because the write engine's capture of the
      // failing burst is the one reported.
      if (!pool_fail && row_bad) begin
        pool_fail <= 1'b1;
        pool_code <= LDM_ST_READ_ERROR;
        pool_item <= head_pos;
        pool_addr <= head_addr;
      end else if (!pool_fail && bag_error && !stop_q) begin
        pool_fail <= 1'b1;
        pool_code <= LDM_ST_WRITE_ERROR;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      stop_q    <= 1'b0;
      pool_done <= 1'b0;
    end else begin
      pool_done <= finish;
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
  assign pool_busy = active || pool_done;

endmodule
