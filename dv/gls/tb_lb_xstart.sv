// Start of the synthesized LB netlist from unknown state, with every control output checked after reset.
`timescale 1ns / 1ps
module tb_lb_xstart;

  localparam real PERIOD_NS = 15.625;
  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES = 400;
  localparam integer AXIL_LIMIT = 32;
  localparam [11:0] REG_ID = 12'h000;
  localparam [31:0] ID_VALUE = 32'h4C44_4D31;
  localparam [1:0] RESP_OKAY = 2'b00;

  // PORTS
  reg          clk;
  reg          rst_n;
  reg          S_AXIL_AWVALID;
  wire         S_AXIL_AWREADY;
  reg  [ 11:0] S_AXIL_AWADDR;
  reg  [  2:0] S_AXIL_AWPROT;
  reg          S_AXIL_WVALID;
  wire         S_AXIL_WREADY;
  reg  [ 31:0] S_AXIL_WDATA;
  reg  [  3:0] S_AXIL_WSTRB;
  wire         S_AXIL_BVALID;
  reg          S_AXIL_BREADY;
  wire [  1:0] S_AXIL_BRESP;
  reg          S_AXIL_ARVALID;
  wire         S_AXIL_ARREADY;
  reg  [ 11:0] S_AXIL_ARADDR;
  reg  [  2:0] S_AXIL_ARPROT;
  wire         S_AXIL_RVALID;
  reg          S_AXIL_RREADY;
  wire [ 31:0] S_AXIL_RDATA;
  wire [  1:0] S_AXIL_RRESP;
  wire         M_AXI_AWVALID;
  reg          M_AXI_AWREADY;
  wire [  2:0] M_AXI_AWID;
  wire [ 31:0] M_AXI_AWADDR;
  wire [  7:0] M_AXI_AWLEN;
  wire [  2:0] M_AXI_AWSIZE;
  wire [  1:0] M_AXI_AWBURST;
  wire         M_AXI_AWLOCK;
  wire [  3:0] M_AXI_AWCACHE;
  wire [  2:0] M_AXI_AWPROT;
  wire         M_AXI_WVALID;
  reg          M_AXI_WREADY;
  wire [ 63:0] M_AXI_WDATA;
  wire [  7:0] M_AXI_WSTRB;
  wire         M_AXI_WLAST;
  reg          M_AXI_BVALID;
  wire         M_AXI_BREADY;
  reg  [  2:0] M_AXI_BID;
  reg  [  1:0] M_AXI_BRESP;
  wire         M_AXI_ARVALID;
  reg          M_AXI_ARREADY;
  wire [  2:0] M_AXI_ARID;
  wire [ 31:0] M_AXI_ARADDR;
  wire [  7:0] M_AXI_ARLEN;
  wire [  2:0] M_AXI_ARSIZE;
  wire [  1:0] M_AXI_ARBURST;
  wire         M_AXI_ARLOCK;
  wire [  3:0] M_AXI_ARCACHE;
  wire [  2:0] M_AXI_ARPROT;
  reg          M_AXI_RVALID;
  wire         M_AXI_RREADY;
  reg  [  2:0] M_AXI_RID;
  reg  [ 63:0] M_AXI_RDATA;
  reg  [  1:0] M_AXI_RRESP;
  reg          M_AXI_RLAST;
  wire         M_AXIS_TVALID;
  reg          M_AXIS_TREADY;
  wire [127:0] M_AXIS_TDATA;
  wire [ 15:0] M_AXIS_TKEEP;
  wire         M_AXIS_TLAST;
  wire [ 16:0] M_AXIS_TUSER;
  reg          S_AXIS_TVALID;
  wire         S_AXIS_TREADY;
  reg  [127:0] S_AXIS_TDATA;
  reg          S_AXIS_TLAST;
  wire         irq_done;
  wire         irq_error;
  reg          QREQn;
  wire         QACCEPTn;
  wire         QDENY;
  wire         QACTIVE;

  ldm_lb_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .S_AXIL_AWVALID(S_AXIL_AWVALID),
      .S_AXIL_AWREADY(S_AXIL_AWREADY),
      .S_AXIL_AWADDR (S_AXIL_AWADDR),
      .S_AXIL_AWPROT (S_AXIL_AWPROT),
      .S_AXIL_WVALID (S_AXIL_WVALID),
      .S_AXIL_WREADY (S_AXIL_WREADY),
      .S_AXIL_WDATA  (S_AXIL_WDATA),
      .S_AXIL_WSTRB  (S_AXIL_WSTRB),
      .S_AXIL_BVALID (S_AXIL_BVALID),
      .S_AXIL_BREADY (S_AXIL_BREADY),
      .S_AXIL_BRESP  (S_AXIL_BRESP),
      .S_AXIL_ARVALID(S_AXIL_ARVALID),
      .S_AXIL_ARREADY(S_AXIL_ARREADY),
      .S_AXIL_ARADDR (S_AXIL_ARADDR),
      .S_AXIL_ARPROT (S_AXIL_ARPROT),
      .S_AXIL_RVALID (S_AXIL_RVALID),
      .S_AXIL_RREADY (S_AXIL_RREADY),
      .S_AXIL_RDATA  (S_AXIL_RDATA),
      .S_AXIL_RRESP  (S_AXIL_RRESP),
      .M_AXI_AWVALID (M_AXI_AWVALID),
      .M_AXI_AWREADY (M_AXI_AWREADY),
      .M_AXI_AWID    (M_AXI_AWID),
      .M_AXI_AWADDR  (M_AXI_AWADDR),
      .M_AXI_AWLEN   (M_AXI_AWLEN),
      .M_AXI_AWSIZE  (M_AXI_AWSIZE),
      .M_AXI_AWBURST (M_AXI_AWBURST),
      .M_AXI_AWLOCK  (M_AXI_AWLOCK),
      .M_AXI_AWCACHE (M_AXI_AWCACHE),
      .M_AXI_AWPROT  (M_AXI_AWPROT),
      .M_AXI_WVALID  (M_AXI_WVALID),
      .M_AXI_WREADY  (M_AXI_WREADY),
      .M_AXI_WDATA   (M_AXI_WDATA),
      .M_AXI_WSTRB   (M_AXI_WSTRB),
      .M_AXI_WLAST   (M_AXI_WLAST),
      .M_AXI_BVALID  (M_AXI_BVALID),
      .M_AXI_BREADY  (M_AXI_BREADY),
      .M_AXI_BID     (M_AXI_BID),
      .M_AXI_BRESP   (M_AXI_BRESP),
      .M_AXI_ARVALID (M_AXI_ARVALID),
      .M_AXI_ARREADY (M_AXI_ARREADY),
      .M_AXI_ARID    (M_AXI_ARID),
      .M_AXI_ARADDR  (M_AXI_ARADDR),
      .M_AXI_ARLEN   (M_AXI_ARLEN),
      .M_AXI_ARSIZE  (M_AXI_ARSIZE),
      .M_AXI_ARBURST (M_AXI_ARBURST),
      .M_AXI_ARLOCK  (M_AXI_ARLOCK),
      .M_AXI_ARCACHE (M_AXI_ARCACHE),
      .M_AXI_ARPROT  (M_AXI_ARPROT),
      .M_AXI_RVALID  (M_AXI_RVALID),
      .M_AXI_RREADY  (M_AXI_RREADY),
      .M_AXI_RID     (M_AXI_RID),
      .M_AXI_RDATA   (M_AXI_RDATA),
      .M_AXI_RRESP   (M_AXI_RRESP),
      .M_AXI_RLAST   (M_AXI_RLAST),
      .M_AXIS_TVALID (M_AXIS_TVALID),
      .M_AXIS_TREADY (M_AXIS_TREADY),
      .M_AXIS_TDATA  (M_AXIS_TDATA),
      .M_AXIS_TKEEP  (M_AXIS_TKEEP),
      .M_AXIS_TLAST  (M_AXIS_TLAST),
      .M_AXIS_TUSER  (M_AXIS_TUSER),
      .S_AXIS_TVALID (S_AXIS_TVALID),
      .S_AXIS_TREADY (S_AXIS_TREADY),
      .S_AXIS_TDATA  (S_AXIS_TDATA),
      .S_AXIS_TLAST  (S_AXIS_TLAST),
      .irq_done      (irq_done),
      .irq_error     (irq_error),
      .QREQn         (QREQn),
      .QACCEPTn      (QACCEPTn),
      .QDENY         (QDENY),
      .QACTIVE       (QACTIVE)
  );

  // CLOCK
  initial clk = 1'b0;
  always #(PERIOD_NS / 2.0) clk = !clk;

  // CONTROL OUTPUT CHECK
  // Outputs are sampled in the middle of the cycle, after the rising edge has settled.
  wire [20:0] control = {
    S_AXIL_AWREADY,
    S_AXIL_WREADY,
    S_AXIL_BVALID,
    S_AXIL_ARREADY,
    S_AXIL_RVALID,
    M_AXI_AWVALID,
    M_AXI_WVALID,
    M_AXI_WLAST,
    M_AXI_BREADY,
    M_AXI_ARVALID,
    M_AXI_RREADY,
    M_AXIS_TVALID,
    M_AXIS_TLAST,
    S_AXIS_TREADY,
    irq_done,
    irq_error,
    QACCEPTn,
    QDENY,
    QACTIVE,
    M_AXI_AWLOCK,
    M_AXI_ARLOCK
  };
  reg checking;
  integer checked;
  integer unknown;

  always @(negedge clk) begin
    if (checking) begin
      checked = checked + 1;
      if ($isunknown(control)) begin
        unknown = unknown + 1;
        if (unknown <= 10) begin
          $error(
              "cycle %0d after reset: unknown control output S_AXIL AWREADY=%b WREADY=%b BVALID=%b ARREADY=%b RVALID=%b M_AXI AWVALID=%b WVALID=%b WLAST=%b BREADY=%b ARVALID=%b RREADY=%b M_AXIS TVALID=%b TLAST=%b S_AXIS TREADY=%b irq_done=%b irq_error=%b QACCEPTn=%b QDENY=%b QACTIVE=%b AWLOCK=%b ARLOCK=%b",
              checked, S_AXIL_AWREADY, S_AXIL_WREADY, S_AXIL_BVALID, S_AXIL_ARREADY, S_AXIL_RVALID,
              M_AXI_AWVALID, M_AXI_WVALID, M_AXI_WLAST, M_AXI_BREADY, M_AXI_ARVALID, M_AXI_RREADY,
              M_AXIS_TVALID, M_AXIS_TLAST, S_AXIS_TREADY, irq_done, irq_error, QACCEPTn, QDENY,
              QACTIVE, M_AXI_AWLOCK, M_AXI_ARLOCK);
        end
      end
    end
  end

  // AXI4-LITE READ
  task automatic axil_read(input [11:0] addr, output [31:0] data, output [1:0] resp);
    integer waited;
    begin
      @(posedge clk);
      S_AXIL_ARVALID <= 1'b1;
      S_AXIL_ARADDR  <= addr;
      S_AXIL_RREADY  <= 1'b1;
      waited = 0;
      @(posedge clk);
      while (S_AXIL_ARREADY !== 1'b1 && waited < AXIL_LIMIT) begin
        waited = waited + 1;
        @(posedge clk);
      end
      if (S_AXIL_ARREADY !== 1'b1)
        $fatal(1, "AXI4-Lite read of 0x%03x: no ARREADY in %0d cycles", addr, AXIL_LIMIT);
      S_AXIL_ARVALID <= 1'b0;
      while (S_AXIL_RVALID !== 1'b1 && waited < AXIL_LIMIT) begin
        waited = waited + 1;
        @(posedge clk);
      end
      if (S_AXIL_RVALID !== 1'b1)
        $fatal(1, "AXI4-Lite read of 0x%03x: no RVALID in %0d cycles", addr, AXIL_LIMIT);
      data = S_AXIL_RDATA;
      resp = S_AXIL_RRESP;
      S_AXIL_RREADY <= 1'b0;
    end
  endtask

  // SEQUENCE
  reg [31:0] id_data;
  reg [ 1:0] id_resp;
  reg        start_unknown;

  initial begin
    checking       = 1'b0;
    checked        = 0;
    unknown        = 0;

    // Inputs idle from time zero, every flop and RAM word unknown
    rst_n          = 1'b1;
    S_AXIL_AWVALID = 1'b0;
    S_AXIL_AWADDR  = 12'd0;
    S_AXIL_AWPROT  = 3'd0;
    S_AXIL_WVALID  = 1'b0;
    S_AXIL_WDATA   = 32'd0;
    S_AXIL_WSTRB   = 4'd0;
    S_AXIL_BREADY  = 1'b0;
    S_AXIL_ARVALID = 1'b0;
    S_AXIL_ARADDR  = 12'd0;
    S_AXIL_ARPROT  = 3'd0;
    S_AXIL_RREADY  = 1'b0;
    M_AXI_AWREADY  = 1'b0;
    M_AXI_WREADY   = 1'b0;
    M_AXI_BVALID   = 1'b0;
    M_AXI_BID      = 3'd0;
    M_AXI_BRESP    = 2'd0;
    M_AXI_ARREADY  = 1'b0;
    M_AXI_RVALID   = 1'b0;
    M_AXI_RID      = 3'd0;
    M_AXI_RDATA    = 64'd0;
    M_AXI_RRESP    = 2'd0;
    M_AXI_RLAST    = 1'b0;
    M_AXIS_TREADY  = 1'b0;
    S_AXIS_TVALID  = 1'b0;
    S_AXIS_TDATA   = 128'd0;
    S_AXIS_TLAST   = 1'b0;
    QREQn          = 1'b1;

    // The run must begin from unknown state, or it shows nothing
    #(PERIOD_NS * 2.25);
    start_unknown = $isunknown(control);
    if (!start_unknown) $error("control outputs known before the first reset: %b", control);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(PERIOD_NS / 4.0);
    rst_n = 1'b1;
    checking = 1'b1;

    repeat (IDLE_CYCLES / 2) @(posedge clk);
    axil_read(REG_ID, id_data, id_resp);
    if (id_data !== ID_VALUE || id_resp !== RESP_OKAY) begin
      $error("ID read 0x%08x with RRESP %b, expected 0x%08x with OKAY", id_data, id_resp, ID_VALUE);
    end
    repeat (IDLE_CYCLES / 2) @(posedge clk);

    if (start_unknown && unknown == 0 && id_data === ID_VALUE && id_resp === RESP_OKAY) begin
      $display(
          "PASS xstart: unknown before reset, every control output known in the %0d cycles after it, ID 0x%08x",
          checked, id_data);
    end else begin
      $display(
          "FAIL xstart: %0d of %0d cycles after reset with an unknown control output, ID 0x%08x",
          unknown, checked, id_data);
    end
    $finish;
  end

endmodule
