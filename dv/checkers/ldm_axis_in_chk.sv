// Bound checker for the gradient stream port: what it takes, its buffers and the bags it hands on.
module ldm_axis_in_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         job_go,
    input wire         flush,
    input wire         s_axis_tvalid,
    input wire         s_axis_tready,
    input wire         take,
    input wire         want,
    input wire         bag_in,
    input wire         bag_out,
    input wire         in_buf,
    input wire         rd_buf,
    input wire [  1:0] full,
    input wire         failed,
    input wire         stream_err,
    input wire         out_full,
    input wire         grad_valid,
    input wire         grad_ready,
    input wire [127:0] grad_data,
    input wire         grad_last,
    input wire [ 15:0] grad_bag,
    input wire [  1:0] rd_valid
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
  a_take_into_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !full[in_buf]);

  a_ready_only_when_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> want || flush);

  a_nothing_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n) failed |-> !take);

  a_error_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || job_go)
      stream_err |=> !stream_err);

  // BUFFERS
  a_read_full_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) bag_out |-> full[rd_buf]);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid[1] |-> !out_full);

  // OUTPUT
  a_grad_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || job_go)
      grad_valid && !grad_ready |=> grad_valid && $stable(
      {grad_data, grad_last, grad_bag}
  ));

endmodule

bind ldm_axis_in ldm_axis_in_chk u_ldm_axis_in_chk (.*);
