// APB4 slave that turns each transfer into one register-port access.
module ldm_apb_slv (
    input wire clk,
    input wire rst_n,

    // APB
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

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

  // An access is passed on once per transfer, from the setup phase or, when
  // the logic leaves reset in the middle of a transfer, from its access phase.
  reg  issued;
  wire issue = psel && !issued;

  // ACCESS CAPTURE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_valid <= 1'b0;
      issued   <= 1'b0;
    end else begin
      rg_valid <= issue;
      if (issue) begin
        issued <= 1'b1;
      end else if (rg_done) begin
        issued <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_write <= 1'b0;
      rg_addr  <= 12'd0;
      rg_wdata <= 32'd0;
      rg_wstrb <= 4'd0;
    end else if (issue) begin
      rg_write <= pwrite;
      rg_addr  <= paddr & 12'hFFC;
      rg_wdata <= pwdata;
      rg_wstrb <= pwrite ? pstrb : 4'd0;
    end
  end

  // COMPLETION
  // The register block answers only an access issued here, so its done and
  // error flops drive the bus directly.
  assign rg_sel  = psel;
  assign pready  = rg_done;
  assign pslverr = rg_err;
  assign prdata  = rg_rdata;

  wire unused_ok = &{1'b0, penable, pprot};

endmodule
