// AXI4-Lite slave that holds one write and one read and passes each to the register port.
module ldm_axil_slv (
    input wire clk,
    input wire rst_n,

    // AXI4-LITE WRITE
    input  wire        s_axil_awvalid,
    output reg         s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output reg         s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output reg         s_axil_bvalid,
    input  wire        s_axil_bready,
    output reg  [ 1:0] s_axil_bresp,

    // AXI4-LITE READ
    input  wire        s_axil_arvalid,
    output reg         s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output reg         s_axil_rvalid,
    input  wire        s_axil_rready,
    output reg  [31:0] s_axil_rdata,
    output reg  [ 1:0] s_axil_rresp,

    // REGISTER PORT
    output wire        rg_sel,
    output reg         rg_valid,
    output reg         rg_write,
    output reg  [11:0] rg_addr,
    output reg  [31:0] rg_wdata,
    output reg  [ 3:0] rg_wstrb,
    input  wire        rg_done,
    input  wire [31:0] rg_rdata,
    input  wire        rg_err
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [11:0] WORD_MASK = 12'hFFC;

  // HELD TRANSACTIONS
  // Each half of a write and the read stay held from their handshake until
  // their response is taken, which keeps their ready low meanwhile.
  reg         aw_held_q;
  reg  [11:0] aw_addr_q;
  reg         w_held_q;
  reg  [31:0] w_data_q;
  reg  [ 3:0] w_strb_q;
  reg         ar_held_q;
  reg  [11:0] ar_addr_q;

  // REGISTER ACCESS STATE
  reg         wr_issued_q;
  reg         rd_issued_q;
  reg         rg_busy_q;  // from rg_valid up to and including rg_done

  wire        aw_fire = s_axil_awvalid && s_axil_awready;
  wire        w_fire = s_axil_wvalid && s_axil_wready;
  wire        b_fire = s_axil_bvalid && s_axil_bready;
  wire        ar_fire = s_axil_arvalid && s_axil_arready;
  wire        r_fire = s_axil_rvalid && s_axil_rready;

  wire        aw_held_next = aw_fire || (aw_held_q && !b_fire);
  wire        w_held_next = w_fire || (w_held_q && !b_fire);
  wire        ar_held_next = ar_fire || (ar_held_q && !r_fire);

  // A write that becomes whole in the same cycle as a read is taken goes to
  // the register port first, because the write has priority at issue.
  wire        wr_pending = aw_held_q && w_held_q && !wr_issued_q;
  wire        rd_pending = ar_held_q && !rd_issued_q;
  wire        issue_wr = !rg_busy_q && wr_pending;
  wire        issue_rd = !rg_busy_q && !wr_pending && rd_pending;
  wire        wr_done = rg_done && rg_write;
  wire        rd_done = rg_done && !rg_write;

  // CHANNEL CAPTURE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q      <= 1'b0;
      w_held_q       <= 1'b0;
      ar_held_q      <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_arready <= 1'b0;
    end else begin
      aw_held_q      <= aw_held_next;
      w_held_q       <= w_held_next;
      ar_held_q      <= ar_held_next;
      s_axil_awready <= !aw_held_next;
      s_axil_wready  <= !w_held_next;
      s_axil_arready <= !ar_held_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= 12'd0;
      w_data_q  <= 32'd0;
      w_strb_q  <= 4'd0;
      ar_addr_q <= 12'd0;
    end else begin
      if (aw_fire) aw_addr_q <= s_axil_awaddr & WORD_MASK;
      if (w_fire) begin
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (ar_fire) ar_addr_q <= s_axil_araddr & WORD_MASK;
    end
  end

  // REGISTER ACCESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_valid    <= 1'b0;
      rg_busy_q   <= 1'b0;
      wr_issued_q <= 1'b0;
      rd_issued_q <= 1'b0;
    end else begin
      rg_valid <= issue_wr || issue_rd;
      if (issue_wr || issue_rd) begin
        rg_busy_q <= 1'b1;
      end else if (rg_done) begin
        rg_busy_q <= 1'b0;
      end
      if (issue_wr) begin
        wr_issued_q <= 1'b1;
      end else if (b_fire) begin
        wr_issued_q <= 1'b0;
      end
      if (issue_rd) begin
        rd_issued_q <= 1'b1;
      end else if (r_fire) begin
        rd_issued_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_write <= 1'b0;
      rg_addr  <= 12'd0;
      rg_wdata <= 32'd0;
      rg_wstrb <= 4'd0;
    end else if (issue_wr) begin
      rg_write <= 1'b1;
      rg_addr  <= aw_addr_q;
      rg_wdata <= w_data_q;
      rg_wstrb <= w_strb_q;
    end else if (issue_rd) begin
      rg_write <= 1'b0;
      rg_addr  <= ar_addr_q;
      rg_wdata <= 32'd0;
      rg_wstrb <= 4'd0;
    end
  end

  // The register block's clock gate opens for the cycles of rg_valid and rg_done.
  assign rg_sel = rg_busy_q;

  // RESPONSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= 32'd0;
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      if (wr_done) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= rg_err ? RESP_SLVERR : RESP_OKAY;
      end else if (b_fire) begin
        s_axil_bvalid <= 1'b0;
      end
      if (rd_done) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= rg_rdata;
        s_axil_rresp  <= rg_err ? RESP_SLVERR : RESP_OKAY;
      end else if (r_fire) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  wire unused_ok = &{1'b0, s_axil_awaddr[1:0], s_axil_araddr[1:0], s_axil_awprot, s_axil_arprot};

endmodule
