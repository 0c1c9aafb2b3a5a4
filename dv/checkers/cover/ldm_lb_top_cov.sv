// Cover points of the LB top level: resets, the gradient flush and an abort that meets a stopped receiver.
module ldm_lb_top_cov (
    input wire clk,
    input wire rst_n,
    input wire core_rst_n,

    input wire S_AXIL_AWVALID,
    input wire S_AXIL_AWREADY,
    input wire S_AXIL_WVALID,
    input wire S_AXIL_WREADY,
    input wire S_AXIL_BVALID,
    input wire S_AXIL_BREADY,
    input wire S_AXIL_ARVALID,
    input wire S_AXIL_ARREADY,
    input wire S_AXIL_RVALID,
    input wire S_AXIL_RREADY,

    input wire M_AXI_AWVALID,
    input wire M_AXI_AWREADY,
    input wire M_AXI_BVALID,
    input wire M_AXI_BREADY,
    input wire M_AXI_ARVALID,
    input wire M_AXI_ARREADY,
    input wire M_AXI_RVALID,
    input wire M_AXI_RREADY,
    input wire M_AXI_RLAST,

    input wire job_abort,
    input wire gs_flush,
    input wire S_AXIS_TVALID,
    input wire M_AXIS_TVALID,
    input wire M_AXIS_TREADY,
    input wire QACTIVE
);

  // BURSTS OUTSTANDING
  // A read burst is open from its address to its last R beat, a write burst
  // from its address to its B response.
  reg  [4:0] reads_open;
  reg  [4:0] writes_open;
  wire       ar_take = M_AXI_ARVALID && M_AXI_ARREADY;
  wire       r_done = M_AXI_RVALID && M_AXI_RREADY && M_AXI_RLAST;
  wire       aw_take = M_AXI_AWVALID && M_AXI_AWREADY;
  wire       b_take = M_AXI_BVALID && M_AXI_BREADY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= 5'd0;
      writes_open <= 5'd0;
    end else begin
      reads_open  <= reads_open + {4'd0, ar_take} - {4'd0, r_done};
      writes_open <= writes_open + {4'd0, aw_take} - {4'd0, b_take};
    end
  end

  // RESET
  wire axil_done = (S_AXIL_BVALID && S_AXIL_BREADY) || (S_AXIL_RVALID && S_AXIL_RREADY);
  wire axil_request = S_AXIL_AWVALID || S_AXIL_WVALID || S_AXIL_ARVALID;
  wire axil_wait = (S_AXIL_AWVALID && !S_AXIL_AWREADY) || (S_AXIL_WVALID && !S_AXIL_WREADY) ||
      (S_AXIL_ARVALID && !S_AXIL_ARREADY);

  ldm_reset_cov u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .core_rst_n (core_rst_n),
      .cfg_done   (axil_done),
      .cfg_request(axil_request),
      .cfg_wait   (axil_wait),
      .bus_open   ((reads_open != 5'd0) || (writes_open != 5'd0)),
      .qactive    (QACTIVE)
  );

  // FLUSH AND ABORT
  // The gradient port drops beats under the flush with its clock gated, so
  // these points sample on the clock of the top level.
  reg flush_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) flush_q <= 1'b0;
    else flush_q <= gs_flush;
  end

  c_lb_flush_junk :
  cover property (@(posedge clk) disable iff (!core_rst_n) gs_flush && S_AXIS_TVALID);
  c_lb_flush_end :
  cover property (@(posedge clk) disable iff (!core_rst_n) flush_q && !gs_flush);
  c_lb_abort_receiver_stopped :
  cover property (@(posedge clk) disable iff (!core_rst_n) job_abort && M_AXIS_TVALID && !M_AXIS_TREADY);

endmodule

bind ldm_lb_top ldm_lb_top_cov u_ldm_lb_top_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_rst_n    (core_rst_n),
    .S_AXIL_AWVALID(S_AXIL_AWVALID),
    .S_AXIL_AWREADY(S_AXIL_AWREADY),
    .S_AXIL_WVALID (S_AXIL_WVALID),
    .S_AXIL_WREADY (S_AXIL_WREADY),
    .S_AXIL_BVALID (S_AXIL_BVALID),
    .S_AXIL_BREADY (S_AXIL_BREADY),
    .S_AXIL_ARVALID(S_AXIL_ARVALID),
    .S_AXIL_ARREADY(S_AXIL_ARREADY),
    .S_AXIL_RVALID (S_AXIL_RVALID),
    .S_AXIL_RREADY (S_AXIL_RREADY),
    .M_AXI_AWVALID (M_AXI_AWVALID),
    .M_AXI_AWREADY (M_AXI_AWREADY),
    .M_AXI_BVALID  (M_AXI_BVALID),
    .M_AXI_BREADY  (M_AXI_BREADY),
    .M_AXI_ARVALID (M_AXI_ARVALID),
    .M_AXI_ARREADY (M_AXI_ARREADY),
    .M_AXI_RVALID  (M_AXI_RVALID),
    .M_AXI_RREADY  (M_AXI_RREADY),
    .M_AXI_RLAST   (M_AXI_RLAST),
    .job_abort     (u_core.job_abort),
    .gs_flush      (gs_flush),
    .S_AXIS_TVALID (S_AXIS_TVALID),
    .M_AXIS_TVALID (M_AXIS_TVALID),
    .M_AXIS_TREADY (M_AXIS_TREADY),
    .QACTIVE       (QACTIVE)
);
