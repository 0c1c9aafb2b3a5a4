// Bound checker for the two-entry register slice: handshakes, level and beat order.
module ldm_skid_buffer_chk #(
    parameter integer WIDTH = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire             out_valid,
    input wire             out_ready,
    input wire [WIDTH-1:0] out_data,
    input wire             spare_valid
);

  // Properties run from the second clock edge after a reset has been seen.
  // The simulation starts from random state, and the unit's gated clock may
  // have had no edge during the reset itself, so earlier samples mean nothing.
  reg reset_seen;
  reg past_valid;

  initial begin
    reset_seen = 1'b0;
    past_valid = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
    end else begin
      past_valid <= reset_seen;
    end
  end

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // RESET
  // Sampled on the falling edge, after the asynchronous reset has settled.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_empty :
  assert property (@(negedge clk) !rst_n && reset_seen |-> !in_ready && !out_valid);
  /* verilator lint_on SYNCASYNCNET */

  // LEVEL
  a_spare_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) spare_valid |-> out_valid);
  a_ready_while_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) in_ready == !spare_valid);

  // HANDSHAKES
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // A beat every cycle while both sides are willing.
  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      push && pop && !spare_valid |=> in_ready && out_valid);

  // BEAT ORDER
  bit [WIDTH-1:0] beats       [$];
  bit             beats_any;
  int             beats_count;
  bit [WIDTH-1:0] beats_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats.delete();
    end else begin
      if (pop && beats.size() > 0) void'(beats.pop_front());
      if (push) beats.push_back(in_data);
    end
    beats_count = beats.size();
    beats_any   = beats_count > 0;
    beats_head  = beats_any ? beats[0] : '0;
  end

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) out_valid |-> out_data == beats_head);
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $countones(
      {out_valid, spare_valid}
  ) == beats_count);

endmodule

bind ldm_skid_buffer ldm_skid_buffer_chk #(.WIDTH(WIDTH)) u_ldm_skid_buffer_chk (.*);
