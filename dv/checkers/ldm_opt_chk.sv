// Bound checker for the optimizer: client handshakes, write-back units and window, held rows, slot frees and queues.
module ldm_opt_chk #(
    parameter integer LANES  = 2,
    parameter integer BUS_W  = 32,
    parameter integer NENT   = 16,
    parameter integer ENT_W  = 4,
    parameter integer WINDOW = 8,
    parameter integer NHELD  = 8,
    parameter integer HELD_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire        go,
    input wire [ 3:0] job_op,
    input wire        job_abort,
    input wire        job_stop,
    input wire        active,
    input wire        wb_halt,
    input wire        end_seen,
    input wire [ 7:0] cfg_dim,
    input wire [ 7:0] cfg_groups,
    input wire [ 3:0] cfg_span_log,
    input wire        cfg_adagrad,
    input wire [31:0] cfg_state,

    input wire                ro_valid,
    input wire                ro_ready,
    input wire [        15:0] ro_row,
    input wire [         7:0] ro_slot,
    input wire                ro_first,
    input wire                ro_last,
    input wire                ro_end,
    input wire [LANES*32-1:0] ro_data,

    input wire       sf_valid,
    input wire [7:0] sf_slot,
    input wire       sf_ok,

    input wire        orow_req_valid,
    input wire        orow_req_ready,
    input wire [31:0] orow_req_addr,
    input wire [ 8:0] orow_req_bytes,
    input wire        orow_rsp_valid,
    input wire        orow_rsp_ready,
    input wire        orow_rsp_last,
    input wire        ostate_req_valid,
    input wire        ostate_req_ready,
    input wire [31:0] ostate_req_addr,
    input wire [ 8:0] ostate_req_bytes,
    input wire        ostate_rsp_valid,
    input wire        ostate_rsp_ready,
    input wire        ostate_rsp_last,

    input wire             orow_wreq_valid,
    input wire             orow_wreq_ready,
    input wire [     31:0] orow_wreq_addr,
    input wire [      8:0] orow_wreq_bytes,
    input wire [     23:0] orow_wreq_item,
    input wire             orow_wreq_more,
    input wire             orow_wreq_barrier,
    input wire             orow_wdat_valid,
    input wire             orow_wdat_ready,
    input wire [BUS_W-1:0] orow_wdat_data,
    input wire             orow_wdat_last,
    input wire             orow_wack_valid,
    input wire             orow_wack_err,
    input wire             orow_wack_drop,
    input wire             ostate_wreq_valid,
    input wire             ostate_wreq_ready,
    input wire [     31:0] ostate_wreq_addr,
    input wire [      8:0] ostate_wreq_bytes,
    input wire [     23:0] ostate_wreq_item,
    input wire             ostate_wreq_more,
    input wire             ostate_wreq_barrier,
    input wire             ostate_wdat_valid,
    input wire             ostate_wdat_ready,
    input wire [BUS_W-1:0] ostate_wdat_data,
    input wire             ostate_wdat_last,
    input wire             ostate_wack_valid,
    input wire             ostate_wack_err,
    input wire             ostate_wack_drop,
    input wire [ENT_W-1:0] row_ack_ent,
    input wire [ENT_W-1:0] state_ack_ent,

    input wire [ NENT-1:0] ent_valid,
    input wire             take_group,
    input wire             hd_last,
    input wire [      7:0] grp_index,
    input wire             decide,
    input wire             decide_write,
    input wire             wb_req_push,
    input wire             wb_req_room,
    input wire             wb_state_push,
    input wire             wb_state_room,
    input wire [LANES-1:0] lane_valid,
    input wire             wb_dat_room,
    input wire             launch,
    input wire             free_cut,
    input wire             comp_read,
    input wire             comp_rd_err,
    input wire [     15:0] comp_row,
    input wire             comp_held,
    input wire             alloc,
    input wire [ENT_W-1:0] alloc_ptr,
    input wire [     15:0] hd_row,
    input wire             held_hit,
    input wire             held_clear,
    input wire [   HELD_W:0] held_count,
    input wire             fail_valid,
    input wire [     15:0] fail_row,
    input wire             entries_left,
    input wire             row_soon,
    input wire [LANES-1:0] lane_last,

    input wire        opt_done,
    input wire        opt_fail,
    input wire [ 7:0] opt_code,
    input wire [23:0] opt_item,
    input wire [31:0] opt_addr,
    input wire        opt_busy
);

  `include "ldm_defs.vh"

  // The unit's clock is gated and stops during reset, so samples taken before
  // reset are stale until one edge has passed after it.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  localparam integer BUS_BYTES = BUS_W / 8;
  localparam integer SFQ = 64;  // rows from read-out to slot free, above NENT + 2
  localparam integer RQ = 64;  // row write requests whose data is not all sent

  wire ro_fire = ro_valid && ro_ready;
  wire row_rd_fire = orow_req_valid && orow_req_ready;
  wire st_rd_fire = ostate_req_valid && ostate_req_ready;
  wire row_rsp_fire = orow_rsp_valid && orow_rsp_ready;
  wire st_rsp_fire = ostate_rsp_valid && ostate_rsp_ready;
  wire row_wr_fire = orow_wreq_valid && orow_wreq_ready;
  wire st_wr_fire = ostate_wreq_valid && ostate_wreq_ready;
  wire row_dat_fire = orow_wdat_valid && orow_wdat_ready;
  wire st_dat_fire = ostate_wdat_valid && ostate_wdat_ready;

  // CHECKER STATE
  reg unit_open;
  reg [31:0] rows_read;  // row read requests not yet answered in full
  reg [31:0] states_read;
  reg [31:0] row_acks_owed;
  reg [31:0] state_acks_owed;
  reg [31:0] words_owed;
  reg [31:0] words_left;
  reg [31:0] req_words_q[0:RQ-1];
  reg req_more_q[0:RQ-1];
  reg [31:0] more_rows_begun;  // rows with a state word whose first data word has gone
  reg [31:0] states_taken;
  reg [31:0] more_rows_fired;  // row requests with a state word
  reg [31:0] state_dat_taken;
  reg [5:0] rq_head;
  reg [5:0] rq_tail;
  reg [7:0] sf_slots[0:SFQ-1];
  reg [6:0] sf_wr;
  reg [6:0] sf_rd;
  reg job_open;
  reg [31:0] rows_in;  // rows whose whole gradient is in the buffer
  reg [31:0] rows_decided;

  wire [31:0] req_words = ({23'd0, orow_wreq_bytes} + BUS_BYTES - 1) / BUS_BYTES;
  wire [31:0] expected_left = (words_left == 32'd0) ? req_words_q[rq_head] : words_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_open       <= 1'b0;
      rows_read       <= 32'd0;
      states_read     <= 32'd0;
      row_acks_owed   <= 32'd0;
      state_acks_owed <= 32'd0;
      words_owed      <= 32'd0;
      words_left      <= 32'd0;
      rq_head         <= 6'd0;
      rq_tail         <= 6'd0;
      sf_wr           <= 7'd0;
      sf_rd           <= 7'd0;
      job_open        <= 1'b0;
      rows_in         <= 32'd0;
      rows_decided    <= 32'd0;
      more_rows_begun <= 32'd0;
      states_taken    <= 32'd0;
      more_rows_fired <= 32'd0;
      state_dat_taken <= 32'd0;
    end else begin
      if (take_group && hd_last) rows_in <= rows_in + 32'd1;
      if (decide) rows_decided <= rows_decided + 32'd1;
      if (st_wr_fire) states_taken <= states_taken + 32'd1;
      if (row_wr_fire && orow_wreq_more) more_rows_fired <= more_rows_fired + 32'd1;
      if (st_dat_fire) state_dat_taken <= state_dat_taken + 32'd1;
      if (go) job_open <= 1'b1;
      else if (opt_done) job_open <= 1'b0;
      if (row_wr_fire) unit_open <= orow_wreq_more;
      else if (st_wr_fire) unit_open <= 1'b0;
      rows_read <= rows_read + {31'd0, row_rd_fire} - {31'd0, row_rsp_fire && orow_rsp_last};
      states_read <= states_read + {31'd0, st_rd_fire} - {31'd0, st_rsp_fire && ostate_rsp_last};
      row_acks_owed <= row_acks_owed + {31'd0, row_wr_fire} - {31'd0, orow_wack_valid};
      state_acks_owed <= state_acks_owed + {31'd0, st_wr_fire} - {31'd0, ostate_wack_valid};
      words_owed <= words_owed + (row_wr_fire ? req_words : 32'd0) - {31'd0, row_dat_fire};
      if (row_wr_fire) begin
        req_words_q[rq_tail] <= req_words;
        req_more_q[rq_tail]  <= orow_wreq_more;
        rq_tail              <= rq_tail + 6'd1;
      end
      if (row_dat_fire) begin
        if (words_left == 32'd0) begin
          if (req_more_q[rq_head]) more_rows_begun <= more_rows_begun + 32'd1;
          words_left <= req_words_q[rq_head] - 32'd1;
          rq_head    <= rq_head + 6'd1;
        end else words_left <= words_left - 32'd1;
      end
      if (ro_fire && ro_first && !ro_end) begin
        sf_slots[sf_wr[5:0]] <= ro_slot;
        sf_wr <= sf_wr + 7'd1;
      end
      if (sf_valid) sf_rd <= sf_rd + 7'd1;
    end
  end

  // READ CLIENTS
  a_row_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_req_valid && !orow_req_ready |=> orow_req_valid && $stable(
      {orow_req_addr, orow_req_bytes}
  ));
  a_state_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_req_valid && !ostate_req_ready |=> ostate_req_valid && $stable(
      {ostate_req_addr, ostate_req_bytes}
  ));
  a_row_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_req_valid |-> !orow_req_addr[0] && (orow_req_bytes == {cfg_dim, 1'b0}));
  a_state_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_req_valid |-> (ostate_req_addr[1:0] == 2'b00) &&
                   (ostate_req_bytes == 9'd4) && cfg_adagrad);
  a_row_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) row_rsp_fire |-> rows_read != 32'd0);
  a_state_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) st_rsp_fire |-> states_read != 32'd0);

  // READ-OUTS
  a_ro_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ro_valid && !ro_ready |=> ro_valid && $stable(
      {ro_row, ro_slot, ro_first, ro_last, ro_end, ro_data}
  ));
  a_ro_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ro_fire |-> job_open && !end_seen);
  a_group_in_row :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) take_group |-> grp_index < cfg_groups);
  a_row_fits_span :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   take_group |-> ({1'b0, grp_index} >> cfg_span_log) == 9'd0);
  // A row may enter the parameter pipeline before its gradient is in, but
  // it reaches the lanes only after its last group.
  a_decide_after_gradient :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) decide |-> rows_decided < rows_in);

  // WRITE-BACK UNITS
  a_row_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wreq_valid && !orow_wreq_ready |=> orow_wreq_valid && $stable(
      {orow_wreq_addr, orow_wreq_bytes, orow_wreq_item, orow_wreq_more}
  ));
  a_state_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_wreq_valid && !ostate_wreq_ready |=> ostate_wreq_valid && $stable(
      {ostate_wreq_addr, ostate_wreq_bytes, ostate_wreq_item}
  ));
  a_row_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wdat_valid && !orow_wdat_ready |=> orow_wdat_valid && $stable(
      {orow_wdat_data, orow_wdat_last}
  ));
  a_state_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_wdat_valid && !ostate_wdat_ready |=> ostate_wdat_valid && $stable(
      {ostate_wdat_data, ostate_wdat_last}
  ));
  a_row_wr_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wreq_valid |-> !orow_wreq_addr[0] && (orow_wreq_bytes == {cfg_dim, 1'b0}) &&
                   (orow_wreq_more == cfg_adagrad) && !orow_wreq_barrier);
  a_state_wr_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_wreq_valid |-> (ostate_wreq_bytes == 9'd4) && !ostate_wreq_more &&
                   !ostate_wreq_barrier && ostate_wdat_last &&
                   (ostate_wreq_addr == cfg_state + {6'd0, ostate_wreq_item, 2'b00}));
  a_unit_row_first :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) row_wr_fire |-> !unit_open);
  a_unit_state_next :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) st_wr_fire |-> unit_open);
  // The write engine takes a row's data only while it forms that row, so the
  // state word may not be offered before the row's first word has gone.
  a_state_after_row_data :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   st_wr_fire |-> more_rows_begun > states_taken);
  // The next row waits until the engine has taken the previous state word.
  a_row_after_state_data :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   row_wr_fire |-> state_dat_taken == more_rows_fired);
  a_row_dat_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) row_dat_fire |-> words_owed != 32'd0);
  a_row_dat_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   row_dat_fire |-> orow_wdat_last == (expected_left == 32'd1));
  a_row_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) orow_wack_valid |-> row_acks_owed != 32'd0);
  a_state_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_wack_valid |-> state_acks_owed != 32'd0);
  a_no_new_row_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) decide && wb_halt |-> !decide_write);

  // WINDOW
  // A row request is made only while fewer than WINDOW - H units are in
  // flight, H the held rows, and never after an error acknowledgement of the
  // job, a stop or an abort of an UPDATE. A unit is in flight from its row
  // request until its row and state word are both acknowledged.
  reg row_req_held;  // the row request shown now was shown in the cycle before
  reg update_job;
  reg write_err_seen;
  reg abort_seen;
  reg stop_seen;
  reg [31:0] state_acks_seen;

  // Units still owed an acknowledgement, before a new row request
  wire [31:0] states_open = more_rows_fired - state_acks_seen;
  wire [31:0] units_open = (states_open > row_acks_owed) ? states_open : row_acks_owed;
  wire [31:0] window_now = WINDOW - {{(31 - HELD_W) {1'b0}}, held_count};

  wire write_err_ack = (orow_wack_valid && orow_wack_err) || (ostate_wack_valid && ostate_wack_err);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_req_held    <= 1'b0;
      update_job      <= 1'b0;
      write_err_seen  <= 1'b0;
      abort_seen      <= 1'b0;
      stop_seen       <= 1'b0;
      state_acks_seen <= 32'd0;
    end else begin
      row_req_held <= orow_wreq_valid && !orow_wreq_ready;
      if (ostate_wack_valid) state_acks_seen <= state_acks_seen + 32'd1;
      if (go) begin
        update_job     <= job_op == LDM_OP_UPDATE;
        write_err_seen <= 1'b0;
        abort_seen     <= 1'b0;
        stop_seen      <= 1'b0;
      end else begin
        if (write_err_ack) write_err_seen <= 1'b1;
        if (update_job && job_abort) abort_seen <= 1'b1;
        if (job_stop) stop_seen <= 1'b1;
      end
    end
  end

  a_row_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wreq_valid && !row_req_held |-> units_open < window_now);
  a_row_after_unit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) orow_wreq_valid |-> !unit_open);
  a_no_row_after_write_error :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wreq_valid && !row_req_held |-> !write_err_seen);
  a_no_row_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wreq_valid && !row_req_held |-> !stop_seen);
  a_no_row_after_update_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wreq_valid && !row_req_held |-> !abort_seen);

  // HELD ROWS
  // A job leaves at most WINDOW - H rows failed and reports one of them, so
  // at most NHELD - 1 rows are ever held and the window never closes. A held
  // row reached takes an entry without reads, is never requested, and leaves
  // the table in the cycle that its report rises.
  reg [NENT-1:0] shadow_held;
  reg [15:0] shadow_row[0:NENT-1];
  reg held_row_asked;
  integer n;

  always @* begin
    held_row_asked = 1'b0;
    for (n = 0; n < NENT; n = n + 1) begin
      if (shadow_held[n] && ({8'd0, shadow_row[n]} == orow_wreq_item)) held_row_asked = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_held <= {NENT{1'b0}};
    end else begin
      if (go) shadow_held <= {NENT{1'b0}};
      else if (alloc) shadow_held[alloc_ptr] <= held_hit;
    end
  end

  always @(posedge clk) begin
    if (alloc) shadow_row[alloc_ptr] <= hd_row;
  end

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_count < NHELD[HELD_W:0]);
  a_held_never_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wreq_valid && !row_req_held |-> !held_row_asked);
  a_held_not_written :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   decide && comp_held |-> !decide_write);
  a_held_cleared_on_report :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   held_clear |=> $rose(opt_fail) && (opt_code == LDM_ST_WRITE_ERROR));
  a_held_report_clears :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   $rose(opt_fail) && (opt_code == LDM_ST_WRITE_ERROR) |-> $past(held_clear));
  // ROW START TIMING
  // A row may start because its first data word is four cycles away, so that
  // word must reach the write-back queue exactly then.
  reg push_at_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_at_start <= 1'b1;
    else if (lane_valid[0]) push_at_start <= lane_last[0];
  end

  wire push_first = lane_valid[0] && push_at_start;

  a_row_soon_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   row_soon |-> ##4 push_first);
  a_row_first_word_due :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   push_first |-> $past(row_soon, 4));

  a_done_at_last_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   opt_done |-> $past(entries_left));

  // DROPPED WRITE-BACKS
  // The write engine drops a request only after the stop, acknowledges it
  // with an error as well, and drops a row and its state word together. A
  // row is listed as failed only after a bus error on its row or state word.
  reg [NENT-1:0] shadow_row_acked;
  reg [NENT-1:0] shadow_row_drop;
  reg [NENT-1:0] shadow_state_acked;
  reg [NENT-1:0] shadow_state_drop;
  reg [NENT-1:0] shadow_bus_err;
  reg [NENT-1:0] bus_err_now;
  reg fail_seen_bus;
  integer m;

  wire row_bus_err = orow_wack_valid && orow_wack_err && !orow_wack_drop;
  wire state_bus_err = ostate_wack_valid && ostate_wack_err && !ostate_wack_drop;
  wire both_acks_now = orow_wack_valid && ostate_wack_valid && (row_ack_ent == state_ack_ent);

  always @* begin
    fail_seen_bus = 1'b0;
    for (m = 0; m < NENT; m = m + 1) begin
      bus_err_now[m] = (row_bus_err && (row_ack_ent == m[ENT_W-1:0])) ||
          (state_bus_err && (state_ack_ent == m[ENT_W-1:0]));
      if (ent_valid[m] && (shadow_row[m] == fail_row) && (shadow_bus_err[m] || bus_err_now[m]))
        fail_seen_bus = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_row_acked   <= {NENT{1'b0}};
      shadow_row_drop    <= {NENT{1'b0}};
      shadow_state_acked <= {NENT{1'b0}};
      shadow_state_drop  <= {NENT{1'b0}};
      shadow_bus_err     <= {NENT{1'b0}};
    end else begin
      shadow_bus_err <= shadow_bus_err | bus_err_now;
      if (orow_wack_valid) begin
        shadow_row_acked[row_ack_ent] <= 1'b1;
        shadow_row_drop[row_ack_ent]  <= orow_wack_drop;
      end
      if (ostate_wack_valid) begin
        shadow_state_acked[state_ack_ent] <= 1'b1;
        shadow_state_drop[state_ack_ent]  <= ostate_wack_drop;
      end
      if (alloc) begin
        shadow_row_acked[alloc_ptr]   <= 1'b0;
        shadow_state_acked[alloc_ptr] <= 1'b0;
        shadow_bus_err[alloc_ptr]     <= 1'b0;
      end
    end
  end

  a_row_drop_failed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wack_drop |-> orow_wack_valid && orow_wack_err);
  a_state_drop_failed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_wack_drop |-> ostate_wack_valid && ostate_wack_err);
  a_drop_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wack_drop || ostate_wack_drop |-> stop_seen);
  a_unit_dropped_whole_row :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   orow_wack_valid && shadow_state_acked[row_ack_ent] |->
                   orow_wack_drop == shadow_state_drop[row_ack_ent]);
  a_unit_dropped_whole_state :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ostate_wack_valid && shadow_row_acked[state_ack_ent] |->
                   ostate_wack_drop == shadow_row_drop[state_ack_ent]);
  a_unit_dropped_whole_now :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   both_acks_now |-> orow_wack_drop == ostate_wack_drop);
  a_fail_after_bus_error :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fail_valid |-> fail_seen_bus);

  // SLOT FREES
  a_sf_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) sf_valid |-> sf_rd != sf_wr);
  a_sf_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   sf_valid |-> sf_slot == sf_slots[sf_rd[5:0]]);
  a_sf_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (sf_wr - sf_rd) <= NENT[6:0] + 7'd2);

  // QUEUES
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wb_req_push |-> wb_req_room);
  a_stq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wb_state_push |-> wb_state_room);
  a_dq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lane_valid[0] |-> wb_dat_room);

  // REPORT
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   opt_done |-> job_open && !active && (ent_valid == {NENT{1'b0}}) &&
                   (rows_read == 32'd0) && (states_read == 32'd0) &&
                   (row_acks_owed == 32'd0) && (state_acks_owed == 32'd0) &&
                   (words_owed == 32'd0) && (sf_rd == sf_wr));
  a_busy_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) active |-> opt_busy);
  a_go_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !active);

  // The RD register follows cfg_dim one cycle late, so no row may reach the
  // parameter stage on the cycle after go.
  a_rd_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |=> !launch);

  // READ ERROR REPORT
  // The reported read error is the first row in entry order whose read
  // failed. Its report rises when that row leaves, after every row ahead of it
  // has been acknowledged, so no write error can replace it later.
  reg cut_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cut_seen <= 1'b0;
    else if (go) cut_seen <= 1'b0;
    else if (decide && comp_read && comp_rd_err) cut_seen <= 1'b1;
  end

  a_read_report_first_cut :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      decide && comp_read && comp_rd_err && !cut_seen && !opt_fail
      |=> opt_item == {8'd0, $past(comp_row)});
  a_read_report_at_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      $rose(opt_fail) && (opt_code == LDM_ST_READ_ERROR) |-> $past(free_cut));
  a_read_report_final :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      opt_fail && (opt_code == LDM_ST_READ_ERROR) && !go |=> $stable(opt_item) && $stable(opt_addr)
      && (opt_code == LDM_ST_READ_ERROR));

endmodule

bind ldm_opt ldm_opt_chk #(
    .LANES (LANES),
    .BUS_W (BUS_W),
    .NENT  (NENT),
    .ENT_W (ENT_W),
    .WINDOW(WINDOW),
    .NHELD (NHELD),
    .HELD_W(HELD_W)
) u_ldm_opt_chk (.*);
