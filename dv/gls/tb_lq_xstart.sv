// Start of the synthesized LQ netlist from unknown state, with every control output checked after reset.
`timescale 1ns / 1ps
module tb_lq_xstart;

  localparam real PERIOD_NS = 15.625;
  localparam integer RESET_CYCLES = 8;
  localparam integer IDLE_CYCLES = 400;
  localparam integer APB_LIMIT = 32;
  localparam [11:0] REG_ID = 12'h000;
  localparam [31:0] ID_VALUE = 32'h4C44_4D31;

  // PORTS
  reg         clk;
  reg         rst_n;
  reg         PSEL;
  reg         PENABLE;
  reg         PWRITE;
  reg  [11:0] PADDR;
  reg  [31:0] PWDATA;
  reg  [ 3:0] PSTRB;
  reg  [ 2:0] PPROT;
  wire [31:0] PRDATA;
  wire        PREADY;
  wire        PSLVERR;
  wire [31:0] HADDR;
  wire [ 1:0] HTRANS;
  wire        HWRITE;
  wire [ 2:0] HSIZE;
  wire [ 2:0] HBURST;
  wire [ 3:0] HPROT;
  wire        HMASTLOCK;
  wire [31:0] HWDATA;
  reg  [31:0] HRDATA;
  reg         HREADY;
  reg         HRESP;
  wire        irq_done;
  wire        irq_error;
  reg         QREQn;
  wire        QACCEPTn;
  wire        QDENY;
  wire        QACTIVE;

  ldm_lq_top u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .PSEL     (PSEL),
      .PENABLE  (PENABLE),
      .PWRITE   (PWRITE),
      .PADDR    (PADDR),
      .PWDATA   (PWDATA),
      .PSTRB    (PSTRB),
      .PPROT    (PPROT),
      .PRDATA   (PRDATA),
      .PREADY   (PREADY),
      .PSLVERR  (PSLVERR),
      .HADDR    (HADDR),
      .HTRANS   (HTRANS),
      .HWRITE   (HWRITE),
      .HSIZE    (HSIZE),
      .HBURST   (HBURST),
      .HPROT    (HPROT),
      .HMASTLOCK(HMASTLOCK),
      .HWDATA   (HWDATA),
      .HRDATA   (HRDATA),
      .HREADY   (HREADY),
      .HRESP    (HRESP),
      .irq_done (irq_done),
      .irq_error(irq_error),
      .QREQn    (QREQn),
      .QACCEPTn (QACCEPTn),
      .QDENY    (QDENY),
      .QACTIVE  (QACTIVE)
  );

  // CLOCK
  initial clk = 1'b0;
  always #(PERIOD_NS / 2.0) clk = !clk;

  // CONTROL OUTPUT CHECK
  // Outputs are sampled in the middle of the cycle, after the rising edge has settled.
  wire [17:0] control = {
    HTRANS,
    HWRITE,
    HSIZE,
    HBURST,
    HMASTLOCK,
    PREADY,
    PSLVERR,
    irq_done,
    irq_error,
    QACCEPTn,
    QDENY,
    QACTIVE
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
              "cycle %0d after reset: unknown control output HTRANS=%b HWRITE=%b HSIZE=%b HBURST=%b HMASTLOCK=%b PREADY=%b PSLVERR=%b irq_done=%b irq_error=%b QACCEPTn=%b QDENY=%b QACTIVE=%b",
              checked, HTRANS, HWRITE, HSIZE, HBURST, HMASTLOCK, PREADY, PSLVERR, irq_done,
              irq_error, QACCEPTn, QDENY, QACTIVE);
        end
      end
    end
  end

  // APB READ
  task automatic apb_read(input [11:0] addr, output [31:0] data, output error);
    integer waited;
    begin
      @(posedge clk);
      PSEL    <= 1'b1;
      PENABLE <= 1'b0;
      PWRITE  <= 1'b0;
      PADDR   <= addr;
      @(posedge clk);
      PENABLE <= 1'b1;
      waited = 0;
      @(posedge clk);
      while (PREADY !== 1'b1 && waited < APB_LIMIT) begin
        waited = waited + 1;
        @(posedge clk);
      end
      if (PREADY !== 1'b1)
        $fatal(1, "APB read of 0x%03x: no PREADY in %0d cycles", addr, APB_LIMIT);
      data  = PRDATA;
      error = PSLVERR;
      PSEL    <= 1'b0;
      PENABLE <= 1'b0;
    end
  endtask

  // SEQUENCE
  reg [31:0] id_data;
  reg        id_error;
  reg        start_unknown;

  initial begin
    checking = 1'b0;
    checked  = 0;
    unknown  = 0;

    // Inputs idle from time zero, every flop and RAM word unknown
    rst_n   = 1'b1;
    PSEL    = 1'b0;
    PENABLE = 1'b0;
    PWRITE  = 1'b0;
    PADDR   = 12'd0;
    PWDATA  = 32'd0;
    PSTRB   = 4'd0;
    PPROT   = 3'd0;
    HRDATA  = 32'd0;
    HREADY  = 1'b1;
    HRESP   = 1'b0;
    QREQn   = 1'b1;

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
    apb_read(REG_ID, id_data, id_error);
    if (id_data !== ID_VALUE || id_error !== 1'b0) begin
      $error("ID read 0x%08x with PSLVERR %b, expected 0x%08x with PSLVERR 0", id_data, id_error,
             ID_VALUE);
    end
    repeat (IDLE_CYCLES / 2) @(posedge clk);

    if (start_unknown && unknown == 0 && id_data === ID_VALUE && id_error === 1'b0) begin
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
