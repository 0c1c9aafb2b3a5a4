// Formal model of the two-port 256 x 32 macro adapter, with free read data.
module ldm_macro_2p_256x32 (
    input  wire        clk,
    input  wire        wr_en,
    input  wire [ 7:0] wr_addr,
    input  wire [31:0] wr_data,
    input  wire        rd_en,
    input  wire [ 7:0] rd_addr,
    output reg  [31:0] rd_data
);

  // No read-engine property looks at data words, so the stored words are not
  // modelled and every read returns any value.
  wire [31:0] any_word;

  always @(posedge clk) begin
    if (rd_en) rd_data <= any_word;
  end

endmodule
