// Command processor that runs the descriptor ring, dispatches jobs and writes their status.
module ldm_cmd #(
    parameter integer BUS_W = 32,
    parameter integer NRC = 10,
    parameter [15:0] JOBS = 16'h007E  // one bit per opcode that the build implements
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire        cfg_enable,
    input wire [31:0] cfg_cmd_base,
    input wire [ 3:0] cfg_cmd_log,
    input wire [15:0] cfg_cmd_prod,
    input wire [31:0] cfg_tdesc_base,
    input wire [12:0] cfg_upq_slot,
    input wire        cfg_abort,
    input wire        cfg_resume,
    input wire        cfg_flush_end,
    input wire        q_stopped,

    // STATUS
    output wire        st_busy,
    output wire        st_live,
    output reg         st_halted,
    output wire        st_fence,
    output reg         st_flush,
    output wire [ 3:0] st_op,
    output reg  [15:0] st_cmd_cons,
    output wire        st_pending,
    output reg  [ 7:0] st_err_code,
    output reg  [31:0] st_err_tag,
    output reg  [31:0] st_err_addr,
    output reg  [15:0] st_err_count,
    output reg         irq_set_done,
    output reg         irq_set_error,

    // READ CLIENT 0
    output wire             rc_req_valid,
    input  wire             rc_req_ready,
    output wire [     31:0] rc_req_addr,
    output wire [      8:0] rc_req_bytes,
    input  wire             rc_rsp_valid,
    output wire             rc_rsp_ready,
    input  wire [BUS_W-1:0] rc_rsp_data,
    input  wire             rc_rsp_last,
    input  wire             rc_rsp_err,

    // WRITE CLIENT 0
    output reg              wc_req_valid,
    input  wire             wc_req_ready,
    output wire [     31:0] wc_req_addr,
    output wire [      8:0] wc_req_bytes,
    output wire [     23:0] wc_req_item,
    output wire             wc_req_more,
    output wire             wc_req_barrier,
    output reg              wc_dat_valid,
    input  wire             wc_dat_ready,
    output wire [BUS_W-1:0] wc_dat_data,
    output wire             wc_dat_last,
    input  wire             wc_ack_valid,
    input  wire             wc_ack_err,

    // JOB CONTEXT
    output reg            job_go,
    output reg  [    3:0] job_op,
    output reg  [  511:0] job_desc,
    output reg  [  511:0] job_tdesc,
    output reg            job_abort,
    output reg            job_stop,
    output reg  [NRC-1:0] job_rd_active,
    output wire           job_failed,     // the running job has a failure recorded

    // UNIT REPORTS
    input wire        idx_done,
    input wire        idx_fail,
    input wire [ 7:0] idx_code,
    input wire [23:0] idx_item,
    input wire [31:0] idx_addr,
    input wire        dd_done,
    input wire        dd_fail,
    input wire [ 7:0] dd_code,
    input wire [23:0] dd_item,
    input wire        gacc_done,
    input wire        gacc_fail,
    input wire [23:0] gacc_item,
    input wire [31:0] gacc_addr,
    input wire        gr_fail,      // a gradient arrived with a bus error or a malformed packet
    input wire        gr_stream,    // the gradient failure is a malformed packet
    input wire        opt_done,
    input wire        opt_fail,
    input wire [ 7:0] opt_code,
    input wire [23:0] opt_item,
    input wire [31:0] opt_addr,
    input wire [ 3:0] opt_client,
    input wire        pool_done,
    input wire        pool_fail,
    input wire [ 7:0] pool_code,
    input wire [23:0] pool_item,
    input wire [31:0] pool_addr,
    input wire [15:0] pool_count,
    input wire        dfb_done,
    input wire        dfb_fail,
    input wire [ 7:0] dfb_code,
    input wire [23:0] dfb_item,
    input wire [31:0] dfb_addr,
    input wire [ 3:0] dfb_client,
    input wire [20:0] dfb_nan,
    input wire        dnl_done,
    input wire        dnl_fail,
    input wire [ 7:0] dnl_code,
    input wire [23:0] dnl_item,
    input wire [31:0] dnl_addr,
    input wire [ 3:0] dnl_client,
    input wire [ 7:0] dnl_reason,
    input wire [20:0] dnl_count,
    input wire        topk_done,
    input wire        topk_fail,
    input wire [ 7:0] topk_code,
    input wire [23:0] topk_item,
    input wire [ 2:0] topk_passes,
    input wire        pkt_done,
    input wire        upq_done,
    input wire [15:0] upq_count,

    // SLOT BUFFER
    input wire [15:0] dd_count,
    input wire [ 4:0] dd_lookup,
    input wire [ 2:0] dd_table,
    input wire        dd_table_valid,

    // WRITE ENGINE ERROR CAPTURE
    output reg         wr_err_clear,
    input  wire        wr_err_valid,
    input  wire [27:0] wr_err_tag,
    input  wire [31:0] wr_err_addr,
    input  wire [15:0] wr_err_count,

    // POOLED-VECTOR PORT
    input wire vec_owed,  // the port still completes a packet of an ended job

    // ENGINE ACTIVITY
    input  wire gather_busy,
    input  wire wr_busy,
    output wire cmd_busy
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  localparam integer BUS_BYTES = BUS_W / 8;
  localparam integer STATUS_BYTES = 16;
  localparam integer STATUS_BEATS = STATUS_BYTES / BUS_BYTES;
  localparam integer SBEAT_W = (STATUS_BEATS > 1) ? $clog2(STATUS_BEATS) : 1;
  localparam integer STATUS_OFFSET = LDM_JD_ST_FIRST * 4;
  localparam integer POOLED_OUT = (BUS_W == 32) ? 1 : 0;  // LQ writes pooled vectors
  localparam integer INT_OPTIMIZER = (BUS_W == 32) ? 1 : 0;  // LQ fixed-point optimizer fields
  localparam GRAD_STREAM = (BUS_W != 32) && JOBS[LDM_OP_BACKWARD];  // LB gradient stream
  localparam [NRC-1:0] ONE_CLIENT = {{(NRC - 1) {1'b0}}, 1'b1};

  // JOB STATES
  localparam [2:0] J_IDLE = 3'd0;
  localparam [2:0] J_FETCH = 3'd1;  // entry CMD_CONS is being fetched
  localparam [2:0] J_RUN = 3'd2;  // units are working
  localparam [2:0] J_FENCE = 3'd3;
  localparam [2:0] J_STATUS = 3'd4;  // status block request and data
  localparam [2:0] J_ACK = 3'd5;
  localparam [2:0] J_DONE = 3'd6;  // interrupt and consumer index

  reg  [         2:0] state;

  // RUNNING ENTRY
  reg  [         3:0] cur_op;
  reg  [        25:0] cur_entry;  // descriptor address [31:6]
  reg                 cur_irq;
  reg                 abort_pending;
  reg                 idx_seen;
  reg                 dd_seen;
  reg                 gacc_seen;
  reg                 opt_seen;
  reg                 gacc_claim;  // a gradient failure waits for its item and address
  reg                 pool_seen;
  reg                 dfb_seen;
  reg                 topk_seen;
  reg                 pkt_seen;
  reg                 upq_seen;
  reg                 dnl_seen;
  reg  [        20:0] merge_count;  // entries merged, from the decoder's done

  // RESULT
  reg                 res_fail;
  reg  [         7:0] res_code;
  reg  [        23:0] res_item;
  reg  [        31:0] res_count;
  reg  [        31:0] res_lookup;
  reg                 res_bus;
  reg                 res_write;
  reg  [LDM_CLIW-1:0] res_client;
  reg  [        31:0] res_addr;

  // STATUS WRITE
  reg                 status_req_done;
  reg                 status_dat_done;
  reg  [ SBEAT_W-1:0] status_beat;
  reg                 status_acked;

  // FETCH INTERFACE
  wire                fe_idle;
  wire                fe_ready;
  wire [        15:0] fe_index;
  wire [        25:0] fe_entry;
  wire [       511:0] fe_desc;
  wire [       511:0] fe_tdesc;
  wire [         7:0] fe_code;
  wire [        31:0] fe_err_addr;
  wire                fe_op_valid;
  reg                 fetch_start;
  reg  [        15:0] fetch_index;
  wire                take;
  reg                 discard;

  // FENCE INTERFACE
  reg                 fence_start;
  wire                fence_done;
  wire [         7:0] fence_code;
  wire [        31:0] fence_count;
  wire                fence_waiting;
  wire                poll_start;
  wire [        31:0] poll_addr;
  wire                poll_done;
  wire [        31:0] poll_word;
  wire                poll_err;

  // RING POSITION
  wire [        15:0] cons_next = st_cmd_cons + 16'd1;
  wire [        15:0] ring_mask = ~(16'hFFFF << cfg_cmd_log);

  function automatic [31:0] entry_addr;
    input [31:0] base;
    input [15:0] index;
    input [15:0] mask;
    begin
      entry_addr = (base & ~32'd63) + {10'd0, index & mask, 6'd0};
    end
  endfunction

  assign st_pending = (st_cmd_cons != cfg_cmd_prod);

  // START CONDITIONS
  wire ring_open = cfg_enable && !st_halted && !q_stopped;
  wire next_open = cfg_enable && !res_fail && !q_stopped && (cons_next != cfg_cmd_prod);
  wire next_fetched = fe_ready && (fe_index == cons_next);
  wire next_in_flight = !fe_idle && !fe_ready && (fe_index == cons_next);

  // An entry starts from a complete fetch in J_FETCH, or straight from the
  // prefetch in the cycle its predecessor completes.
  wire start_entry = ((state == J_FETCH) && fe_ready) ||
      ((state == J_DONE) && next_open && next_fetched);
  assign take = start_entry;

  // Read ahead only while a job runs or writes its status, never in J_ACK, so
  // that no fetch begins in the J_DONE cycle that keeps or drops the copy.
  wire prefetch = fe_idle && ring_open && !res_fail && (cons_next != cfg_cmd_prod) &&
      ((state == J_RUN) || (state == J_STATUS));

  // ENTRY DECODE
  wire [31:0] fe_ctrl = fe_desc[LDM_JD_CTRL*32+:32];
  wire [3:0] fe_op = fe_op_valid ? fe_ctrl[LDM_CTRL_OP_LSB+:LDM_CTRL_OP_W] : 4'd0;
  wire fe_irq = fe_op_valid && fe_ctrl[LDM_CTRL_IRQ];
  wire fe_wait = fe_ctrl[LDM_CTRL_WAIT];
  wire fe_training = (fe_op == LDM_OP_BACKWARD) || (fe_op == LDM_OP_UPDATE);
  wire [2:0] fe_table = fe_ctrl[LDM_CTRL_TABLE_LSB+:LDM_CTRL_TABLE_W];

  // An SGD job reads no state word, and an active client that never issues
  // would hold back a reorder slot for the whole job.
  wire fe_adagrad = (fe_tdesc[LDM_TD_SHAPE*32+LDM_TD_OPT_LSB+:LDM_TD_OPT_W] == LDM_OPT_ADAGRAD);
  wire [NRC-1:0] fe_state_client = fe_adagrad ? (ONE_CLIENT << LDM_RC_OSTATE) : {NRC{1'b0}};

  // The slot buffer's owner can change in the job before, so this last check
  // runs at the start, not with the fetch's own checks.
  wire fe_mismatch = (fe_code == LDM_ST_OK) && fe_training && dd_table_valid &&
      (dd_table != fe_table);

  // A GATHER cannot start its packets behind a cut one that the port still owes.
  wire fe_owed = (fe_code == LDM_ST_OK) && (fe_op == LDM_OP_GATHER) && vec_owed;

  // A BACKWARD cannot take gradients while a failed one's packets are dropped.
  wire fe_flushing = (fe_code == LDM_ST_OK) && (fe_op == LDM_OP_BACKWARD) && st_flush;
  wire [7:0] fe_verdict = fe_mismatch ? LDM_ST_TABLE_MISMATCH :
      (fe_owed || fe_flushing) ? LDM_ST_STREAM_ERROR : fe_code;
  wire fe_ok = (fe_verdict == LDM_ST_OK);
  wire abort_now = (state == J_FETCH) && (abort_pending || cfg_abort);

  // UNIT FAILURES
  wire cap_valid;
  wire [7:0] cap_code;
  wire [23:0] cap_item;
  wire cap_bus;
  wire cap_write;
  wire [LDM_CLIW-1:0] cap_client;
  wire [31:0] cap_addr;
  wire cap_gradient;
  wire cap_packet;
  wire cap_row_write;
  wire stop_event;

  ldm_cmd_report u_report (
      .cur_op       (cur_op),
      .job_go       (job_go),
      .wr_err_clear (wr_err_clear),
      .idx_done     (idx_done),
      .idx_fail     (idx_fail),
      .idx_code     (idx_code),
      .idx_item     (idx_item),
      .idx_addr     (idx_addr),
      .pool_done    (pool_done),
      .pool_fail    (pool_fail),
      .pool_code    (pool_code),
      .pool_item    (pool_item),
      .pool_addr    (pool_addr),
      .dd_done      (dd_done),
      .dd_fail      (dd_fail),
      .dd_code      (dd_code),
      .dd_item      (dd_item),
      .gr_fail      (gr_fail),
      .gr_stream    (gr_stream),
      .opt_fail     (opt_fail),
      .opt_code     (opt_code),
      .opt_item     (opt_item),
      .opt_addr     (opt_addr),
      .opt_client   (opt_client),
      .dnl_done     (dnl_done),
      .dnl_fail     (dnl_fail),
      .dnl_code     (dnl_code),
      .dnl_item     (dnl_item),
      .dnl_addr     (dnl_addr),
      .dnl_client   (dnl_client),
      .dfb_done     (dfb_done),
      .dfb_fail     (dfb_fail),
      .dfb_code     (dfb_code),
      .dfb_item     (dfb_item),
      .dfb_addr     (dfb_addr),
      .dfb_client   (dfb_client),
      .topk_done    (topk_done),
      .topk_fail    (topk_fail),
      .topk_code    (topk_code),
      .topk_item    (topk_item),
      .wr_err_valid (wr_err_valid),
      .wr_err_tag   (wr_err_tag),
      .wr_err_addr  (wr_err_addr),
      .cap_valid    (cap_valid),
      .cap_code     (cap_code),
      .cap_item     (cap_item),
      .cap_bus      (cap_bus),
      .cap_write    (cap_write),
      .cap_client   (cap_client),
      .cap_addr     (cap_addr),
      .cap_gradient (cap_gradient),
      .cap_packet   (cap_packet),
      .cap_row_write(cap_row_write),
      .stop_event   (stop_event)
  );

  // WORK END
  // SELECT_PACK ends once its producer index write is acknowledged, so a
  // failure of that write still shows in the status block. MERGE ends when
  // the decoder and the merge datapath have both reported.
  wire [15:0] job_bags = job_desc[LDM_JD_BAGS*32+:16];
  wire cur_select = (cur_op == LDM_OP_SELECT_PACK);
  wire select_parts_done = dfb_seen && topk_seen && pkt_seen;
  wire select_parts_now = (dfb_seen || dfb_done) && (topk_seen || topk_done) &&
      (pkt_seen || pkt_done);
  wire cur_merge = (cur_op == LDM_OP_MERGE);
  wire cur_backward = (cur_op == LDM_OP_BACKWARD);
  wire cur_update = (cur_op == LDM_OP_UPDATE);
  wire cur_training = cur_backward || cur_update;
  wire gather_end = idx_seen && pool_seen && !wr_busy;
  wire training_end = (idx_seen || cur_update) && dd_seen && gacc_seen && opt_seen && !wr_busy;
  wire select_end = select_parts_done && (upq_seen || upq_done) && !wr_busy;
  wire merge_end = dnl_seen && dfb_seen && !wr_busy;
  wire work_end = (state == J_RUN) && !gather_busy &&
      (cur_select ? select_end : cur_merge ? merge_end : cur_training ? training_end : gather_end);

  // An abort that stopped the bag list before its end fails the job. The
  // deduplicator reports its own abort, which covers UPDATE, and the MERGE
  // units report theirs.
  wire [15:0] bags_done = cur_backward ? dd_count : pool_count;
  // An LB BACKWARD whose gradient stream the abort cut short counts as well.
  wire aborted_early = job_abort && !cur_update && !cur_merge &&
      (cur_select || (bags_done < job_bags) || (cur_backward && gacc_fail));
  wire merge_failed = res_fail || cap_valid;
  wire [31:0] work_count = cur_select ? {16'd0, upq_count} :
      cur_merge ? (merge_failed ? 32'd0 : {11'd0, merge_count}) :
      cur_training ? {16'd0, dd_count} : {16'd0, pool_count};
  wire status_err_now = wc_ack_valid && wc_ack_err;
  wire ack_end = status_acked || wc_ack_valid;

  // FAILURE CAPTURE
  // The first failure of the job is kept, except that in BACKWARD and UPDATE a
  // row or state word write error replaces one of another kind, because only
  // its report names the row left undefined. Between write errors the first stays.
  wire cap_take = cap_valid && (!res_fail || (cap_row_write && !res_write));

  // The index fetcher's failure only reaches the report at its done, which
  // waits for the pooling unit to take the bags before it.
  assign job_failed = (res_fail || idx_fail) && (state == J_RUN);

  // STATUS BLOCK
  wire [31:0] status_word = {1'b1, 19'd0, cur_op, res_code};
  wire [127:0] status_block = {status_word, res_lookup, res_count, {8'd0, res_item}};
  wire status_data_taken = wc_dat_valid && wc_dat_ready;
  wire status_req_taken = wc_req_valid && wc_req_ready;
  wire status_last = (status_beat == STATUS_BEATS[SBEAT_W-1:0] - 1'b1);
  wire status_sent = (status_req_done || status_req_taken) &&
      (status_dat_done || (status_data_taken && status_last));

  assign wc_req_addr = {cur_entry, STATUS_OFFSET[5:0]};
  assign wc_req_bytes = STATUS_BYTES[8:0];
  assign wc_req_item = res_item;
  assign wc_req_more = 1'b0;
  assign wc_req_barrier = 1'b1;
  assign wc_dat_data = status_block[status_beat*BUS_W+:BUS_W];
  assign wc_dat_last = status_last;

  // JOB CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= J_IDLE;
      st_cmd_cons     <= 16'd0;
      st_halted       <= 1'b0;
      cur_op          <= 4'd0;
      cur_entry       <= 26'd0;
      cur_irq         <= 1'b0;
      abort_pending   <= 1'b0;
      idx_seen        <= 1'b0;
      dd_seen         <= 1'b0;
      gacc_seen       <= 1'b0;
      opt_seen        <= 1'b0;
      gacc_claim      <= 1'b0;
      pool_seen       <= 1'b0;
      dfb_seen        <= 1'b0;
      topk_seen       <= 1'b0;
      pkt_seen        <= 1'b0;
      upq_seen        <= 1'b0;
      dnl_seen        <= 1'b0;
      merge_count     <= 21'd0;
      res_fail        <= 1'b0;
      res_code        <= LDM_ST_OK;
      res_item        <= 24'd0;
      res_count       <= 32'd0;
      res_lookup      <= 32'd0;
      res_bus         <= 1'b0;
      res_write       <= 1'b0;
      res_client      <= {LDM_CLIW{1'b0}};
      res_addr        <= 32'd0;
      job_go          <= 1'b0;
      job_op          <= 4'd0;
      job_abort       <= 1'b0;
      job_stop        <= 1'b0;
      job_rd_active   <= {NRC{1'b0}};
      wr_err_clear    <= 1'b0;
      fetch_start     <= 1'b0;
      fetch_index     <= 16'd0;
      discard         <= 1'b0;
      fence_start     <= 1'b0;
      wc_req_valid    <= 1'b0;
      wc_dat_valid    <= 1'b0;
      status_req_done <= 1'b0;
      status_dat_done <= 1'b0;
      status_beat     <= {SBEAT_W{1'b0}};
      status_acked    <= 1'b0;
      irq_set_done    <= 1'b0;
      irq_set_error   <= 1'b0;
      st_err_code     <= LDM_ST_OK;
      st_err_tag      <= 32'd0;
      st_err_addr     <= 32'd0;
      st_err_count    <= 16'd0;
    end else begin
      job_go        <= 1'b0;
      wr_err_clear  <= 1'b0;
      fetch_start   <= 1'b0;
      discard       <= 1'b0;
      fence_start   <= 1'b0;
      irq_set_done  <= 1'b0;
      irq_set_error <= 1'b0;

      // SELECT_PACK REPORTS
      if (cur_select && dfb_done) res_lookup[20:0] <= dfb_nan;
      if (cur_select && topk_done) res_lookup[26:24] <= topk_passes;
      if (upq_done) upq_seen <= 1'b1;

      // READ AHEAD
      if (prefetch && !fetch_start) begin
        fetch_start <= 1'b1;
        fetch_index <= cons_next;
      end

      case (state)
        J_IDLE: begin
          if (cfg_resume && st_halted) begin
            st_halted <= 1'b0;
          end else if (fe_ready) begin
            discard <= 1'b1;
          end else if (ring_open && st_pending && fe_idle && !fetch_start) begin
            fetch_start   <= 1'b1;
            fetch_index   <= st_cmd_cons;
            abort_pending <= 1'b0;
            state         <= J_FETCH;
          end
        end

        J_FETCH: begin
          if (cfg_abort) abort_pending <= 1'b1;
        end

        // The stop falls, or is never raised, once the SELECT_PACK units have
        // ended, so that the producer index is still published after a bus error.
        J_RUN: begin
          if (idx_done) idx_seen <= 1'b1;
          if (dd_done) dd_seen <= 1'b1;
          if (gacc_done) gacc_seen <= 1'b1;
          if (opt_done) opt_seen <= 1'b1;
          if (pool_done) pool_seen <= 1'b1;
          if (dfb_done) dfb_seen <= 1'b1;
          if (topk_done) topk_seen <= 1'b1;
          if (pkt_done) pkt_seen <= 1'b1;
          if (dnl_done) begin
            dnl_seen    <= 1'b1;
            merge_count <= dnl_count;
          end
          if (cfg_abort) job_abort <= 1'b1;
          if (cur_select && select_parts_now) job_stop <= 1'b0;
          else if (stop_event) job_stop <= 1'b1;
          if (cap_take) begin
            res_fail   <= 1'b1;
            res_code   <= cap_code;
            res_item   <= cap_item;
            res_bus    <= cap_bus;
            res_write  <= cap_write;
            res_client <= cap_client;
            res_addr   <= cap_addr;
            gacc_claim <= cap_gradient;
            if (cap_packet) res_lookup <= {24'd0, dnl_reason};
          end

          // The accumulator names the failing bag and request at its done.
          if (gacc_claim && gacc_done && gacc_fail && !cap_take) begin
            res_item <= gacc_item;
            res_addr <= gacc_addr;
          end
          if (work_end) begin
            res_count <= work_count;
            if (cur_backward) res_lookup <= {27'd0, dd_lookup};
            // A failed SELECT_PACK reports no NaN count and no passes, because
            // its selection is incomplete.
            if (cur_select && (res_fail || cap_valid || aborted_early)) res_lookup <= 32'd0;
            if (!res_fail && !cap_valid && aborted_early) begin
              res_fail <= 1'b1;
              res_code <= LDM_ST_ABORTED;
            end
            job_abort     <= 1'b0;
            job_stop      <= 1'b0;
            job_rd_active <= {NRC{1'b0}};
            wc_req_valid  <= 1'b1;
            wc_dat_valid  <= 1'b1;
            state         <= J_STATUS;
          end
        end

        J_FENCE: begin
          if (cfg_abort) job_abort <= 1'b1;
          if (fence_done) begin
            res_count <= fence_count;
            if (fence_code != LDM_ST_OK) begin
              res_fail <= 1'b1;
              res_code <= fence_code;
              if (fence_code == LDM_ST_READ_ERROR) begin
                res_bus    <= 1'b1;
                res_client <= LDM_RC_CMD[LDM_CLIW-1:0];
                res_addr   <= job_desc[LDM_JD_FN_ADDR*32+:32];
              end
            end
            job_abort    <= 1'b0;
            wc_req_valid <= 1'b1;
            wc_dat_valid <= 1'b1;
            state        <= J_STATUS;
          end
        end

        J_STATUS: begin
          if (status_req_taken) begin
            wc_req_valid    <= 1'b0;
            status_req_done <= 1'b1;
          end
          if (status_data_taken) begin
            status_beat <= status_beat + 1'b1;
            if (status_last) begin
              wc_dat_valid    <= 1'b0;
              status_dat_done <= 1'b1;
            end
          end
          if (status_sent) begin
            status_req_done <= 1'b0;
            status_dat_done <= 1'b0;
            status_beat     <= {SBEAT_W{1'b0}};
            state           <= J_ACK;
          end
        end

        // A failed status write replaces any earlier failure of the job.
        J_ACK: begin
          if (wc_ack_valid) status_acked <= 1'b1;
          if (status_err_now) begin
            res_fail   <= 1'b1;
            res_code   <= LDM_ST_WRITE_ERROR;
            res_bus    <= 1'b1;
            res_write  <= 1'b1;
            res_client <= LDM_WC_CMD[LDM_CLIW-1:0];
            res_addr   <= wc_req_addr;
          end
          if (ack_end) begin
            irq_set_done  <= !res_fail && !status_err_now && cur_irq;
            irq_set_error <= res_fail || status_err_now;
            status_acked  <= 1'b0;
            state         <= J_DONE;
          end
        end

        // The register block reads the job's opcode and ring index in this
        // cycle. The consumer index, the halt and the ERR registers change at its end.
        J_DONE: begin
          st_cmd_cons <= cons_next;
          if (res_fail) begin
            st_halted    <= 1'b1;
            st_err_code  <= res_code;
            st_err_tag   <= {res_bus, res_write, 2'b00, res_client, res_item};
            st_err_addr  <= res_addr;
            st_err_count <= wr_err_count;
          end
          if (!(next_open && (next_fetched || next_in_flight)) && !fe_idle) begin
            discard <= 1'b1;
          end
          if (next_open && next_in_flight) begin
            state <= J_FETCH;
          end else if (!start_entry) begin
            state <= J_IDLE;
          end
          abort_pending <= 1'b0;
        end

        default: state <= J_IDLE;
      endcase

      // ENTRY START
      if (start_entry) begin
        cur_op        <= fe_op;
        cur_entry     <= fe_entry;
        cur_irq       <= fe_irq;
        wr_err_clear  <= 1'b1;
        idx_seen      <= 1'b0;
        dd_seen       <= 1'b0;
        gacc_seen     <= 1'b0;
        opt_seen      <= 1'b0;
        gacc_claim    <= 1'b0;
        pool_seen     <= 1'b0;
        dfb_seen      <= 1'b0;
        topk_seen     <= 1'b0;
        pkt_seen      <= 1'b0;
        upq_seen      <= 1'b0;
        dnl_seen      <= 1'b0;
        res_lookup    <= 32'd0;
        res_fail      <= !fe_ok;
        res_code      <= fe_verdict;
        res_item      <= 24'd0;
        res_count     <= 32'd0;
        res_bus       <= (fe_code == LDM_ST_READ_ERROR);
        res_write     <= 1'b0;
        res_client    <= LDM_RC_CMD[LDM_CLIW-1:0];
        res_addr      <= (fe_code == LDM_ST_READ_ERROR) ? fe_err_addr : 32'd0;
        abort_pending <= 1'b0;
        if (!fe_ok || ((fe_op == LDM_OP_FENCE) && !fe_wait)) begin
          wc_req_valid <= 1'b1;
          wc_dat_valid <= 1'b1;
          state        <= J_STATUS;
        end else begin
          job_go    <= 1'b1;
          job_op    <= fe_op;
          job_abort <= abort_now;
          if (fe_op == LDM_OP_FENCE) begin
            fence_start <= 1'b1;
            state       <= J_FENCE;
          end else if (fe_op == LDM_OP_SELECT_PACK) begin
            job_rd_active <= (ONE_CLIENT << LDM_RC_CUR) | (ONE_CLIENT << LDM_RC_SNAP) |
                (ONE_CLIENT << LDM_RC_RES);
            state <= J_RUN;
          end else if (fe_op == LDM_OP_MERGE) begin
            job_rd_active <= (ONE_CLIENT << LDM_RC_SNAP) | (ONE_CLIENT << LDM_RC_DNL);
            state <= J_RUN;
          end else if (fe_op == LDM_OP_BACKWARD) begin
            job_rd_active <= (ONE_CLIENT << LDM_RC_BAG) | (ONE_CLIENT << LDM_RC_GRAD) |
                (ONE_CLIENT << LDM_RC_OROW) | fe_state_client;
            state <= J_RUN;
          end else if (fe_op == LDM_OP_UPDATE) begin
            job_rd_active <= (ONE_CLIENT << LDM_RC_OROW) | fe_state_client;
            state <= J_RUN;
          end else begin
            job_rd_active <= (ONE_CLIENT << LDM_RC_BAG) | (ONE_CLIENT << LDM_RC_ROW);
            state <= J_RUN;
          end
        end
      end
    end
  end

  // JOB DESCRIPTORS
  // Data only, because units read them after job_go and nothing reads them earlier.
  wire go_now = start_entry && fe_ok && !((fe_op == LDM_OP_FENCE) && !fe_wait);

  always @(posedge clk) begin
    if (go_now) begin
      job_desc  <= fe_desc;
      job_tdesc <= fe_tdesc;
    end
  end

  // GRADIENT STREAM FLUSH
  // Every failed LB BACKWARD sets the flush as the job ends, together with
  // the halt, and only software clears it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_flush <= 1'b0;
    end else if (GRAD_STREAM && (state == J_DONE) && res_fail && (cur_op == LDM_OP_BACKWARD)) begin
      st_flush <= 1'b1;
    end else if (cfg_flush_end) begin
      st_flush <= 1'b0;
    end
  end

  // STATUS AND CLOCK
  assign st_busy  = (state != J_IDLE);
  assign st_live  = st_busy && (state != J_FETCH);
  assign st_fence = fence_waiting;
  assign st_op    = st_live ? cur_op : 4'd0;
  assign cmd_busy = st_busy || !fe_idle || fetch_start || discard;

  // DESCRIPTOR FETCH
  ldm_cmd_fetch #(
      .BUS_W        (BUS_W),
      .POOLED_OUT   (POOLED_OUT),
      .INT_OPTIMIZER(INT_OPTIMIZER),
      .JOBS         (JOBS)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch_start   (fetch_start),
      .fetch_index   (fetch_index),
      .fetch_addr    (entry_addr(cfg_cmd_base, fetch_index, ring_mask)),
      .cfg_tdesc_base(cfg_tdesc_base),
      .cfg_upq_slot  (cfg_upq_slot),
      .take          (take),
      .discard       (discard),
      .poll_start    (poll_start),
      .poll_addr     (poll_addr),
      .poll_done     (poll_done),
      .poll_word     (poll_word),
      .poll_err      (poll_err),
      .fe_idle       (fe_idle),
      .fe_ready      (fe_ready),
      .fe_index      (fe_index),
      .fe_entry      (fe_entry),
      .fe_desc       (fe_desc),
      .fe_tdesc      (fe_tdesc),
      .fe_code       (fe_code),
      .fe_err_addr   (fe_err_addr),
      .fe_op_valid   (fe_op_valid),
      .rc_req_valid  (rc_req_valid),
      .rc_req_ready  (rc_req_ready),
      .rc_req_addr   (rc_req_addr),
      .rc_req_bytes  (rc_req_bytes),
      .rc_rsp_valid  (rc_rsp_valid),
      .rc_rsp_ready  (rc_rsp_ready),
      .rc_rsp_data   (rc_rsp_data),
      .rc_rsp_last   (rc_rsp_last),
      .rc_rsp_err    (rc_rsp_err)
  );

  // FENCE POLLER
  ldm_cmd_fence u_fence (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (fence_start),
      .addr      (job_desc[LDM_JD_FN_ADDR*32+:32]),
      .mask      (job_desc[LDM_JD_FN_MASK*32+:32]),
      .value     (job_desc[LDM_JD_FN_VALUE*32+:32]),
      .interval  (job_desc[LDM_JD_FN_INTERVAL*32+:24]),
      .limit     (job_desc[LDM_JD_FN_LIMIT*32+:24]),
      .abort_req (job_abort),
      .done      (fence_done),
      .code      (fence_code),
      .count     (fence_count),
      .waiting   (fence_waiting),
      .poll_start(poll_start),
      .poll_addr (poll_addr),
      .poll_done (poll_done),
      .poll_word (poll_word),
      .poll_err  (poll_err)
  );

endmodule
