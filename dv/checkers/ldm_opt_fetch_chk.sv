// Bound checker for the optimizer's reads: request queue room.
module ldm_opt_fetch_chk (
    input wire clk,
    input wire rst_n,

    input wire row_rq_push,
    input wire row_rq_ready,
    input wire state_rq_push,
    input wire state_rq_ready
);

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

  // QUEUES
  a_row_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) row_rq_push |-> row_rq_ready);
  a_state_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) state_rq_push |-> state_rq_ready);

endmodule

bind ldm_opt_fetch ldm_opt_fetch_chk u_ldm_opt_fetch_chk (.*);
