// SG13G2 two-port 64 x 32 SRAM macro, port A writes and port B reads.
module ldm_macro_2p_64x32 (
    input  wire        clk,
    input  wire        wr_en,
    input  wire [ 5:0] wr_addr,
    input  wire [31:0] wr_data,
    input  wire        rd_en,
    input  wire [ 5:0] rd_addr,
    output wire [31:0] rd_data
);

  // Port A only writes, so its read data stays unconnected inside.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] write_port_dout;
  /* verilator lint_on UNUSEDSIGNAL */

  // The delay pins must be tied high. This size has no bit mask and no BIST port.
  RM_IHPSG13_2P_64x32_c2 u_sram (
      .A_CLK (clk),
      .A_MEN (wr_en),
      .A_WEN (wr_en),
      .A_REN (1'b0),
      .A_ADDR(wr_addr),
      .A_DIN (wr_data),
      .A_DLY (1'b1),
      .A_DOUT(write_port_dout),
      .B_CLK (clk),
      .B_MEN (rd_en),
      .B_WEN (1'b0),
      .B_REN (rd_en),
      .B_ADDR(rd_addr),
      .B_DIN (32'd0),
      .B_DLY (1'b1),
      .B_DOUT(rd_data)
  );

endmodule
