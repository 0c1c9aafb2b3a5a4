// Simulation model of the single-port 1024 x 32 SRAM macro adapter.
module ldm_macro_1p_1024x32 (
    input  wire        clk,
    input  wire        en,
    input  wire        we,
    input  wire [ 9:0] addr,
    input  wire [31:0] wdata,
    output reg  [31:0] rdata
);

  reg [31:0] mem[0:1024-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

endmodule
