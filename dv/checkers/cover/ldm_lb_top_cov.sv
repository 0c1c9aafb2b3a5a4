// Cover points of the LB top level: an abort that meets a stopped stream receiver.
module ldm_lb_top_cov (
    input wire clk,
    input wire rst_n,

    input wire job_abort,
    input wire M_AXIS_TVALID,
    input wire M_AXIS_TREADY
);

  c_lb_abort_receiver_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && M_AXIS_TVALID && !M_AXIS_TREADY);

endmodule

bind ldm_lb_top ldm_lb_top_cov u_ldm_lb_top_cov (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .job_abort    (u_core.job_abort),
    .M_AXIS_TVALID(M_AXIS_TVALID),
    .M_AXIS_TREADY(M_AXIS_TREADY)
);
