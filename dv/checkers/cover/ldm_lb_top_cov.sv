// Cover points of the LB top level: the gradient flush and an abort that meets a stopped receiver.
module ldm_lb_top_cov (
    input wire clk,
    input wire rst_n,

    input wire job_abort,
    input wire gs_flush,
    input wire S_AXIS_TVALID,
    input wire M_AXIS_TVALID,
    input wire M_AXIS_TREADY
);

  // The gradient port drops beats under the flush with its clock gated, so
  // these points sample on the clock of the top level.
  reg flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= gs_flush;
  end

  c_lb_flush_junk :
  cover property (@(posedge clk) disable iff (!rst_n) gs_flush && S_AXIS_TVALID);
  c_lb_flush_end :
  cover property (@(posedge clk) disable iff (!rst_n) flush_q && !gs_flush);
  c_lb_abort_receiver_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && M_AXIS_TVALID && !M_AXIS_TREADY);

endmodule

bind ldm_lb_top ldm_lb_top_cov u_ldm_lb_top_cov (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .job_abort    (u_core.job_abort),
    .gs_flush     (gs_flush),
    .S_AXIS_TVALID(S_AXIS_TVALID),
    .M_AXIS_TVALID(M_AXIS_TVALID),
    .M_AXIS_TREADY(M_AXIS_TREADY)
);
