// Simulation model of the two-port 64 x 32 SRAM macro adapter.
module ldm_macro_2p_64x32 (
    input  wire        clk,
    input  wire        wr_en,
    input  wire [ 5:0] wr_addr,
    input  wire [31:0] wr_data,
    input  wire        rd_en,
    input  wire [ 5:0] rd_addr,
    output reg  [31:0] rd_data
);

  reg [31:0] mem[0:64-1];

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // The macro has no conflict handling, so a read of the word being written
  // returns unknown data.
  always @(posedge clk) begin
    if (rd_en) begin
      if (wr_en && (wr_addr == rd_addr)) rd_data <= {32{1'bx}};
      else rd_data <= mem[rd_addr];
    end
  end

endmodule
