// Bound checker for the optimizer's entry table: allocation, rows in use, held rows, drops and spans.
module ldm_opt_entries_chk #(
    parameter integer NENT   = 16,
    parameter integer ENT_W  = 4,
    parameter integer NSPAN  = 8,
    parameter integer SPAN_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire              alloc,
    input wire              row_busy,
    input wire [ ENT_W-1:0] alloc_ptr,
    input wire [SPAN_W-1:0] span_ptr,
    input wire [SPAN_W-1:0] cfg_span_mask,
    input wire [  NENT-1:0] ent_valid,
    input wire [  NENT-1:0] ent_grad_in,
    input wire [      15:0] ent_row      [0:NENT-1],
    input wire [ NSPAN-1:0] span_busy,
    input wire              wb_issue,
    input wire [SPAN_W-1:0] wb_span,

    input wire [ NENT-1:0] ent_read,
    input wire [ NENT-1:0] ent_held,
    input wire [ NENT-1:0] ent_write,
    input wire [ NENT-1:0] ent_row_acked,
    input wire             row_ack_valid,
    input wire [ENT_W-1:0] row_ack_ent,
    input wire             state_ack_valid,
    input wire [ENT_W-1:0] state_ack_ent,
    input wire             drop_ack_valid,
    input wire [ENT_W-1:0] drop_ack_ent,
    input wire             decide,
    input wire             decide_write,
    input wire             comp_held,
    input wire             free_cut,
    input wire             sf_valid,
    input wire             sf_ok,
    input wire             fail_valid
);

  // The unit's clock is gated and stops during reset, so samples taken before
  // reset are stale until one edge has passed after it.
  reg past_valid;
  reg reset_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  reg dup_rows;
  integer i;
  integer j;

  always @* begin
    dup_rows = 1'b0;
    for (i = 0; i < NENT; i = i + 1) begin
      for (j = i + 1; j < NENT; j = j + 1) begin
        if (ent_valid[i] && ent_valid[j] && (ent_row[i] == ent_row[j])) dup_rows = 1'b1;
      end
    end
  end

  // RESET STATE
  // The entry flags are control state and must be cleared by the reset, not
  // by the first allocation. They are checked at the unit's first clock edge.
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen && !past_valid |-> ent_valid == '0 && ent_grad_in == '0 && ent_read == '0);

  // HELD ROWS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) alloc |-> !ent_valid[alloc_ptr] && !span_busy[span_ptr] && !row_busy);
  a_read_busy_span :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wb_issue |-> span_busy[wb_span]);
  a_row_held_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !dup_rows);

  // HELD ROWS AND DROPS
  // A held row is never read nor decided for a write. A row dropped before
  // its request is acknowledged once by the write-back unit and never by the
  // write engine, and an entry acknowledged by the engine is never dropped
  // there. The engine's own drops are acknowledgements of the engine.
  reg free_cut_q;
  reg [NENT-1:0] wb_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_dropped <= {NENT{1'b0}};
    else begin
      if (alloc) wb_dropped[alloc_ptr] <= 1'b0;
      if (drop_ack_valid) wb_dropped[drop_ack_ent] <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_cut_q <= 1'b0;
    else free_cut_q <= free_cut;
  end

  a_held_not_read :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (ent_held & ent_read) == '0);
  a_held_not_decided_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) decide && comp_held |-> !decide_write);
  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   drop_ack_valid |-> ent_valid[drop_ack_ent] && ent_write[drop_ack_ent] &&
                   !ent_row_acked[drop_ack_ent]);
  a_row_ack_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   row_ack_valid |-> !wb_dropped[row_ack_ent] &&
                   !(drop_ack_valid && (drop_ack_ent == row_ack_ent)));
  a_state_ack_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   state_ack_valid |-> !wb_dropped[state_ack_ent] &&
                   !(drop_ack_valid && (drop_ack_ent == state_ack_ent)));
  a_cut_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) free_cut_q |-> sf_valid && !sf_ok);
  a_fail_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fail_valid |=> sf_valid && !sf_ok);

  // SPANS
  // A span is released before its entry frees, so no span outlives the entries.
  a_spans_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   (ent_valid == {NENT{1'b0}}) |-> (span_busy == {NSPAN{1'b0}}));

  // The span pointer wraps over a power of two of spans, never fewer than four
  a_span_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      (((cfg_span_mask + 1'b1) & cfg_span_mask) == {SPAN_W{1'b0}}) && (cfg_span_mask >= 3));

endmodule

bind ldm_opt_entries ldm_opt_entries_chk #(
    .NENT  (NENT),
    .ENT_W (ENT_W),
    .NSPAN (NSPAN),
    .SPAN_W(SPAN_W)
) u_ldm_opt_entries_chk (.*);
