// LQ build: int16 rows, APB configuration and an AHB-Lite master around the core.
module ldm_lq_top (
    input  wire        clk,
    input  wire        rst_n,

    // APB SLAVE
    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [11:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [3:0]  PSTRB,
    input  wire [2:0]  PPROT,
    output wire [31:0] PRDATA,
    output wire        PREADY,
    output wire        PSLVERR,

    // AHB-LITE MASTER
    output wire [31:0] HADDR,
    output wire [1:0]  HTRANS,
    output wire        HWRITE,
    output wire [2:0]  HSIZE,
    output wire [2:0]  HBURST,
    output wire [3:0]  HPROT,
    output wire        HMASTLOCK,
    output wire [31:0] HWDATA,
    input  wire [31:0] HRDATA,
    input  wire        HREADY,
    input  wire        HRESP,

    // INTERRUPTS
    output wire        irq_done,
    output wire        irq_error,

    // Q-CHANNEL
    input  wire        QREQn,
    output wire        QACCEPTn,
    output wire        QDENY,
    output wire        QACTIVE
);

  localparam integer BUS_BYTES = 4;

  wire        core_rst_n;

  wire        rg_sel;
  wire        rg_valid;
  wire        rg_write;
  wire [11:0] rg_addr;
  wire [31:0] rg_wdata;
  wire [3:0]  rg_wstrb;
  wire        rg_done;
  wire [31:0] rg_rdata;
  wire        rg_err;

  wire        mem_ar_valid;
  wire        mem_ar_ready;
  wire [2:0]  mem_ar_id;
  wire [31:0] mem_ar_addr;
  wire [3:0]  mem_ar_len;
  wire        mem_r_valid;
  wire        mem_r_ready;
  wire [2:0]  mem_r_id;
  wire [31:0] mem_r_data;
  wire        mem_r_last;
  wire        mem_r_err;
  wire        mem_aw_valid;
  wire        mem_aw_ready;
  wire [2:0]  mem_aw_id;
  wire [31:0] mem_aw_addr;
  wire [3:0]  mem_aw_len;
  wire        mem_w_valid;
  wire        mem_w_ready;
  wire [31:0] mem_w_data;
  wire [3:0]  mem_w_strb;
  wire        mem_w_last;
  wire        mem_b_valid;
  wire        mem_b_ready;
  wire [2:0]  mem_b_id;
  wire        mem_b_err;

  wire        bus_busy;
  wire        clk_bus;

  // RESET SYNCHRONIZER
  ldm_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(core_rst_n)
  );

  // APB SLAVE
  ldm_apb_slv u_apb_slv (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .psel     (PSEL),
      .penable  (PENABLE),
      .pwrite   (PWRITE),
      .paddr    (PADDR),
      .pwdata   (PWDATA),
      .pstrb    (PSTRB),
      .pprot    (PPROT),
      .prdata   (PRDATA),
      .pready   (PREADY),
      .pslverr  (PSLVERR),
      .rg_sel   (rg_sel),
      .rg_valid (rg_valid),
      .rg_write (rg_write),
      .rg_addr  (rg_addr),
      .rg_wdata (rg_wdata),
      .rg_wstrb (rg_wstrb),
      .rg_done  (rg_done),
      .rg_rdata (rg_rdata),
      .rg_err   (rg_err)
  );

  // ENGINE CORE
  // LQ writes pooled vectors to memory, so the stream port is left open.
  // Write bursts are cut at four beats. The write engine shows a burst only
  // once all of it is buffered, and AHB-Lite runs a write burst as INCR
  // anyway, so shorter bursts reach the bus sooner at no cost in beats.
  ldm_core #(
      .ELEM_FMT   (0),
      .LANES      (2),
      .BUS_BYTES  (BUS_BYTES),
      .BURST_BOUND(1024),
      .WR_BURST   (4)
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
      .bus_busy    (bus_busy),
      .clk_bus     (clk_bus),
      .vec_valid   (),
      .vec_ready   (1'b0),
      .vec_data    (),
      .vec_last    (),
      .vec_bag     (),
      .vec_dim     (),
      .vec_cut     (),
      .vec_busy    (1'b0),
      .vec_owed    (1'b0),
      .clk_vec     (),
      .gs_go       (),
      .gs_stop     (),
      .gs_dim      (),
      .gs_start    (),
      .gs_bags     (),
      .gs_flush    (),
      .gs_valid    (1'b0),
      .gs_ready    (),
      .gs_data     (64'd0),
      .gs_last     (1'b0),
      .gs_bag      (16'd0),
      .gs_err      (1'b0),
      .gs_err_bag  (16'd0),
      .gs_busy     (1'b0),
      .gs_done     (1'b0),
      .clk_gs      (),
      .irq_done    (irq_done),
      .irq_error   (irq_error),
      .qreq_n      (QREQn),
      .qaccept_n   (QACCEPTn),
      .qdeny       (QDENY),
      .qactive     (QACTIVE)
  );

  // AHB-LITE MASTER
  ldm_ahb_mst u_ahb_mst (
      .clk         (clk_bus),
      .rst_n       (core_rst_n),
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
      .haddr       (HADDR),
      .htrans      (HTRANS),
      .hwrite      (HWRITE),
      .hsize       (HSIZE),
      .hburst      (HBURST),
      .hprot       (HPROT),
      .hmastlock   (HMASTLOCK),
      .hwdata      (HWDATA),
      .hrdata      (HRDATA),
      .hready      (HREADY),
      .hresp       (HRESP),
      .bus_busy    (bus_busy)
  );

endmodule
