// Testbench wrapper of the LQ top level with power observation taps.
module tb_lq (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        PSEL,
    input  logic        PENABLE,
    input  logic        PWRITE,
    input  logic [11:0] PADDR,
    input  logic [31:0] PWDATA,
    input  logic [ 3:0] PSTRB,
    input  logic [ 2:0] PPROT,
    output logic [31:0] PRDATA,
    output logic        PREADY,
    output logic        PSLVERR,
    output logic [31:0] HADDR,
    output logic [ 1:0] HTRANS,
    output logic        HWRITE,
    output logic [ 2:0] HSIZE,
    output logic [ 2:0] HBURST,
    output logic [ 3:0] HPROT,
    output logic        HMASTLOCK,
    output logic [31:0] HWDATA,
    input  logic [31:0] HRDATA,
    input  logic        HREADY,
    input  logic        HRESP,
    output logic        irq_done,
    output logic        irq_error,
    input  logic        QREQn,
    output logic        QACCEPTn,
    output logic        QDENY,
    output logic        QACTIVE,
    output logic [13:0] core_gate_en,      // unit clock gate enables
    output logic        core_sram_sel_any  // any SRAM select
);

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

  // POWER TAPS
  assign core_gate_en      = u_dut.u_core.core_gate_en;
  assign core_sram_sel_any = u_dut.u_core.core_sram_sel_any;

endmodule
