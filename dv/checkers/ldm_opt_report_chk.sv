// Bound checker for the optimizer's job state: reset values.
module ldm_opt_report_chk (
    input wire clk,
    input wire rst_n,
    input wire fail_q,
    input wire stopped_q,
    input wire write_fail_q,
    input wire cut_q,
    input wire cut_held_q,
    input wire cut_left_q,
    input wire update_q
);

  // The unit's clock is gated and stops during reset, so the reset values are
  // checked at its first clock edge after reset.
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

  // RESET STATE
  // The job flags are control state and must be cleared by the reset, not by
  // the first job start.
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen && !past_valid |-> !fail_q && !stopped_q && !write_fail_q && !cut_q &&
      !cut_held_q && !cut_left_q && !update_q);

endmodule

bind ldm_opt_report ldm_opt_report_chk u_ldm_opt_report_chk (.*);
