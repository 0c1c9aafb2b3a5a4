// SG13G2 single-port 512 x 32 SRAM macro.
module ldm_macro_1p_512x32 (
    input  wire        clk,
    input  wire        en,
    input  wire        we,
    input  wire [ 8:0] addr,
    input  wire [31:0] wdata,
    output wire [31:0] rdata
);

  // The delay pin must be tied high, and the BIST port stays disabled.
  RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
      .A_CLK      (clk),
      .A_MEN      (en),
      .A_WEN      (we),
      .A_REN      (!we),
      .A_ADDR     (addr),
      .A_DIN      (wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata),
      .A_BM       ({32{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({9{1'b0}}),
      .A_BIST_DIN (32'd0),
      .A_BIST_BM  (32'd0)
  );

endmodule
