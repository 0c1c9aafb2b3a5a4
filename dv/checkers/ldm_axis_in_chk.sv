// Bound checker for the gradient stream port: what it takes and the beats it hands on.
module ldm_axis_in_chk (
    input wire         clk,
    input wire         clk_free,
    input wire         rst_n,
    input wire         job_go,
    input wire         job_stop,
    input wire         flush,
    input wire         s_axis_tvalid,
    input wire         s_axis_tready,
    input wire         take,
    input wire         intake,
    input wire         owed,
    input wire         malformed,
    input wire         bag_in,
    input wire         failed,
    input wire         stream_err,
    input wire         slice_valid,
    input wire         slice_ready,
    input wire         slice_last,
    input wire [ 15:0] in_bag,
    input wire [ 15:0] bags,
    input wire         in_busy,
    input wire         grad_valid,
    input wire         grad_ready,
    input wire [127:0] grad_data,
    input wire         grad_last,
    input wire [ 15:0] grad_bag
);

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // INTAKE
  // A beat is taken for the job only while the slice has room and the bag is
  // owed, and never in the cycle of a stop or after a malformed beat.
  a_intake_owed :
  assert property (@(posedge clk) disable iff (!rst_n) intake && !job_stop |-> owed);

  a_intake_room :
  assert property (@(posedge clk) disable iff (!rst_n) intake |-> slice_ready);

  a_nothing_past_last_bag :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> in_bag != bags);

  a_nothing_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) job_stop |-> !take);

  a_nothing_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n) failed |-> !take);

  // READY
  // TREADY is a flop on the ungated clock. It agrees with the intake flop,
  // and it is low in the cycle after the last owed beat, a malformed beat or
  // a stop unless the flush raises it.
  a_ready_with_intake :
  assert property (@(posedge clk_free) disable iff (!rst_n) intake |-> s_axis_tready);

  a_closed_after_last_bag :
  assert property (@(posedge clk_free) disable iff (!rst_n)
      bag_in && (in_bag + 16'd1 == bags) && !job_go && !flush |=> !s_axis_tready);

  a_closed_after_stop :
  assert property (@(posedge clk_free) disable iff (!rst_n)
      job_stop && !job_go && !flush |=> !s_axis_tready);

  a_closed_after_malformed :
  assert property (@(posedge clk_free) disable iff (!rst_n)
      malformed && !job_go && !flush |=> !s_axis_tready);

  a_error_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || job_go)
      stream_err |=> !stream_err);

  // REGISTER SLICE
  // Every beat taken enters the slice and no flushed one does. A malformed
  // beat never closes its bag.
  a_beat_kept :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> slice_valid && slice_ready);

  a_malformed_open :
  assert property (@(posedge clk) disable iff (!rst_n) malformed |-> !slice_last);

  a_flush_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !slice_valid);

  a_busy_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) grad_valid |-> in_busy);

  // A stopped job leaves no beat behind for the next BACKWARD or the flush.
  a_empty_at_go :
  assert property (@(posedge clk) disable iff (!rst_n) job_go |-> !grad_valid);

  a_empty_while_flushing :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !grad_valid);

  // OUTPUT
  a_grad_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      grad_valid && !grad_ready |=> grad_valid && $stable(
      {grad_data, grad_last, grad_bag}
  ));

endmodule

bind ldm_axis_in ldm_axis_in_chk u_ldm_axis_in_chk (.*);
