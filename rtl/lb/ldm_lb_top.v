// LB build: bfloat16 rows, AXI4-Lite configuration, an AXI4 master and AXI4-Stream ports around the core.
module ldm_lb_top (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE SLAVE
    input  wire        S_AXIL_AWVALID,
    output wire        S_AXIL_AWREADY,
    input  wire [11:0] S_AXIL_AWADDR,
    input  wire [ 2:0] S_AXIL_AWPROT,
    input  wire        S_AXIL_WVALID,
    output wire        S_AXIL_WREADY,
    input  wire [31:0] S_AXIL_WDATA,
    input  wire [ 3:0] S_AXIL_WSTRB,
    output wire        S_AXIL_BVALID,
    input  wire        S_AXIL_BREADY,
    output wire [ 1:0] S_AXIL_BRESP,
    input  wire        S_AXIL_ARVALID,
    output wire        S_AXIL_ARREADY,
    input  wire [11:0] S_AXIL_ARADDR,
    input  wire [ 2:0] S_AXIL_ARPROT,
    output wire        S_AXIL_RVALID,
    input  wire        S_AXIL_RREADY,
    output wire [31:0] S_AXIL_RDATA,
    output wire [ 1:0] S_AXIL_RRESP,

    // AXI4 MASTER
    output wire        M_AXI_AWVALID,
    input  wire        M_AXI_AWREADY,
    output wire [ 2:0] M_AXI_AWID,
    output wire [31:0] M_AXI_AWADDR,
    output wire [ 7:0] M_AXI_AWLEN,
    output wire [ 2:0] M_AXI_AWSIZE,
    output wire [ 1:0] M_AXI_AWBURST,
    output wire        M_AXI_AWLOCK,
    output wire [ 3:0] M_AXI_AWCACHE,
    output wire [ 2:0] M_AXI_AWPROT,
    output wire        M_AXI_WVALID,
    input  wire        M_AXI_WREADY,
    output wire [63:0] M_AXI_WDATA,
    output wire [ 7:0] M_AXI_WSTRB,
    output wire        M_AXI_WLAST,
    input  wire        M_AXI_BVALID,
    output wire        M_AXI_BREADY,
    input  wire [ 2:0] M_AXI_BID,
    input  wire [ 1:0] M_AXI_BRESP,
    output wire        M_AXI_ARVALID,
    input  wire        M_AXI_ARREADY,
    output wire [ 2:0] M_AXI_ARID,
    output wire [31:0] M_AXI_ARADDR,
    output wire [ 7:0] M_AXI_ARLEN,
    output wire [ 2:0] M_AXI_ARSIZE,
    output wire [ 1:0] M_AXI_ARBURST,
    output wire        M_AXI_ARLOCK,
    output wire [ 3:0] M_AXI_ARCACHE,
    output wire [ 2:0] M_AXI_ARPROT,
    input  wire        M_AXI_RVALID,
    output wire        M_AXI_RREADY,
    input  wire [ 2:0] M_AXI_RID,
    input  wire [63:0] M_AXI_RDATA,
    input  wire [ 1:0] M_AXI_RRESP,
    input  wire        M_AXI_RLAST,

    // POOLED-VECTOR STREAM
    output wire         M_AXIS_TVALID,
    input  wire         M_AXIS_TREADY,
    output wire [127:0] M_AXIS_TDATA,
    output wire [ 15:0] M_AXIS_TKEEP,
    output wire         M_AXIS_TLAST,
    output wire [ 16:0] M_AXIS_TUSER,

    // GRADIENT STREAM
    input  wire         S_AXIS_TVALID,
    output wire         S_AXIS_TREADY,
    input  wire [127:0] S_AXIS_TDATA,
    input  wire         S_AXIS_TLAST,

    // INTERRUPTS
    output wire irq_done,
    output wire irq_error,

    // Q-CHANNEL
    input  wire QREQn,
    output wire QACCEPTn,
    output wire QDENY,
    output wire QACTIVE
);

  localparam integer BUS_BYTES = 8;
  localparam integer BUS_W = BUS_BYTES * 8;
  localparam integer LANES = 4;

  wire                 core_rst_n;

  // REGISTER PORT
  wire                 rg_sel;
  wire                 rg_valid;
  wire                 rg_write;
  wire [         11:0] rg_addr;
  wire [         31:0] rg_wdata;
  wire [          3:0] rg_wstrb;
  wire                 rg_done;
  wire [         31:0] rg_rdata;
  wire                 rg_err;

  // MEMORY PORT
  wire                 mem_ar_valid;
  wire                 mem_ar_ready;
  wire [          2:0] mem_ar_id;
  wire [         31:0] mem_ar_addr;
  wire [          3:0] mem_ar_len;
  wire                 mem_r_valid;
  wire                 mem_r_ready;
  wire [          2:0] mem_r_id;
  wire [    BUS_W-1:0] mem_r_data;
  wire                 mem_r_last;
  wire                 mem_r_err;
  wire                 mem_aw_valid;
  wire                 mem_aw_ready;
  wire [          2:0] mem_aw_id;
  wire [         31:0] mem_aw_addr;
  wire [          3:0] mem_aw_len;
  wire                 mem_w_valid;
  wire                 mem_w_ready;
  wire [    BUS_W-1:0] mem_w_data;
  wire [BUS_BYTES-1:0] mem_w_strb;
  wire                 mem_w_last;
  wire                 mem_b_valid;
  wire                 mem_b_ready;
  wire [          2:0] mem_b_id;
  wire                 mem_b_err;

  // POOLED-VECTOR PORT
  wire                 vec_valid;
  wire                 vec_ready;
  wire [ LANES*32-1:0] vec_data;
  wire                 vec_last;
  wire [         15:0] vec_bag;
  wire [          7:0] vec_dim;
  wire                 vec_cut;
  wire                 vec_busy;
  wire                 vec_owed;

  // GRADIENT PORT
  wire                 gs_go;
  wire                 gs_stop;
  wire [          7:0] gs_dim;
  wire [         15:0] gs_start;
  wire [         15:0] gs_bags;
  wire                 gs_flush;
  wire                 gs_valid;
  wire                 gs_ready;
  wire [ LANES*32-1:0] gs_data;
  wire                 gs_last;
  wire [         15:0] gs_bag;
  wire                 gs_err;
  wire [         15:0] gs_err_bag;
  wire                 gs_busy;
  wire                 gs_done;

  wire                 axi_busy;
  wire                 clk_bus;
  wire                 clk_vec;
  wire                 clk_gs;

  // RESET SYNCHRONIZER
  ldm_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  // AXI4-LITE SLAVE
  ldm_axil_slv u_axil_slv (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .s_axil_awvalid(S_AXIL_AWVALID),
      .s_axil_awready(S_AXIL_AWREADY),
      .s_axil_awaddr (S_AXIL_AWADDR),
      .s_axil_awprot (S_AXIL_AWPROT),
      .s_axil_wvalid (S_AXIL_WVALID),
      .s_axil_wready (S_AXIL_WREADY),
      .s_axil_wdata  (S_AXIL_WDATA),
      .s_axil_wstrb  (S_AXIL_WSTRB),
      .s_axil_bvalid (S_AXIL_BVALID),
      .s_axil_bready (S_AXIL_BREADY),
      .s_axil_bresp  (S_AXIL_BRESP),
      .s_axil_arvalid(S_AXIL_ARVALID),
      .s_axil_arready(S_AXIL_ARREADY),
      .s_axil_araddr (S_AXIL_ARADDR),
      .s_axil_arprot (S_AXIL_ARPROT),
      .s_axil_rvalid (S_AXIL_RVALID),
      .s_axil_rready (S_AXIL_RREADY),
      .s_axil_rdata  (S_AXIL_RDATA),
      .s_axil_rresp  (S_AXIL_RRESP),
      .rg_sel        (rg_sel),
      .rg_valid      (rg_valid),
      .rg_write      (rg_write),
      .rg_addr       (rg_addr),
      .rg_wdata      (rg_wdata),
      .rg_wstrb      (rg_wstrb),
      .rg_done       (rg_done),
      .rg_rdata      (rg_rdata),
      .rg_err        (rg_err)
  );

  // ENGINE CORE
  // A pooled vector on the stream port counts as bus traffic, so the
  // Q-channel denies while the port holds one. Gradient beats are held only
  // while a BACKWARD runs, which the Q-channel denies anyway.
  ldm_core #(
      .ELEM_FMT   (1),
      .LANES      (LANES),
      .BUS_BYTES  (BUS_BYTES),
      .BURST_BOUND(4096)
  ) u_core (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .rg_sel      (rg_sel),
      .rg_valid    (rg_valid),
      .rg_write    (rg_write),
      .rg_addr     (rg_addr),
      .rg_wdata    (rg_wdata),
      .rg_wstrb    (rg_wstrb),
      .rg_done     (rg_done),
      .rg_rdata    (rg_rdata),
      .rg_err      (rg_err),
      .mem_ar_valid(mem_ar_valid),
      .mem_ar_ready(mem_ar_ready),
      .mem_ar_id   (mem_ar_id),
      .mem_ar_addr (mem_ar_addr),
      .mem_ar_len  (mem_ar_len),
      .mem_r_valid (mem_r_valid),
      .mem_r_ready (mem_r_ready),
      .mem_r_id    (mem_r_id),
      .mem_r_data  (mem_r_data),
      .mem_r_last  (mem_r_last),
      .mem_r_err   (mem_r_err),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_aw_ready),
      .mem_aw_id   (mem_aw_id),
      .mem_aw_addr (mem_aw_addr),
      .mem_aw_len  (mem_aw_len),
      .mem_w_valid (mem_w_valid),
      .mem_w_ready (mem_w_ready),
      .mem_w_data  (mem_w_data),
      .mem_w_strb  (mem_w_strb),
      .mem_w_last  (mem_w_last),
      .mem_b_valid (mem_b_valid),
      .mem_b_ready (mem_b_ready),
      .mem_b_id    (mem_b_id),
      .mem_b_err   (mem_b_err),
      .bus_busy    (axi_busy | vec_busy),
      .clk_bus     (clk_bus),
      .vec_valid   (vec_valid),
      .vec_ready   (vec_ready),
      .vec_data    (vec_data),
      .vec_last    (vec_last),
      .vec_bag     (vec_bag),
      .vec_dim     (vec_dim),
      .vec_cut     (vec_cut),
      .vec_busy    (vec_busy),
      .vec_owed    (vec_owed),
      .clk_vec     (clk_vec),
      .gs_go       (gs_go),
      .gs_stop     (gs_stop),
      .gs_dim      (gs_dim),
      .gs_start    (gs_start),
      .gs_bags     (gs_bags),
      .gs_flush    (gs_flush),
      .gs_valid    (gs_valid),
      .gs_ready    (gs_ready),
      .gs_data     (gs_data),
      .gs_last     (gs_last),
      .gs_bag      (gs_bag),
      .gs_err      (gs_err),
      .gs_err_bag  (gs_err_bag),
      .gs_busy     (gs_busy),
      .gs_done     (gs_done),
      .clk_gs      (clk_gs),
      .irq_done    (irq_done),
      .irq_error   (irq_error),
      .qreq_n      (QREQn),
      .qaccept_n   (QACCEPTn),
      .qdeny       (QDENY),
      .qactive     (QACTIVE)
  );

  // AXI4 MASTER
  ldm_axi_mst u_axi_mst (
      .clk          (clk_bus),
      .rst_n        (core_rst_n),
      .mem_ar_valid (mem_ar_valid),
      .mem_ar_ready (mem_ar_ready),
      .mem_ar_id    (mem_ar_id),
      .mem_ar_addr  (mem_ar_addr),
      .mem_ar_len   (mem_ar_len),
      .mem_r_valid  (mem_r_valid),
      .mem_r_ready  (mem_r_ready),
      .mem_r_id     (mem_r_id),
      .mem_r_data   (mem_r_data),
      .mem_r_last   (mem_r_last),
      .mem_r_err    (mem_r_err),
      .mem_aw_valid (mem_aw_valid),
      .mem_aw_ready (mem_aw_ready),
      .mem_aw_id    (mem_aw_id),
      .mem_aw_addr  (mem_aw_addr),
      .mem_aw_len   (mem_aw_len),
      .mem_w_valid  (mem_w_valid),
      .mem_w_ready  (mem_w_ready),
      .mem_w_data   (mem_w_data),
      .mem_w_strb   (mem_w_strb),
      .mem_w_last   (mem_w_last),
      .mem_b_valid  (mem_b_valid),
      .mem_b_ready  (mem_b_ready),
      .mem_b_id     (mem_b_id),
      .mem_b_err    (mem_b_err),
      .m_axi_awvalid(M_AXI_AWVALID),
      .m_axi_awready(M_AXI_AWREADY),
      .m_axi_awid   (M_AXI_AWID),
      .m_axi_awaddr (M_AXI_AWADDR),
      .m_axi_awlen  (M_AXI_AWLEN),
      .m_axi_awsize (M_AXI_AWSIZE),
      .m_axi_awburst(M_AXI_AWBURST),
      .m_axi_awlock (M_AXI_AWLOCK),
      .m_axi_awcache(M_AXI_AWCACHE),
      .m_axi_awprot (M_AXI_AWPROT),
      .m_axi_wvalid (M_AXI_WVALID),
      .m_axi_wready (M_AXI_WREADY),
      .m_axi_wdata  (M_AXI_WDATA),
      .m_axi_wstrb  (M_AXI_WSTRB),
      .m_axi_wlast  (M_AXI_WLAST),
      .m_axi_bvalid (M_AXI_BVALID),
      .m_axi_bready (M_AXI_BREADY),
      .m_axi_bid    (M_AXI_BID),
      .m_axi_bresp  (M_AXI_BRESP),
      .m_axi_arvalid(M_AXI_ARVALID),
      .m_axi_arready(M_AXI_ARREADY),
      .m_axi_arid   (M_AXI_ARID),
      .m_axi_araddr (M_AXI_ARADDR),
      .m_axi_arlen  (M_AXI_ARLEN),
      .m_axi_arsize (M_AXI_ARSIZE),
      .m_axi_arburst(M_AXI_ARBURST),
      .m_axi_arlock (M_AXI_ARLOCK),
      .m_axi_arcache(M_AXI_ARCACHE),
      .m_axi_arprot (M_AXI_ARPROT),
      .m_axi_rvalid (M_AXI_RVALID),
      .m_axi_rready (M_AXI_RREADY),
      .m_axi_rid    (M_AXI_RID),
      .m_axi_rdata  (M_AXI_RDATA),
      .m_axi_rresp  (M_AXI_RRESP),
      .m_axi_rlast  (M_AXI_RLAST),
      .bus_busy     (axi_busy)
  );

  // POOLED-VECTOR STREAM
  ldm_axis_out u_axis_out (
      .clk          (clk_vec),
      .rst_n        (core_rst_n),
      .vec_valid    (vec_valid),
      .vec_ready    (vec_ready),
      .vec_data     (vec_data),
      .vec_last     (vec_last),
      .vec_bag      (vec_bag),
      .vec_dim      (vec_dim),
      .vec_cut      (vec_cut),
      .vec_busy     (vec_busy),
      .vec_owed     (vec_owed),
      .m_axis_tvalid(M_AXIS_TVALID),
      .m_axis_tready(M_AXIS_TREADY),
      .m_axis_tdata (M_AXIS_TDATA),
      .m_axis_tkeep (M_AXIS_TKEEP),
      .m_axis_tlast (M_AXIS_TLAST),
      .m_axis_tuser (M_AXIS_TUSER)
  );

  // GRADIENT STREAM
  ldm_axis_in u_axis_in (
      .clk           (clk_gs),
      .clk_free      (clk),
      .rst_n         (core_rst_n),
      .job_go        (gs_go),
      .job_stop      (gs_stop),
      .cfg_dim       (gs_dim),
      .cfg_start     (gs_start),
      .cfg_bags      (gs_bags),
      .flush         (gs_flush),
      .s_axis_tvalid (S_AXIS_TVALID),
      .s_axis_tready (S_AXIS_TREADY),
      .s_axis_tdata  (S_AXIS_TDATA),
      .s_axis_tlast  (S_AXIS_TLAST),
      .grad_valid    (gs_valid),
      .grad_ready    (gs_ready),
      .grad_data     (gs_data),
      .grad_last     (gs_last),
      .grad_bag      (gs_bag),
      .stream_err    (gs_err),
      .stream_err_bag(gs_err_bag),
      .in_busy       (gs_busy),
      .in_done       (gs_done)
  );

endmodule
