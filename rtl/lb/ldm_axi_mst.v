// AXI4 master for the 64-bit memory port, with a register slice on every channel.
module ldm_axi_mst (
    input wire clk,
    input wire rst_n,

    // MEMORY PORT, READ
    input  wire        mem_ar_valid,
    output wire        mem_ar_ready,
    input  wire [ 2:0] mem_ar_id,
    input  wire [31:0] mem_ar_addr,
    input  wire [ 3:0] mem_ar_len,
    output wire        mem_r_valid,
    input  wire        mem_r_ready,
    output wire [ 2:0] mem_r_id,
    output wire [63:0] mem_r_data,
    output wire        mem_r_last,
    output wire        mem_r_err,

    // MEMORY PORT, WRITE
    input  wire        mem_aw_valid,
    output wire        mem_aw_ready,
    input  wire [ 2:0] mem_aw_id,
    input  wire [31:0] mem_aw_addr,
    input  wire [ 3:0] mem_aw_len,
    input  wire        mem_w_valid,
    output wire        mem_w_ready,
    input  wire [63:0] mem_w_data,
    input  wire [ 7:0] mem_w_strb,
    input  wire        mem_w_last,
    output wire        mem_b_valid,
    input  wire        mem_b_ready,
    output wire [ 2:0] mem_b_id,
    output wire        mem_b_err,

    // AXI4 WRITE ADDRESS
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [ 2:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,

    // AXI4 WRITE DATA
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,

    // AXI4 WRITE RESPONSE
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,
    input  wire [2:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,

    // AXI4 READ ADDRESS
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    output wire [ 2:0] m_axi_arid,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,

    // AXI4 READ DATA
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,
    input  wire [ 2:0] m_axi_rid,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,

    output wire bus_busy
);

  // FIXED ATTRIBUTES
  localparam [2:0] SIZE_8_BYTES = 3'b011;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_NORMAL = 4'b0010;
  localparam [2:0] PROT_DATA_PRIV = 3'b001;
  localparam [1:0] RESP_OKAY = 2'b00;

  // RECORD WIDTHS
  localparam integer ID_W = 3;
  localparam integer LEN_W = 4;
  localparam integer ADDR_REC = ID_W + 32 + LEN_W;
  localparam integer W_REC = 1 + 8 + 64;
  localparam integer R_REC = ID_W + 1 + 1 + 64;
  localparam integer B_REC = ID_W + 1;

  // OUTSTANDING BURSTS
  // Reads are bounded by the eight reorder slots. A write ID is a hazard entry,
  // which may have up to 15 bursts in flight, so writes get a wider count.
  localparam integer RD_OUT_W = 4;
  localparam integer WR_OUT_W = 7;

  wire [   LEN_W-1:0] ar_len;
  wire [   LEN_W-1:0] aw_len;

  reg  [RD_OUT_W-1:0] rd_out_q;
  reg  [WR_OUT_W-1:0] wr_out_q;

  wire                ar_fire = m_axi_arvalid && m_axi_arready;
  wire                r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire                aw_fire = m_axi_awvalid && m_axi_awready;
  wire                b_fire = m_axi_bvalid && m_axi_bready;

  // READ ADDRESS
  ldm_skid_buffer #(
      .WIDTH(ADDR_REC)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_ar_valid),
      .in_ready (mem_ar_ready),
      .in_data  ({mem_ar_id, mem_ar_addr, mem_ar_len}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data ({m_axi_arid, m_axi_araddr, ar_len})
  );

  assign m_axi_arlen   = {4'd0, ar_len};
  assign m_axi_arsize  = SIZE_8_BYTES;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CACHE_NORMAL;
  assign m_axi_arprot  = PROT_DATA_PRIV;

  // READ DATA
  ldm_skid_buffer #(
      .WIDTH(R_REC)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  ({m_axi_rid, m_axi_rresp != RESP_OKAY, m_axi_rlast, m_axi_rdata}),
      .out_valid(mem_r_valid),
      .out_ready(mem_r_ready),
      .out_data ({mem_r_id, mem_r_err, mem_r_last, mem_r_data})
  );

  // WRITE ADDRESS
  ldm_skid_buffer #(
      .WIDTH(ADDR_REC)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_aw_valid),
      .in_ready (mem_aw_ready),
      .in_data  ({mem_aw_id, mem_aw_addr, mem_aw_len}),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data ({m_axi_awid, m_axi_awaddr, aw_len})
  );

  assign m_axi_awlen   = {4'd0, aw_len};
  assign m_axi_awsize  = SIZE_8_BYTES;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CACHE_NORMAL;
  assign m_axi_awprot  = PROT_DATA_PRIV;

  // WRITE DATA
  // The data slice runs apart from the address slice, so a beat may reach the
  // bus before its address, and neither valid waits on the other's ready.
  ldm_skid_buffer #(
      .WIDTH(W_REC)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_w_valid),
      .in_ready (mem_w_ready),
      .in_data  ({mem_w_last, mem_w_strb, mem_w_data}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wlast, m_axi_wstrb, m_axi_wdata})
  );

  // WRITE RESPONSE
  ldm_skid_buffer #(
      .WIDTH(B_REC)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  ({m_axi_bid, m_axi_bresp != RESP_OKAY}),
      .out_valid(mem_b_valid),
      .out_ready(mem_b_ready),
      .out_data ({mem_b_id, mem_b_err})
  );

  // OUTSTANDING COUNTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= {RD_OUT_W{1'b0}};
      wr_out_q <= {WR_OUT_W{1'b0}};
    end else begin
      rd_out_q <= rd_out_q + {{(RD_OUT_W - 1) {1'b0}}, ar_fire} - {{(RD_OUT_W - 1) {1'b0}}, r_end};
      wr_out_q <= wr_out_q + {{(WR_OUT_W - 1) {1'b0}}, aw_fire} - {{(WR_OUT_W - 1) {1'b0}}, b_fire};
    end
  end

  // Requests waiting at the memory port count as held, so the gated clock opens for them.
  assign bus_busy = (rd_out_q != {RD_OUT_W{1'b0}}) || (wr_out_q != {WR_OUT_W{1'b0}}) ||
      m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || mem_r_valid || mem_b_valid ||
      mem_ar_valid || mem_aw_valid || mem_w_valid;

endmodule
