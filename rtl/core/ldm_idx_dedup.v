// Deduplicator: tag store, slot allocation, eviction and the UPDATE flush order.
module ldm_idx_dedup (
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

    // LOOKUP STREAM
    input  wire        lk_valid,
    output reg         lk_ready,
    input  wire [15:0] lk_weight,
    input  wire [ 5:0] lk_count,
    input  wire        lk_first,
    input  wire        lk_last,
    input  wire        lk_empty,
    input  wire        lk_end,
    input  wire [15:0] lk_bag,
    // The position comes from the bag-relative count and the row from lk_row.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [23:0] lk_pos,
    input  wire [31:0] lk_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [15:0] lk_row,

    // GRADIENT REQUESTS
    output wire        gq_valid,
    input  wire        gq_ready,
    output wire [15:0] gq_bag,

    // GRADIENT ARRIVALS
    input wire gr_valid,
    input wire gr_err,

    // SLOT OPERATIONS
    output reg         so_valid,
    input  wire        so_ready,
    output reg         so_kind,
    output reg  [ 7:0] so_slot,
    output reg  [15:0] so_row,
    output reg         so_first,
    output reg         so_flush,
    output reg  [15:0] so_weight,
    output reg  [ 5:0] so_count,
    output reg  [15:0] so_bag,
    output reg  [ 4:0] so_pos,
    output reg         so_last,
    output reg         so_end,

    // SLOT FREES
    input wire       sf_valid,
    input wire [7:0] sf_slot,
    input wire       sf_ok,

    // STATUS
    output reg  [15:0] dd_count,
    output reg  [ 4:0] dd_lookup,
    output reg         dd_slots_busy,
    output reg  [ 2:0] dd_table,
    output wire        dd_table_valid,

    // REPORT
    output reg         dd_done,
    output reg         dd_fail,
    output reg  [ 7:0] dd_code,
    output wire [23:0] dd_item,
    output wire        dd_busy,
    output wire        dd_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  localparam integer NWAY = 4;
  localparam integer NSET = 64;
  localparam integer NSLOT = NWAY * NSET;
  localparam integer SETW = 6;
  localparam integer SLOTW = 8;

  localparam integer Q_DEPTH = 32;  // lookup queue, one full bag
  localparam integer Q_CNTW = 6;
  localparam integer GQ_DEPTH = 4;
  localparam integer GQ_CNTW = 3;
  localparam integer RQ_DEPTH = 4;  // compare results waiting for the action stage
  localparam integer RQ_PTRW = 2;
  localparam integer RQ_CNTW = 3;
  localparam integer CREDW = 4;

  // LOOKUP QUEUE ENTRY
  localparam integer Q_ROW = 0;
  localparam integer Q_WEIGHT = 16;
  localparam integer Q_COUNT = 32;
  localparam integer Q_BAG = 38;
  localparam integer Q_POS = 54;
  localparam integer Q_LAST = 59;
  localparam integer Q_GRAD = 60;  // first lookup of the bag to apply, needs its gradient
  localparam integer Q_NOP = 61;  // empty bag or skipped position, carries no lookup
  localparam integer Q_END = 62;
  localparam integer Q_W = 63;

  // SET HASH WIDTHS
  localparam [1:0] SETS_64 = 2'd0;
  localparam [1:0] SETS_32 = 2'd1;
  localparam [1:0] SETS_16 = 2'd2;

  // ACTIONS
  localparam [1:0] ACT_HIT = 2'd0;
  localparam [1:0] ACT_ALLOC = 2'd1;
  localparam [1:0] ACT_EVICT = 2'd2;
  localparam [1:0] ACT_PASS = 2'd3;  // no lookup: skipped entry or end of job

  // ACTION STATES
  localparam [1:0] A_RUN = 2'd0;
  localparam [1:0] A_WAIT = 2'd1;  // victim read out, waiting for its free
  localparam [1:0] A_FILL = 2'd2;  // victim freed, way goes to the new row

  // SET HASH
  function [SETW-1:0] set_of;
    input [15:0] row;
    input [1:0] sets;
    begin
      case (sets)
        SETS_32: set_of = {1'b0, row[4:0] ^ row[9:5] ^ row[14:10] ^ {4'b0000, row[15]}};
        SETS_16: set_of = {2'b00, row[3:0] ^ row[7:4] ^ row[11:8] ^ row[15:12]};
        default: set_of = row[5:0] ^ row[11:6] ^ {2'b00, row[15:12]};
      endcase
    end
  endfunction

  // LOWEST SET BIT
  function [1:0] lowest4;
    input [NWAY-1:0] bits;
    begin
      lowest4 = bits[0] ? 2'd0 : bits[1] ? 2'd1 : bits[2] ? 2'd2 : {bits[3], bits[3]};
    end
  endfunction

  // JOB CONFIGURATION
  wire        bwd_go = job_go && (job_op == LDM_OP_BACKWARD);
  wire        upd_go = job_go && (job_op == LDM_OP_UPDATE);
  wire [ 7:0] desc_dim = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
  wire [15:0] desc_start = job_desc[LDM_JD_START*32+:16];
  wire [ 4:0] desc_start_lookup = job_desc[LDM_JD_START*32+16+:5];
  wire [ 2:0] desc_table = job_desc[LDM_JD_CTRL*32+LDM_CTRL_TABLE_LSB+:LDM_CTRL_TABLE_W];

  reg         bwd_active;
  reg         upd_active;
  reg  [ 1:0] cfg_sets;
  reg  [15:0] cfg_start_bag;
  reg  [ 4:0] cfg_start_lookup;
  reg  [ 2:0] cfg_table;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sets         <= SETS_64;
      cfg_start_bag    <= 16'd0;
      cfg_start_lookup <= 5'd0;
      cfg_table        <= 3'd0;
    end else if (bwd_go || upd_go) begin
      cfg_sets         <= (desc_dim <= 8'd32) ? SETS_64 : (desc_dim <= 8'd64) ? SETS_32 : SETS_16;
      cfg_start_bag    <= desc_start;
      cfg_start_lookup <= desc_start_lookup;
      cfg_table        <= desc_table;
    end
  end

  // TAG STORE FLOPS
  reg [NSLOT-1:0] way_valid;
  reg [1:0] set_ptr[0:NSET-1];

  // Sticky halts. A stop ends the job at the next lookup, an abort at the
  // next bag that has not started.
  reg stop_q;
  reg abort_q;

  // INTAKE
  reg [4:0] in_pos_q;
  reg in_started_q;
  reg in_end_seen;

  wire lk_take = lk_valid && lk_ready;
  wire [4:0] in_pos = lk_first ? 5'd0 : in_pos_q;
  wire in_started = lk_first ? 1'b0 : in_started_q;
  wire in_skip = (lk_bag == cfg_start_bag) && (in_pos < cfg_start_lookup);
  wire in_nop = !lk_end && (lk_empty || in_skip);
  wire in_apply = !lk_end && !in_nop;
  wire in_grad = in_apply && !in_started;
  wire in_last = lk_last || lk_empty;

  wire [Q_W-1:0] in_entry = {
    lk_end, in_nop, in_grad, in_last, in_pos, lk_bag, lk_count, lk_weight, lk_row
  };

  // The gradient of a bag that will never start is not fetched.
  wire gq_push = lk_take && in_grad && !job_abort && !stop_q && !abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pos_q     <= 5'd0;
      in_started_q <= 1'b0;
      in_end_seen  <= 1'b0;
    end else if (bwd_go) begin
      in_pos_q     <= 5'd0;
      in_started_q <= 1'b0;
      in_end_seen  <= 1'b0;
    end else if (lk_take) begin
      in_pos_q     <= in_pos + 5'd1;
      in_started_q <= in_started || in_apply;
      if (lk_end) in_end_seen <= 1'b1;
    end
  end

  // QUEUES
  wire [    Q_W-1:0] q_head;
  wire [ Q_CNTW-1:0] q_count;
  wire               q_empty;
  wire               q_pop;
  wire [GQ_CNTW-1:0] gq_count;
  wire               gq_empty;
  wire               gq_pop = gq_valid && gq_ready;

  // Levels and flags read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire               q_full;
  wire               gq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  ldm_idx_fifo #(
      .WIDTH    (Q_W),
      .DEPTH    (Q_DEPTH),
      .HEAD_FLOP(1)
  ) u_lookup_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (bwd_go),
      .push_count(lk_take),
      .push_data (in_entry),
      .pop       (q_pop),
      .head      (q_head),
      .count     (q_count),
      .empty     (q_empty),
      .full      (q_full)
  );

  ldm_idx_fifo #(
      .WIDTH    (16),
      .DEPTH    (GQ_DEPTH),
      .HEAD_FLOP(1)
  ) u_grad_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (bwd_go),
      .push_count(gq_push),
      .push_data (lk_bag),
      .pop       (gq_pop),
      .head      (gq_bag),
      .count     (gq_count),
      .empty     (gq_empty),
      .full      (gq_full)
  );

  assign gq_valid = !gq_empty;

  // Ready is registered, so it reserves room for a push in the next cycle.
  // A halted job pushes no gradient request, so its intake no longer waits
  // for the accumulator to take the queued ones.
  wire [Q_CNTW:0] q_count_next = {1'b0, q_count} + {{Q_CNTW{1'b0}}, lk_take} -
      {{Q_CNTW{1'b0}}, q_pop};
  wire [GQ_CNTW:0] gq_count_next = {1'b0, gq_count} + {{GQ_CNTW{1'b0}}, gq_push} -
      {{GQ_CNTW{1'b0}}, gq_pop};
  wire intake_open = bwd_active && !(lk_take && lk_end) && !in_end_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_ready <= 1'b0;
    end else begin
      lk_ready <= !bwd_go && intake_open && (q_count_next < Q_DEPTH[Q_CNTW:0]) &&
          (stop_q || abort_q || (gq_count_next < GQ_DEPTH[GQ_CNTW:0]));
    end
  end

  // GRADIENT CREDITS
  reg  [CREDW-1:0] grad_credit;
  wire             credit_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_credit <= {CREDW{1'b0}};
    end else if (bwd_go) begin
      grad_credit <= {CREDW{1'b0}};
    end else begin
      grad_credit <= grad_credit + {{(CREDW - 1) {1'b0}}, gr_valid && !gr_err} -
          {{(CREDW - 1) {1'b0}}, credit_take};
    end
  end

  // TAG PIPELINE, ISSUE
  reg                 t1_valid;
  reg                 t1_look;
  reg  [     Q_W-1:0] t1_tok;
  reg  [    SETW-1:0] t1_set;
  reg  [    NWAY-1:0] t1_vmask;
  reg                 t2_valid;
  reg                 t2_look;
  reg  [     Q_W-1:0] t2_tok;
  reg  [    SETW-1:0] t2_set;
  reg  [    NWAY-1:0] t2_vmask;

  reg  [ RQ_CNTW-1:0] rq_count;
  reg  [ RQ_PTRW-1:0] rq_rd;
  reg  [ RQ_PTRW-1:0] rq_wr;
  reg  [     Q_W-1:0] rq_tok   [0:RQ_DEPTH-1];
  reg  [    SETW-1:0] rq_set   [0:RQ_DEPTH-1];
  reg  [         1:0] rq_act   [0:RQ_DEPTH-1];
  reg  [         1:0] rq_way   [0:RQ_DEPTH-1];
  reg  [        15:0] rq_victim[0:RQ_DEPTH-1];
  wire [RQ_DEPTH-1:0] rq_live;

  genvar rq_index;
  generate
    for (rq_index = 0; rq_index < RQ_DEPTH; rq_index = rq_index + 1) begin : g_rq_live
      wire [RQ_PTRW-1:0] age = rq_index[RQ_PTRW-1:0] - rq_rd;
      assign rq_live[rq_index] = ({1'b0, age} < rq_count) && (rq_act[rq_index] != ACT_PASS);
    end
  endgenerate

  wire               head_valid = !q_empty;
  wire               head_end = q_head[Q_END];
  wire               head_nop = q_head[Q_NOP];
  wire               head_grad = q_head[Q_GRAD];
  wire    [SETW-1:0] head_set = set_of(q_head[Q_ROW+:16], cfg_sets);
  wire    [NWAY-1:0] head_vmask = way_valid[head_set*NWAY+:NWAY];

  // A lookup waits while its set is read, compared or waiting to be written,
  // so it reads only after the write of an older lookup has landed.
  reg                set_busy;
  integer            busy_index;
  always @(*) begin
    set_busy = (t1_valid && t1_look && (t1_set == head_set)) ||
        (t2_valid && t2_look && (t2_set == head_set));
    for (busy_index = 0; busy_index < RQ_DEPTH; busy_index = busy_index + 1) begin
      if (rq_live[busy_index] && (rq_set[busy_index] == head_set)) set_busy = 1'b1;
    end
  end

  wire [RQ_CNTW:0] pipe_fill = {1'b0, rq_count} + {{RQ_CNTW{1'b0}}, t1_valid} +
      {{RQ_CNTW{1'b0}}, t2_valid};
  wire pipe_room = pipe_fill < RQ_DEPTH[RQ_CNTW:0];
  wire halted = stop_q || abort_q;
  wire abort_here = job_abort && (head_nop || head_grad);
  wire lookup_ready = !set_busy && (!head_grad || (grad_credit != {CREDW{1'b0}}));

  wire issue_token = bwd_active && head_valid && pipe_room &&
      (head_end || (!halted && !abort_here && (head_nop || lookup_ready)));
  wire issue_lookup = issue_token && !head_end && !head_nop;
  wire discard = bwd_active && head_valid && !head_end && (halted || abort_here);

  assign q_pop = issue_token || discard;
  assign credit_take = issue_lookup && head_grad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t1_look  <= 1'b0;
      t2_valid <= 1'b0;
      t2_look  <= 1'b0;
    end else begin
      t1_valid <= issue_token;
      t1_look  <= issue_lookup;
      t2_valid <= t1_valid;
      t2_look  <= t1_look;
    end
  end

  always @(posedge clk) begin
    if (issue_token) begin
      t1_tok   <= q_head;
      t1_set   <= head_set;
      t1_vmask <= head_vmask;
    end
    if (t1_valid) begin
      t2_tok   <= t1_tok;
      t2_set   <= t1_set;
      t2_vmask <= t1_vmask;
    end
  end

  // TAG RAMS
  // One RAM per way, and only valid ways are read, so no tag is read before
  // it has been written.
  wire [   NWAY-1:0] flush_rd;
  wire [   SETW-1:0] flush_set;
  wire               tag_write;
  wire [        1:0] tag_write_way;
  wire [   SETW-1:0] tag_write_set;
  wire [       15:0] tag_write_row;
  wire [NWAY*16-1:0] tag_rd_data;
  wire [   NWAY-1:0] tag_sel;

  genvar way;
  generate
    for (way = 0; way < NWAY; way = way + 1) begin : g_tag
      ldm_ram_2p #(
          .DEPTH(NSET),
          .WIDTH(16)
      ) u_tag (
          .clk    (clk),
          .wr_en  (tag_write && (tag_write_way == way)),
          .wr_addr(tag_write_set),
          .wr_data(tag_write_row),
          .rd_en  ((issue_lookup && head_vmask[way]) || flush_rd[way]),
          .rd_addr(upd_active ? flush_set : head_set),
          .rd_data(tag_rd_data[way*16+:16]),
          .sel    (tag_sel[way])
      );
    end
  endgenerate

  assign dd_ram_sel = |tag_sel;

  // COMPARE
  wire [15:0] t2_row = t2_tok[Q_ROW+:16];
  wire [NWAY-1:0] hit_vec;

  generate
    for (way = 0; way < NWAY; way = way + 1) begin : g_hit
      assign hit_vec[way] = t2_vmask[way] && (tag_rd_data[way*16+:16] == t2_row);
    end
  endgenerate

  wire [1:0] t2_ptr = set_ptr[t2_set];
  wire [1:0] cmp_act = !t2_look ? ACT_PASS : (|hit_vec) ? ACT_HIT :
      (t2_vmask != {NWAY{1'b1}}) ? ACT_ALLOC : ACT_EVICT;
  wire [1:0] cmp_way = (|hit_vec) ? lowest4(
      hit_vec
  ) : (t2_vmask != {NWAY{1'b1}}) ? lowest4(
      ~t2_vmask
  ) : t2_ptr;
  wire [15:0] cmp_victim = tag_rd_data[t2_ptr*16+:16];

  // ACTION STAGE
  reg [1:0] a_state;
  wire a_valid = (rq_count != {RQ_CNTW{1'b0}});
  wire [Q_W-1:0] a_tok = rq_tok[rq_rd];
  wire [SETW-1:0] a_set = rq_set[rq_rd];
  wire [1:0] a_act = rq_act[rq_rd];
  wire [1:0] a_way = rq_way[rq_rd];
  wire [15:0] a_victim = rq_victim[rq_rd];
  wire [SLOTW-1:0] a_slot = {a_set, a_way};
  wire a_end = a_tok[Q_END];
  wire a_last = a_tok[Q_LAST];
  wire [15:0] a_bag = a_tok[Q_BAG+:16];
  wire [4:0] a_pos = a_tok[Q_POS+:5];
  wire so_free = !so_valid || so_ready;

  wire run = (a_state == A_RUN) && a_valid;
  wire run_end = run && (a_act == ACT_PASS) && a_end && so_free;
  wire run_nop = run && (a_act == ACT_PASS) && !a_end;
  wire run_cancel = run && (a_act != ACT_PASS) && stop_q;
  wire run_hit = run && (a_act == ACT_HIT) && !stop_q && so_free;
  wire run_alloc = run && (a_act == ACT_ALLOC) && !stop_q && so_free;
  wire run_evict = run && (a_act == ACT_EVICT) && !stop_q && so_free;
  wire wait_free = (a_state == A_WAIT) && sf_valid;
  wire fill_cancel = (a_state == A_FILL) && stop_q;
  wire fill_alloc = (a_state == A_FILL) && !stop_q && so_free;
  wire wait_drop = wait_free && (!sf_ok || stop_q || job_stop);

  wire applied = run_hit || run_alloc || fill_alloc;
  wire allocate = run_alloc || fill_alloc;
  wire       rq_pop = run_end || run_nop || run_cancel || run_hit || run_alloc || fill_cancel ||
      fill_alloc || wait_drop;
  wire rq_push = t2_valid;

  assign tag_write     = allocate;
  assign tag_write_way = a_way;
  assign tag_write_set = a_set;
  assign tag_write_row = a_tok[Q_ROW+:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_state <= A_RUN;
    end else if (bwd_go) begin
      a_state <= A_RUN;
    end else begin
      case (a_state)
        A_RUN:   if (run_evict) a_state <= A_WAIT;
        A_WAIT: begin
          if (wait_drop) a_state <= A_RUN;
          else if (wait_free) a_state <= A_FILL;
        end
        A_FILL:  if (fill_cancel || fill_alloc) a_state <= A_RUN;
        default: a_state <= A_RUN;
      endcase
    end
  end

  // RESULT QUEUE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_count <= {RQ_CNTW{1'b0}};
      rq_rd    <= {RQ_PTRW{1'b0}};
      rq_wr    <= {RQ_PTRW{1'b0}};
    end else if (bwd_go) begin
      rq_count <= {RQ_CNTW{1'b0}};
      rq_rd    <= {RQ_PTRW{1'b0}};
      rq_wr    <= {RQ_PTRW{1'b0}};
    end else begin
      if (rq_push) rq_wr <= rq_wr + 1'b1;
      if (rq_pop) rq_rd <= rq_rd + 1'b1;
      rq_count <= rq_count + {{(RQ_CNTW - 1) {1'b0}}, rq_push} - {{(RQ_CNTW - 1) {1'b0}}, rq_pop};
    end
  end

  // The action field is reset so that stale entries never look live.
  integer rq_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rq_reset = 0; rq_reset < RQ_DEPTH; rq_reset = rq_reset + 1) begin
        rq_act[rq_reset] <= ACT_PASS;
      end
    end else if (rq_push) begin
      rq_act[rq_wr] <= cmp_act;
    end
  end

  always @(posedge clk) begin
    if (rq_push) begin
      rq_tok[rq_wr]    <= t2_tok;
      rq_set[rq_wr]    <= t2_set;
      rq_way[rq_wr]    <= cmp_way;
      rq_victim[rq_wr] <= cmp_victim;
    end
  end

  // UPDATE FLUSH
  wire       upd_free = upd_active && sf_valid;
  wire       f_emit;
  wire [7:0] f_slot;
  wire       f_end;
  wire       f_finish;
  wire       f_cut;

  ldm_idx_dedup_flush u_flush (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (upd_go),
      .halt     (stop_q || job_stop || job_abort),
      .abort    (job_abort),
      .way_valid(way_valid),
      .tag_rd   (flush_rd),
      .tag_set  (flush_set),
      .so_valid (so_valid),
      .so_free  (so_free),
      .emit     (f_emit),
      .emit_slot(f_slot),
      .emit_end (f_end),
      .sf_valid (upd_free),
      .sf_ok    (sf_ok),
      .finish   (f_finish),
      .cut      (f_cut)
  );

  // SLOT OPERATION REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      so_valid <= 1'b0;
      so_kind <= 1'b0;
      so_slot <= {SLOTW{1'b0}};
      so_row <= 16'd0;
      so_first <= 1'b0;
      so_flush <= 1'b0;
      so_weight <= 16'd0;
      so_count <= 6'd0;
      so_bag <= 16'd0;
      so_pos <= 5'd0;
      so_last <= 1'b0;
      so_end <= 1'b0;
    end else begin
      if (so_ready) so_valid <= 1'b0;
      if (applied) begin
        so_valid  <= 1'b1;
        so_kind   <= 1'b0;
        so_slot   <= a_slot;
        so_row    <= a_tok[Q_ROW+:16];
        so_first  <= allocate;
        so_flush  <= 1'b0;
        so_weight <= a_tok[Q_WEIGHT+:16];
        so_count  <= a_tok[Q_COUNT+:6];
        so_bag    <= a_bag;
        so_pos    <= a_pos;
        so_last   <= a_last;
        so_end    <= 1'b0;
      end else if (run_evict) begin
        so_valid <= 1'b1;
        so_kind  <= 1'b1;
        so_slot  <= a_slot;
        so_row   <= a_victim;
        so_first <= 1'b0;
        so_flush <= 1'b0;
        so_last  <= 1'b0;
        so_end   <= 1'b0;
      end else if (f_emit) begin
        so_valid <= 1'b1;
        so_kind  <= 1'b1;
        so_slot  <= f_slot;
        so_row   <= tag_rd_data[f_slot[1:0]*16+:16];
        so_first <= 1'b0;
        so_flush <= 1'b1;
        so_last  <= 1'b0;
        so_end   <= 1'b0;
      end else if (run_end || f_end) begin
        so_valid <= 1'b1;
        so_kind  <= 1'b0;
        so_first <= 1'b0;
        so_flush <= 1'b0;
        so_last  <= 1'b0;
        so_end   <= 1'b1;
      end
    end
  end

  // VALID BITS AND POINTERS
  wire                evict_free = wait_free && sf_ok;
  wire                clear_valid = evict_free || (upd_free && sf_ok);
  wire    [SLOTW-1:0] clear_slot = upd_active ? sf_slot : a_slot;
  integer             ptr_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_valid <= {NSLOT{1'b0}};
      for (ptr_index = 0; ptr_index < NSET; ptr_index = ptr_index + 1) begin
        set_ptr[ptr_index] <= 2'd0;
      end
    end else begin
      if (clear_valid) way_valid[clear_slot] <= 1'b0;
      if (allocate) way_valid[a_slot] <= 1'b1;
      if (upd_go) begin
        for (ptr_index = 0; ptr_index < NSET; ptr_index = ptr_index + 1) begin
          set_ptr[ptr_index] <= 2'd0;
        end
      end else if (evict_free) begin
        set_ptr[a_set] <= set_ptr[a_set] + 2'd1;
      end
    end
  end

  // TABLE AND SLOT STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_slots_busy <= 1'b0;
      dd_table      <= 3'd0;
    end else begin
      dd_slots_busy <= |way_valid;
      if (allocate) dd_table <= cfg_table;
    end
  end

  assign dd_table_valid = dd_slots_busy;

  // HALTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q  <= 1'b0;
      abort_q <= 1'b0;
    end else if (bwd_go || upd_go) begin
      stop_q  <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      if (job_stop || (gr_valid && gr_err) || (wait_free && !sf_ok)) stop_q <= 1'b1;
      if (bwd_active && head_valid && !head_end && !halted && abort_here) abort_q <= 1'b1;
    end
  end

  // PROGRESS
  // BACKWARD counts the first lookup not applied, UPDATE the slots freed.
  wire prog_step = applied || (run_nop && !stop_q && a_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_count  <= 16'd0;
      dd_lookup <= 5'd0;
    end else if (bwd_go) begin
      dd_count  <= desc_start;
      dd_lookup <= desc_start_lookup;
    end else if (upd_go) begin
      dd_count  <= 16'd0;
      dd_lookup <= 5'd0;
    end else if (prog_step) begin
      dd_count  <= a_last ? a_bag + 16'd1 : a_bag;
      dd_lookup <= a_last ? 5'd0 : a_pos + 5'd1;
    end else if (upd_free && sf_ok) begin
      dd_count <= dd_count + 16'd1;
    end
  end

  // JOB STATE
  reg  end_sent;
  wire bwd_finish = bwd_active && end_sent && !so_valid && gq_empty && (a_state == A_RUN);
  wire upd_finish = upd_active && f_finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bwd_active <= 1'b0;
      upd_active <= 1'b0;
      end_sent   <= 1'b0;
      dd_done    <= 1'b0;
      dd_fail    <= 1'b0;
      dd_code    <= LDM_ST_OK;
    end else begin
      dd_done <= bwd_finish || upd_finish;
      if (bwd_go || upd_go) begin
        bwd_active <= bwd_go;
        upd_active <= upd_go;
        end_sent   <= 1'b0;
        dd_fail    <= 1'b0;
        dd_code    <= LDM_ST_OK;
      end else begin
        if (run_end) end_sent <= 1'b1;
        if (bwd_finish) bwd_active <= 1'b0;
        if (upd_finish) upd_active <= 1'b0;
        if ((bwd_finish && abort_q) || (upd_finish && f_cut)) begin
          dd_fail <= 1'b1;
          dd_code <= LDM_ST_ABORTED;
        end
      end
    end
  end

  assign dd_item = 24'd0;
  assign dd_busy = bwd_active || upd_active || dd_done || so_valid || gq_valid;

endmodule
