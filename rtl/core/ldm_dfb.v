// Delta and feedback unit: streams the region, writes acc to residual-out and feeds keys to selection, and merges downlink updates.
module ldm_dfb #(
    parameter integer ELEM_FMT  = 0,
    parameter integer BUS_BYTES = 4,
    parameter integer KEY_LANES = BUS_BYTES / 4,
    parameter integer BUS_W     = BUS_BYTES * 8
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

    // CURRENT ROWS, READ CLIENT 6
    output wire             cur_req_valid,
    input  wire             cur_req_ready,
    output wire [     31:0] cur_req_addr,
    output wire [      8:0] cur_req_bytes,
    input  wire             cur_rsp_valid,
    output wire             cur_rsp_ready,
    input  wire [BUS_W-1:0] cur_rsp_data,
    input  wire             cur_rsp_last,
    input  wire             cur_rsp_err,

    // SNAPSHOT ROWS, READ CLIENT 7
    output wire             snap_req_valid,
    input  wire             snap_req_ready,
    output wire [     31:0] snap_req_addr,
    output wire [      8:0] snap_req_bytes,
    input  wire             snap_rsp_valid,
    output wire             snap_rsp_ready,
    input  wire [BUS_W-1:0] snap_rsp_data,
    input  wire             snap_rsp_last,
    input  wire             snap_rsp_err,

    // RESIDUALS, READ CLIENT 8
    output reg              res_req_valid,
    input  wire             res_req_ready,
    output reg  [     31:0] res_req_addr,
    output reg  [      8:0] res_req_bytes,
    input  wire             res_rsp_valid,
    output wire             res_rsp_ready,
    input  wire [BUS_W-1:0] res_rsp_data,
    input  wire             res_rsp_last,
    input  wire             res_rsp_err,

    // RESIDUAL-OUT, WRITE CLIENT 4
    output reg              rout_req_valid,
    input  wire             rout_req_ready,
    output reg  [     31:0] rout_req_addr,
    output reg  [      8:0] rout_req_bytes,
    output reg  [     23:0] rout_req_item,
    output wire             rout_req_more,
    output wire             rout_req_barrier,
    output reg              rout_dat_valid,
    input  wire             rout_dat_ready,
    output reg  [BUS_W-1:0] rout_dat_data,
    output reg              rout_dat_last,
    input  wire             rout_ack_valid,
    input  wire             rout_ack_err,

    // ENTRIES FROM THE DOWNLINK DECODER
    input  wire        ent_start,
    input  wire        ent_valid,
    output wire        ent_ready,
    input  wire        ent_end,
    input  wire [20:0] ent_index,
    input  wire [31:0] ent_value,

    // MERGED TABLE ROWS, WRITE CLIENT 7
    output wire             mtab_req_valid,
    input  wire             mtab_req_ready,
    output wire [     31:0] mtab_req_addr,
    output wire [      8:0] mtab_req_bytes,
    output wire [     23:0] mtab_req_item,
    output wire [      7:0] mtab_req_row_elem,
    output wire [      7:0] mtab_req_row_dim,
    output wire             mtab_req_more,
    output wire             mtab_req_barrier,
    output wire             mtab_dat_valid,
    input  wire             mtab_dat_ready,
    output wire [BUS_W-1:0] mtab_dat_data,
    output wire             mtab_dat_last,
    input  wire             mtab_ack_valid,
    input  wire             mtab_ack_err,

    // SNAP_OUT ROWS, WRITE CLIENT 8
    output wire             msnap_req_valid,
    input  wire             msnap_req_ready,
    output wire [     31:0] msnap_req_addr,
    output wire [      8:0] msnap_req_bytes,
    output wire [     23:0] msnap_req_item,
    output wire [      7:0] msnap_req_row_elem,
    output wire [      7:0] msnap_req_row_dim,
    output wire             msnap_req_more,
    output wire             msnap_req_barrier,
    output wire             msnap_dat_valid,
    input  wire             msnap_dat_ready,
    output wire [BUS_W-1:0] msnap_dat_data,
    output wire             msnap_dat_last,
    input  wire             msnap_ack_valid,
    input  wire             msnap_ack_err,

    // KEY STREAM TO SELECTION
    output wire                    kv_valid,
    input  wire                    kv_ready,
    output wire                    kv_end,
    output wire [             2:0] kv_pass,
    output wire                    kv_last,
    output wire [   KEY_LANES-1:0] kv_mask,
    output wire [            20:0] kv_index,
    output wire [KEY_LANES*32-1:0] kv_key,
    output wire [KEY_LANES*32-1:0] kv_acc,

    // PASS PLAN FROM SELECTION
    input wire [2:0] tk_granted,
    input wire       tk_final_known,
    input wire [2:0] tk_final,

    // REPORT
    output wire        dfb_done,
    output wire        dfb_fail,
    output wire [ 7:0] dfb_code,
    output wire [23:0] dfb_item,
    output wire [31:0] dfb_addr,
    output wire [ 3:0] dfb_client,
    output reg  [20:0] dfb_nan,
    output wire        dfb_busy,
    output wire        dfb_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  // SIZES
  localparam integer KL = KEY_LANES;
  localparam integer LAT = (ELEM_FMT == LDM_FMT_INT16) ? 2 : 7;  // lane latency
  localparam integer SEG = 64;  // residual elements per request
  localparam integer SEGW = 15;  // residual requests of a region
  localparam integer DIVW = 23;  // quotient bits of the region start
  localparam integer KV_DEPTH = (LAT < 4) ? 8 : 16;
  localparam integer WD_DEPTH = KV_DEPTH;
  localparam integer OCCW = $clog2(KV_DEPTH + 1);
  localparam integer KV_W = 1 + 3 + 1 + KL + 21 + KL * 64;
  localparam integer RQ_W = BUS_W + 3 + 21 + 1;
  localparam integer LASTPASS = 4;  // delta pass, three histogram passes and the emit pass
  localparam [OCCW-1:0] KV_FULL = KV_DEPTH[OCCW-1:0];
  localparam [OCCW-1:0] WD_FULL = WD_DEPTH[OCCW-1:0];
  localparam [20:0] LANES21 = KL[20:0];
  localparam integer LANE_SHIFT = $clog2(KL);
  localparam [6:0] LANES7 = KL[6:0];
  localparam [20:0] SEG21 = SEG[20:0];

  genvar lane;

  // JOB CONFIGURATION
  // SELECT_PACK and MERGE share the configuration, the region start and the
  // snapshot client. The delta pass runs only while active is set.
  wire sp_go = job_go && (job_op == LDM_OP_SELECT_PACK);
  wire merge_go = job_go && (job_op == LDM_OP_MERGE);
  wire go = sp_go || merge_go;
  reg active;
  reg merge_mode;
  reg [20:0] cfg_count;
  reg [31:0] cfg_res_in;
  reg [31:0] cfg_res_out;
  reg [31:0] cfg_base;
  reg [31:0] cfg_snap;
  reg [15:0] cfg_stride;
  reg [7:0] cfg_dim;
  reg [20:0] cfg_words;  // key beats of one pass

  // FIRST and COUNT sit in the same descriptor words in both jobs
  wire [20:0] desc_count = job_desc[LDM_JD_SP_COUNT*32+:21];
  wire [20:0] desc_words = (desc_count + LANES21 - 21'd1) >> LANE_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_count   <= 21'd0;
      cfg_res_in  <= 32'd0;
      cfg_res_out <= 32'd0;
      cfg_base    <= 32'd0;
      cfg_snap    <= 32'd0;
      cfg_stride  <= 16'd0;
      cfg_dim     <= 8'd0;
      cfg_words   <= 21'd0;
    end else if (go) begin
      cfg_count   <= desc_count;
      cfg_res_in  <= job_desc[LDM_JD_SP_RES_IN*32+:32];
      cfg_res_out <= job_desc[LDM_JD_SP_RES_OUT*32+:32];
      cfg_base    <= job_tdesc[LDM_TD_BASE*32+:32];
      cfg_snap    <= job_tdesc[LDM_TD_SNAP*32+:32];
      cfg_stride  <= job_tdesc[LDM_TD_STRIDE*32+:16];
      cfg_dim     <= job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
      cfg_words   <= desc_words;
    end
  end

  // STOP CONDITIONS
  reg             fail_q;
  reg             write_failed;  // a residual-out acknowledgement failed
  reg             aborted;
  wire            halt = active && (job_abort || job_stop || fail_q || write_failed);

  // REGION START
  // A restoring division of FIRST by dim gives the row and element, one
  // quotient bit per cycle, and the row offset row * STRIDE builds up from
  // the same quotient bits. The quotient bits enter div_num from below as
  // the numerator leaves it, so div_num ends as the row. The row addresses are registered one cycle before
  // the streams start, so no adder sits behind the wide start select.
  reg  [DIVW-1:0] div_num;
  reg  [     7:0] div_rem;
  reg  [    31:0] div_off;
  reg  [     4:0] div_left;
  reg             div_run;
  reg             rows_arm;
  reg             rows_start;
  reg  [    31:0] cur_start_row;
  reg  [    31:0] snap_start_row;
  reg             rows_live;

  wire [     8:0] div_trial = {div_rem, div_num[DIVW-1]};
  wire            div_ge = div_trial >= {1'b0, cfg_dim};
  wire [     7:0] div_next = div_ge ? div_trial[7:0] - cfg_dim : div_trial[7:0];
  wire [    31:0] div_shift = {div_off[30:0], 1'b0};
  wire [    31:0] div_add = div_shift + {16'd0, cfg_stride};  // formed beside the compare

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_run    <= 1'b0;
      div_left   <= 5'd0;
      div_num    <= {DIVW{1'b0}};
      div_rem    <= 8'd0;
      div_off    <= 32'd0;
      rows_arm   <= 1'b0;
      rows_start <= 1'b0;
      rows_live  <= 1'b0;
    end else if (go) begin
      div_run    <= 1'b1;
      div_left   <= DIVW[4:0];
      div_num    <= job_desc[LDM_JD_SP_FIRST*32+:DIVW];
      div_rem    <= 8'd0;
      div_off    <= 32'd0;
      rows_arm   <= 1'b0;
      rows_start <= 1'b0;
      rows_live  <= 1'b0;
    end else begin
      rows_arm   <= 1'b0;
      rows_start <= rows_arm && !halt && active;
      if (rows_start) rows_live <= 1'b1;
      if (div_run) begin
        div_num  <= {div_num[DIVW-2:0], div_ge};
        div_rem  <= div_next;
        div_off  <= div_ge ? div_add : div_shift;
        div_left <= div_left - 5'd1;
        if (div_left == 5'd1) begin
          div_run  <= 1'b0;
          rows_arm <= !halt;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rows_arm) begin
      cur_start_row  <= cfg_base + div_off;
      snap_start_row <= cfg_snap + div_off;
    end
  end

  // ROW STREAMS
  wire             sp_snap_req_valid;
  wire [     31:0] sp_snap_req_addr;
  wire [      8:0] sp_snap_req_bytes;
  wire             sp_snap_rsp_ready;
  wire             cur_grp_valid;
  wire             snap_grp_valid;
  wire [KL*16-1:0] cur_grp_data;
  wire [KL*16-1:0] snap_grp_data;
  wire             cur_fail;
  wire             snap_fail;
  wire [     20:0] cur_fail_item;
  wire [     20:0] snap_fail_item;
  wire [     31:0] cur_fail_addr;
  wire [     31:0] snap_fail_addr;
  wire             cur_idle;
  wire             snap_idle;
  wire             rows_take;

  ldm_dfb_rows #(
      .BUS_BYTES(BUS_BYTES),
      .KEY_LANES(KL)
  ) u_cur (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rows_start),
      .start_row (cur_start_row),
      .start_elem(div_rem),
      .dim       (cfg_dim),
      .stride    (cfg_stride),
      .count     (cfg_count),
      .halt      (halt),
      .req_valid (cur_req_valid),
      .req_ready (cur_req_ready),
      .req_addr  (cur_req_addr),
      .req_bytes (cur_req_bytes),
      .rsp_valid (cur_rsp_valid),
      .rsp_ready (cur_rsp_ready),
      .rsp_data  (cur_rsp_data),
      .rsp_last  (cur_rsp_last),
      .rsp_err   (cur_rsp_err),
      .grp_valid (cur_grp_valid),
      .grp_take  (rows_take),
      .grp_data  (cur_grp_data),
      .fail      (cur_fail),
      .fail_item (cur_fail_item),
      .fail_addr (cur_fail_addr),
      .idle      (cur_idle)
  );

  ldm_dfb_rows #(
      .BUS_BYTES(BUS_BYTES),
      .KEY_LANES(KL)
  ) u_snap (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rows_start),
      .start_row (snap_start_row),
      .start_elem(div_rem),
      .dim       (cfg_dim),
      .stride    (cfg_stride),
      .count     (cfg_count),
      .halt      (halt),
      .req_valid (sp_snap_req_valid),
      .req_ready (snap_req_ready),
      .req_addr  (sp_snap_req_addr),
      .req_bytes (sp_snap_req_bytes),
      .rsp_valid (snap_rsp_valid && !merge_mode),
      .rsp_ready (sp_snap_rsp_ready),
      .rsp_data  (snap_rsp_data),
      .rsp_last  (snap_rsp_last),
      .rsp_err   (snap_rsp_err),
      .grp_valid (snap_grp_valid),
      .grp_take  (rows_take),
      .grp_data  (snap_grp_data),
      .fail      (snap_fail),
      .fail_item (snap_fail_item),
      .fail_addr (snap_fail_addr),
      .idle      (snap_idle)
  );

  // RESIDUAL READS
  // Pass 0 reads residual-in and every later pass reads residual-out. A later
  // pass starts only after the join has taken the whole previous pass, so its
  // reads come after every residual-out write request was accepted and the
  // read engine's hazard check orders them behind those writes.
  // The elements left in the pass are counted down, so the last request of
  // a pass is found by a compare with a constant instead of a subtract.
  reg [2:0] rw_pass;
  reg [20:0] rw_elem;
  reg [20:0] rw_left;  // elements of the pass not yet requested
  reg [2:0] join_pass;  // passes the join has finished
  reg [15:0] res_outstanding;
  wire rw_final = (rw_left <= SEG21);
  wire [6:0] rw_seg = rw_final ? rw_left[6:0] : SEG21[6:0];
  wire        rw_allowed = (rw_pass == 3'd0) ||
      ((join_pass >= rw_pass) && !rout_req_valid && (rw_pass <= tk_granted + 3'd1) &&
       (!tk_final_known || (rw_pass <= tk_final)));
  wire rw_open = active && !halt && (rw_pass <= LASTPASS[2:0]) && rw_allowed;
  wire res_req_fire = res_req_valid && res_req_ready;
  wire rw_step = rw_open && (!res_req_valid || res_req_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_pass       <= 3'd0;
      rw_elem       <= 21'd0;
      rw_left       <= 21'd0;
      res_req_valid <= 1'b0;
    end else if (go) begin
      rw_pass       <= 3'd0;
      rw_elem       <= 21'd0;
      rw_left       <= desc_count;
      res_req_valid <= 1'b0;
    end else begin
      if (res_req_fire) res_req_valid <= 1'b0;
      if (rw_step) begin
        res_req_valid <= 1'b1;
        rw_elem       <= rw_final ? 21'd0 : rw_elem + SEG21;
        rw_left       <= rw_final ? cfg_count : rw_left - SEG21;
        if (rw_final) rw_pass <= rw_pass + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rw_step) begin
      res_req_addr  <= ((rw_pass == 3'd0) ? cfg_res_in : cfg_res_out) + {9'd0, rw_elem, 2'b00};
      res_req_bytes <= {rw_seg, 2'b00};
    end
  end

  // RESIDUAL WORDS
  // Each word is one group of key lanes. Words of a pass that selection no
  // longer needs, and every word after a stop, are taken and dropped.
  reg [2:0] ri_pass;
  reg [20:0] ri_word;
  reg [20:0] ri_index;
  wire rq_in_ready;
  wire rq_pop;
  wire rq_valid;
  wire [RQ_W-1:0] rq_data;
  wire ri_drop = halt || (tk_final_known && (ri_pass > tk_final));
  wire ri_last = (ri_word == cfg_words - 21'd1);
  wire res_fire = res_rsp_valid && res_rsp_ready;
  wire res_bad = res_fire && !ri_drop && res_rsp_err;
  wire [20:0] res_bad_item = {ri_index[20:6], 6'd0};
  wire [31:0] res_bad_addr = ((ri_pass == 3'd0) ? cfg_res_in : cfg_res_out) +
      {9'd0, res_bad_item, 2'b00};

  assign res_rsp_ready = ri_drop || rq_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ri_pass         <= 3'd0;
      ri_word         <= 21'd0;
      ri_index        <= 21'd0;
      res_outstanding <= 16'd0;
    end else if (go) begin
      ri_pass         <= 3'd0;
      ri_word         <= 21'd0;
      ri_index        <= 21'd0;
      res_outstanding <= 16'd0;
    end else begin
      res_outstanding <= res_outstanding + {15'd0, res_req_fire} -
          {15'd0, res_fire && res_rsp_last};
      if (res_fire) begin
        if (ri_last) begin
          ri_word  <= 21'd0;
          ri_index <= 21'd0;
          ri_pass  <= ri_pass + 3'd1;
        end else begin
          ri_word  <= ri_word + 21'd1;
          ri_index <= ri_index + LANES21;
        end
      end
    end
  end

  ldm_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(2)
  ) u_res_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_rsp_valid && !ri_drop && !res_rsp_err),
      .in_ready (rq_in_ready),
      .in_data  ({ri_last, ri_pass, ri_index, res_rsp_data}),
      .out_valid(rq_valid),
      .out_ready(rq_pop),
      .out_data (rq_data)
  );

  wire rq_last = rq_data[RQ_W-1];
  wire [2:0] rq_pass = rq_data[RQ_W-2-:3];
  wire [20:0] rq_index = rq_data[BUS_W+:21];
  wire [BUS_W-1:0] rq_word = rq_data[BUS_W-1:0];

  // JOIN
  reg [OCCW-1:0] inflight;
  reg [OCCW-1:0] kv_occ;
  reg [OCCW-1:0] wd_occ;
  wire rq_drop = rq_valid && (halt || (tk_final_known && (rq_pass > tk_final)));
  wire rq_delta = (rq_pass == 3'd0);
  wire seg_start = rq_delta && (rq_index[5:0] == 6'd0);
  wire room = ((kv_occ + inflight) < KV_FULL) && ((wd_occ + inflight) < WD_FULL);
  wire rows_ready = rows_live && cur_grp_valid && snap_grp_valid;
  wire             join_take = rq_valid && !rq_drop && room && (!rq_delta || rows_ready) &&
      (!seg_start || !rout_req_valid);
  assign rq_pop = join_take || rq_drop;
  wire [KL-1:0] join_mask;

  assign rows_take = join_take && rq_delta;

  generate
    for (lane = 0; lane < KL; lane = lane + 1) begin : g_mask
      assign join_mask[lane] = (rq_index + lane) < cfg_count;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) join_pass <= 3'd0;
    else if (go) join_pass <= 3'd0;
    else if (rq_pop && rq_last) join_pass <= rq_pass + 3'd1;
  end

  // LANES
  wire [KL*32-1:0] lane_acc;
  wire [KL*32-1:0] lane_key;
  wire [KL-1:0]    lane_nan;

  generate
    for (lane = 0; lane < KL; lane = lane + 1) begin : g_lane
      if (ELEM_FMT == LDM_FMT_INT16) begin : g_i16
        ldm_dfb_lane_i16 u_lane (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(join_take),
            .delta   (rq_delta),
            .cur     (cur_grp_data[lane*16+:16]),
            .snap    (snap_grp_data[lane*16+:16]),
            .res     (rq_word[lane*32+:32]),
            .acc     (lane_acc[lane*32+:32]),
            .key     (lane_key[lane*32+:32]),
            .nan     (lane_nan[lane])
        );
      end else begin : g_f32
        ldm_dfb_lane_f32 u_lane (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(join_take),
            .delta   (rq_delta),
            .cur     (cur_grp_data[lane*16+:16]),
            .snap    (snap_grp_data[lane*16+:16]),
            .res     (rq_word[lane*32+:32]),
            .acc     (lane_acc[lane*32+:32]),
            .key     (lane_key[lane*32+:32]),
            .nan     (lane_nan[lane])
        );
      end
    end
  endgenerate

  // GROUP RECORDS ALONG THE LANES
  localparam integer REC_W = 3 + 1 + KL + 21;
  reg     [  LAT-1:0] pipe_valid;
  reg     [REC_W-1:0] pipe_rec                         [0:LAT-1];
  wire    [REC_W-1:0] exit_rec = pipe_rec[LAT-1];
  wire                exit_valid = pipe_valid[LAT-1];
  wire    [      2:0] exit_pass = exit_rec[REC_W-1-:3];
  wire                exit_last = exit_rec[REC_W-4];
  wire    [   KL-1:0] exit_mask = exit_rec[21+:KL];
  wire    [     20:0] exit_index = exit_rec[20:0];
  integer             stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_valid <= {LAT{1'b0}};
    else pipe_valid <= {pipe_valid[LAT-2:0], join_take};
  end

  always @(posedge clk) begin
    pipe_rec[0] <= {rq_pass, rq_last, join_mask, rq_index};
    for (stage = 1; stage < LAT; stage = stage + 1) pipe_rec[stage] <= pipe_rec[stage-1];
  end

  // KEY STREAM QUEUE
  reg end_pushed;
  // Queue readies are covered by the occupancy counts and read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire kv_in_ready;
  wire wd_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire work_done = tk_final_known && (join_pass > tk_final);
  wire exit_keep = exit_valid && !halt && !(tk_final_known && (exit_pass > tk_final));
  wire         end_push = active && !end_pushed && (inflight == {OCCW{1'b0}}) &&
      (halt || work_done) && (kv_occ < KV_FULL);
  wire kv_push = exit_keep || end_push;
  wire kv_pop = kv_valid && kv_ready;
  wire [KV_W-1:0] kv_in = end_push ? {1'b1, {(KV_W - 1) {1'b0}}} :
      {1'b0, exit_pass, exit_last, exit_mask, exit_index, lane_key, lane_acc};
  wire [KV_W-1:0] kv_out;

  ldm_fifo #(
      .WIDTH(KV_W),
      .DEPTH(KV_DEPTH)
  ) u_kv_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kv_push),
      .in_ready (kv_in_ready),
      .in_data  (kv_in),
      .out_valid(kv_valid),
      .out_ready(kv_ready),
      .out_data (kv_out)
  );

  assign kv_end   = kv_out[KV_W-1];
  assign kv_pass  = kv_out[KV_W-2-:3];
  assign kv_last  = kv_out[KV_W-5];
  assign kv_mask  = kv_out[KV_W-6-:KL];
  assign kv_index = kv_out[KL*64+:21];
  assign kv_key   = kv_out[KL*32+:KL*32];
  assign kv_acc   = kv_out[0+:KL*32];

  // RESIDUAL-OUT DATA QUEUE
  wire             wd_push = exit_valid && (exit_pass == 3'd0);
  wire             wd_valid;
  wire [BUS_W-1:0] wd_head;
  wire             wd_pop;

  ldm_fifo #(
      .WIDTH(BUS_W),
      .DEPTH(WD_DEPTH)
  ) u_wd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wd_push),
      .in_ready (wd_in_ready),
      .in_data  (lane_acc),
      .out_valid(wd_valid),
      .out_ready(wd_pop),
      .out_data (wd_head)
  );

  // OCCUPANCY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {OCCW{1'b0}};
      kv_occ   <= {OCCW{1'b0}};
      wd_occ   <= {OCCW{1'b0}};
    end else begin
      inflight <= inflight + {{(OCCW - 1) {1'b0}}, join_take} - {{(OCCW - 1) {1'b0}}, exit_valid};
      kv_occ   <= kv_occ + {{(OCCW - 1) {1'b0}}, kv_push} - {{(OCCW - 1) {1'b0}}, kv_pop};
      wd_occ   <= wd_occ + {{(OCCW - 1) {1'b0}}, wd_push} - {{(OCCW - 1) {1'b0}}, wd_pop};
    end
  end

  // RESIDUAL-OUT REQUESTS
  // A request goes out when its first group enters the lanes, so it is
  // accepted before its data. After a stop, words still owed to accepted
  // requests are sent as zeros, because the write engine waits for them.
  reg  [  SEGW:0] wr_open;  // accepted requests not yet acknowledged
  reg  [     6:0] req_words;
  reg  [    11:0] wd_credit;  // words owed to accepted requests
  reg  [    20:0] wd_index;
  wire [    20:0] seg_room = cfg_count - rq_index;
  wire [     6:0] seg_elems = (seg_room < SEG21) ? seg_room[6:0] : SEG21[6:0];
  wire [     6:0] seg_words = (seg_elems + LANES7 - 7'd1) >> LANE_SHIFT;
  wire            rout_req_fire = rout_req_valid && rout_req_ready;
  wire            rout_dat_fire = rout_dat_valid && rout_dat_ready;
  wire            wd_load_ok = !rout_dat_valid || rout_dat_ready;
  wire            wd_pad = halt && !wd_valid && (inflight == {OCCW{1'b0}});
  wire            wd_load = wd_load_ok && (wd_credit != 12'd0) && (wd_valid || wd_pad);
  wire            wd_spare = halt && wd_valid && (wd_credit == 12'd0) && !rout_req_valid;
  wire [    20:0] wd_next = wd_index + LANES21;

  assign wd_pop = (wd_load && wd_valid) || wd_spare;
  assign rout_req_more = 1'b0;
  assign rout_req_barrier = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rout_req_valid <= 1'b0;
      rout_dat_valid <= 1'b0;
      wr_open        <= {(SEGW + 1) {1'b0}};
      wd_credit      <= 12'd0;
      wd_index       <= 21'd0;
    end else if (go) begin
      rout_req_valid <= 1'b0;
      rout_dat_valid <= 1'b0;
      wr_open        <= {(SEGW + 1) {1'b0}};
      wd_credit      <= 12'd0;
      wd_index       <= 21'd0;
    end else begin
      if (rout_req_fire) rout_req_valid <= 1'b0;
      if (join_take && seg_start) rout_req_valid <= 1'b1;
      wr_open <= wr_open + {{SEGW{1'b0}}, rout_req_fire} - {{SEGW{1'b0}}, rout_ack_valid};
      wd_credit <= wd_credit + (rout_req_fire ? {5'd0, req_words} : 12'd0) - {11'd0, wd_load};
      if (rout_dat_fire) rout_dat_valid <= 1'b0;
      if (wd_load) begin
        rout_dat_valid <= 1'b1;
        wd_index       <= wd_next;
      end
    end
  end

  always @(posedge clk) begin
    if (join_take && seg_start) begin
      rout_req_addr  <= cfg_res_out + {9'd0, rq_index, 2'b00};
      rout_req_bytes <= {seg_elems, 2'b00};
      rout_req_item  <= {3'd0, rq_index};
      req_words      <= seg_words;
    end
    if (wd_load) begin
      rout_dat_data <= wd_valid ? wd_head : {BUS_W{1'b0}};
      rout_dat_last <= (wd_next >= cfg_count) || (wd_next[5:0] == 6'd0);
    end
  end

  // FAILURES
  // The first read failure of the unit is kept, named by the request's first
  // element.
  wire        any_bad = cur_fail || snap_fail || res_bad;
  reg  [20:0] bad_item;
  reg  [31:0] bad_addr;
  reg  [ 3:0] bad_client;

  always @(*) begin
    bad_item   = cur_fail_item;
    bad_addr   = cur_fail_addr;
    bad_client = LDM_RC_CUR[3:0];
    if (!cur_fail && snap_fail) begin
      bad_item   = snap_fail_item;
      bad_addr   = snap_fail_addr;
      bad_client = LDM_RC_SNAP[3:0];
    end else if (!cur_fail) begin
      bad_item   = res_bad_item;
      bad_addr   = res_bad_addr;
      bad_client = LDM_RC_RES[3:0];
    end
  end

  // NAN COUNT
  reg [20:0] nan_count;
  reg [ 1:0] nan_step;
  integer    nan_lane;

  always @(*) begin
    nan_step = 2'd0;
    for (nan_lane = 0; nan_lane < KL; nan_lane = nan_lane + 1) begin
      if (exit_valid && (exit_pass == 3'd0) && exit_mask[nan_lane] && lane_nan[nan_lane]) begin
        nan_step = nan_step + 2'd1;
      end
    end
  end

  // MERGE DATAPATH
  wire        merge_snap_req_valid;
  wire [31:0] merge_snap_req_addr;
  wire [ 8:0] merge_snap_req_bytes;
  wire        merge_snap_rsp_ready;
  wire        merge_busy;
  wire        merge_done;
  wire        merge_fail;
  wire [ 7:0] merge_code;
  wire [23:0] merge_item;
  wire [31:0] merge_addr;
  wire [ 3:0] merge_client;

  ldm_dfb_merge #(
      .ELEM_FMT (ELEM_FMT),
      .BUS_BYTES(BUS_BYTES)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .go               (merge_go),
      .job_abort        (job_abort),
      .job_stop         (job_stop),
      .base             (cfg_base),
      .snap             (cfg_snap),
      .snap_out         (job_desc[LDM_JD_MG_SNAP_OUT*32+:32]),
      .stride           (cfg_stride),
      .dim              (cfg_dim),
      .count            (cfg_count),
      .prep             (div_run || rows_arm),
      .start            (rows_arm),
      .start_row        (div_num[15:0]),
      .start_off        (div_off),
      .start_elem       (div_rem),
      .ent_start        (ent_start),
      .ent_valid        (ent_valid),
      .ent_ready        (ent_ready),
      .ent_end          (ent_end),
      .ent_index        (ent_index),
      .ent_value        (ent_value),
      .snap_req_valid   (merge_snap_req_valid),
      .snap_req_ready   (snap_req_ready),
      .snap_req_addr    (merge_snap_req_addr),
      .snap_req_bytes   (merge_snap_req_bytes),
      .snap_rsp_valid   (snap_rsp_valid && merge_mode),
      .snap_rsp_ready   (merge_snap_rsp_ready),
      .snap_rsp_data    (snap_rsp_data),
      .snap_rsp_last    (snap_rsp_last),
      .snap_rsp_err     (snap_rsp_err),
      .mtab_req_valid   (mtab_req_valid),
      .mtab_req_ready   (mtab_req_ready),
      .mtab_req_addr    (mtab_req_addr),
      .mtab_req_bytes   (mtab_req_bytes),
      .mtab_req_item    (mtab_req_item),
      .mtab_req_row_elem(mtab_req_row_elem),
      .mtab_req_row_dim (mtab_req_row_dim),
      .mtab_req_more    (mtab_req_more),
      .mtab_req_barrier (mtab_req_barrier),
      .mtab_dat_valid   (mtab_dat_valid),
      .mtab_dat_ready   (mtab_dat_ready),
      .mtab_dat_data    (mtab_dat_data),
      .mtab_dat_last    (mtab_dat_last),
      .mtab_ack_valid   (mtab_ack_valid),
      .mtab_ack_err     (mtab_ack_err),
      .msnap_req_valid  (msnap_req_valid),
      .msnap_req_ready  (msnap_req_ready),
      .msnap_req_addr   (msnap_req_addr),
      .msnap_req_bytes  (msnap_req_bytes),
      .msnap_req_item   (msnap_req_item),
      .msnap_req_row_elem(msnap_req_row_elem),
      .msnap_req_row_dim(msnap_req_row_dim),
      .msnap_req_more   (msnap_req_more),
      .msnap_req_barrier(msnap_req_barrier),
      .msnap_dat_valid  (msnap_dat_valid),
      .msnap_dat_ready  (msnap_dat_ready),
      .msnap_dat_data   (msnap_dat_data),
      .msnap_dat_last   (msnap_dat_last),
      .msnap_ack_valid  (msnap_ack_valid),
      .msnap_ack_err    (msnap_ack_err),
      .done             (merge_done),
      .fail             (merge_fail),
      .code             (merge_code),
      .item             (merge_item),
      .addr             (merge_addr),
      .client           (merge_client),
      .busy             (merge_busy)
  );

  // SNAPSHOT CLIENT
  assign snap_req_valid = merge_mode ? merge_snap_req_valid : sp_snap_req_valid;
  assign snap_req_addr  = merge_mode ? merge_snap_req_addr : sp_snap_req_addr;
  assign snap_req_bytes = merge_mode ? merge_snap_req_bytes : sp_snap_req_bytes;
  assign snap_rsp_ready = merge_mode ? merge_snap_rsp_ready : sp_snap_rsp_ready;

  // JOB END
  wire drained = cur_idle && snap_idle && !res_req_valid && (res_outstanding == 16'd0) &&
      !rq_valid && (inflight == {OCCW{1'b0}}) && end_pushed && (kv_occ == {OCCW{1'b0}}) &&
      !rout_req_valid && (wr_open == {(SEGW + 1) {1'b0}}) && (wd_credit == 12'd0) &&
      !rout_dat_valid && !wd_valid && !div_run && !rows_arm;
  wire finish = active && !go && drained;
  reg sp_done;
  reg sp_fail;
  reg [7:0] sp_code;
  reg [23:0] sp_item;
  reg [31:0] sp_addr;
  reg [3:0] sp_client;

  assign dfb_busy    = active || merge_busy;
  assign dfb_ram_sel = 1'b0;
  assign dfb_done    = merge_mode ? merge_done : sp_done;
  assign dfb_fail    = merge_mode ? merge_fail : sp_fail;
  assign dfb_code    = merge_mode ? merge_code : sp_code;
  assign dfb_item    = merge_mode ? merge_item : sp_item;
  assign dfb_addr    = merge_mode ? merge_addr : sp_addr;
  assign dfb_client  = merge_mode ? merge_client : sp_client;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      merge_mode <= 1'b0;
      fail_q     <= 1'b0;
      write_failed <= 1'b0;
      aborted    <= 1'b0;
      end_pushed <= 1'b0;
      nan_count  <= 21'd0;
      sp_done    <= 1'b0;
      sp_fail    <= 1'b0;
      sp_code    <= LDM_ST_OK;
      sp_item    <= 24'd0;
      sp_addr    <= 32'd0;
      sp_client  <= 4'd0;
      dfb_nan    <= 21'd0;
    end else if (go) begin
      active     <= sp_go;
      merge_mode <= merge_go;
      fail_q     <= 1'b0;
      write_failed <= 1'b0;
      aborted    <= 1'b0;
      end_pushed <= 1'b0;
      nan_count  <= 21'd0;
      sp_done    <= 1'b0;
      sp_fail    <= 1'b0;
      sp_code    <= LDM_ST_OK;
      sp_item    <= 24'd0;
      sp_addr    <= 32'd0;
      sp_client  <= 4'd0;
      dfb_nan    <= 21'd0;
    end else begin
      sp_done <= 1'b0;
      if (end_push) end_pushed <= 1'b1;
      nan_count <= nan_count + {19'd0, nan_step};
      if (active && job_abort && !end_pushed && !fail_q) aborted <= 1'b1;
      // A failed write only stops the unit. The write engine's capture names
      // it in the job's status, so only reads are reported here.
      if (active && rout_ack_valid && rout_ack_err) write_failed <= 1'b1;
      if (active && any_bad && !fail_q && !aborted) begin
        fail_q    <= 1'b1;
        sp_code   <= LDM_ST_READ_ERROR;
        sp_item   <= {3'd0, bad_item};
        sp_addr   <= bad_addr;
        sp_client <= bad_client;
      end
      if (finish) begin
        active  <= 1'b0;
        sp_done <= 1'b1;
        sp_fail <= fail_q || aborted;
        dfb_nan <= nan_count;
        if (!fail_q && aborted) sp_code <= LDM_ST_ABORTED;
      end
    end
  end

endmodule
