// Bound checker for the optimizer's entry table: allocation, held rows and spans.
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
    input wire [SPAN_W-1:0] wb_span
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
      reset_seen && !past_valid |-> ent_valid == '0 && ent_grad_in == '0);

  // HELD ROWS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) alloc |-> !ent_valid[alloc_ptr] && !span_busy[span_ptr] && !row_busy);
  a_read_busy_span :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wb_issue |-> span_busy[wb_span]);
  a_row_held_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !dup_rows);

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
