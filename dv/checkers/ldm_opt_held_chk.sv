// Bound checker for the optimizer's held-row table: count, unique slots, insertion and removal.
module ldm_opt_held_chk #(
    parameter integer NHELD  = 8,
    parameter integer HELD_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [ NHELD-1:0] held_valid,
    input wire [       7:0] held_slot   [0:NHELD-1],
    input wire [      15:0] held_row    [0:NHELD-1],
    input wire [  HELD_W:0] held_count,
    input wire              clear_valid,
    input wire [HELD_W-1:0] clear_index,
    input wire              insert,
    input wire [HELD_W-1:0] free_index,
    input wire              fail_valid,
    input wire [       7:0] fail_slot,
    input wire [      15:0] fail_row,
    input wire              wr_err_valid,
    input wire [      27:0] wr_err_tag
);

  `include "ldm_defs.vh"

  // The unit's clock is gated and stops during reset, so samples taken before
  // reset are stale until one edge has passed after it.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  integer i;
  integer j;
  reg [HELD_W:0] valid_count;
  reg dup_slots;

  always @* begin
    valid_count = {(HELD_W + 1) {1'b0}};
    dup_slots   = 1'b0;
    for (i = 0; i < NHELD; i = i + 1) begin
      valid_count = valid_count + {{HELD_W{1'b0}}, held_valid[i]};
      for (j = i + 1; j < NHELD; j = j + 1) begin
        if (held_valid[i] && held_valid[j] && (held_slot[i] == held_slot[j])) dup_slots = 1'b1;
      end
    end
  end

  // TABLE
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) held_count == valid_count);
  a_at_most_seven :
  assert property (@(posedge clk) disable iff (!rst_n) held_count < NHELD[HELD_W:0]);
  a_slot_held_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !dup_slots);
  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) insert |-> !held_valid[free_index]);
  a_clear_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   clear_valid |-> held_valid[clear_index] && !insert);
  // An entry enters only by an insertion and leaves only by its report
  a_rises_on_insert :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   (held_valid & ~$past(held_valid)) == '0 || $past(insert));
  a_falls_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ($past(held_valid) & ~held_valid) != '0 |-> $past(clear_valid) &&
                   (($past(held_valid) & ~held_valid) == (1 << $past(clear_index))));

  // WRITE-BACKS THAT MET A BUS ERROR
  // The write engine has captured a failing burst by the time any failed
  // row leaves its entry. Every such row is held except the captured one,
  // and a row already held is never listed again.
  wire [3:0] tag_client = wr_err_tag[27:24];
  wire tag_row_client = (tag_client == LDM_WC_OROW[3:0]) || (tag_client == LDM_WC_OSTATE[3:0]);
  wire fail_reported = tag_row_client && (wr_err_tag[23:0] == {8'd0, fail_row});
  reg fail_already_held;

  always @* begin
    fail_already_held = 1'b0;
    for (i = 0; i < NHELD; i = i + 1) begin
      if (held_valid[i] && (held_slot[i] == fail_slot) && (held_row[i] == fail_row))
        fail_already_held = 1'b1;
    end
  end

  a_fail_captured :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fail_valid |-> wr_err_valid);
  a_insert_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   insert |-> fail_valid && !fail_reported);
  a_fail_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   fail_valid && !fail_reported |-> insert);
  a_fail_not_held_yet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   fail_valid |-> !fail_already_held);

endmodule

bind ldm_opt_held ldm_opt_held_chk #(
    .NHELD (NHELD),
    .HELD_W(HELD_W)
) u_ldm_opt_held_chk (.*);
