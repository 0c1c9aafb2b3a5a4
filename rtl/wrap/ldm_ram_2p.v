// Two-port RAM wrapper with one write port and one read port.
module ldm_ram_2p #(
    parameter integer DEPTH = 128,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output reg  [        WIDTH-1:0] rd_data,
    output wire                     sel
);

  // Read data appears two cycles after rd_en and holds until the next read
  // returns. A read of the word written in the same cycle is undefined.

  localparam integer AW = $clog2(DEPTH);
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_W = 32;
  localparam integer MACRO_D = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam integer MACRO_AW = $clog2(MACRO_D);
  localparam integer NCOL = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer NBANK = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer BANKW = (NBANK > 1) ? $clog2(NBANK) : 1;
  localparam integer PADW = NCOL * MACRO_W;

  assign sel = wr_en | rd_en;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [   AW-1:0] rd_addr_q;
      reg             rd_en_q;

      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      always @(posedge clk) begin
        rd_en_q <= rd_en;
        if (rd_en) rd_addr_q <= rd_addr;
        if (rd_en_q) rd_data <= mem[rd_addr_q];
      end

    end else begin : g_macro

      // MACRO TILES
      wire [ PADW-1:0] wr_data_pad;
      wire [ PADW-1:0] bank_dout   [0:NBANK-1];
      wire [BANKW-1:0] wr_bank;
      wire [BANKW-1:0] rd_bank;
      reg  [BANKW-1:0] rd_bank_q;
      wire [ PADW-1:0] bank_sel;

      if (NBANK > 1) begin : g_bank_mux
        assign bank_sel = bank_dout[rd_bank_q];
      end else begin : g_bank_one
        // One bank leaves the bank register and the padding unread
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_bank = ^{rd_bank_q, bank_sel};
        /* verilator lint_on UNUSEDSIGNAL */
        assign bank_sel = bank_dout[0];
      end
      reg rd_en_q;

      assign wr_data_pad = {{(PADW - WIDTH) {1'b0}}, wr_data};

      if (NBANK > 1) begin : g_banked
        assign wr_bank = wr_addr[AW-1:MACRO_AW];
        assign rd_bank = rd_addr[AW-1:MACRO_AW];
      end else begin : g_single
        assign wr_bank = 1'b0;
        assign rd_bank = 1'b0;
      end

      genvar bank;
      genvar col;
      for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_bank
        wire                bank_wr_en = wr_en && (wr_bank == bank);
        wire                bank_rd_en = rd_en && (rd_bank == bank);
        wire [MACRO_AW-1:0] bank_wr_addr;
        wire [MACRO_AW-1:0] bank_rd_addr;

        if (AW >= MACRO_AW) begin : g_addr_full
          assign bank_wr_addr = wr_addr[MACRO_AW-1:0];
          assign bank_rd_addr = rd_addr[MACRO_AW-1:0];
        end else begin : g_addr_short
          assign bank_wr_addr = {{(MACRO_AW - AW) {1'b0}}, wr_addr};
          assign bank_rd_addr = {{(MACRO_AW - AW) {1'b0}}, rd_addr};
        end

        for (col = 0; col < NCOL; col = col + 1) begin : g_col
          if (MACRO_D == 64) begin : g_64
            ldm_macro_2p_64x32 u_macro (
                .clk    (clk),
                .wr_en  (bank_wr_en),
                .wr_addr(bank_wr_addr),
                .wr_data(wr_data_pad[col*MACRO_W+:MACRO_W]),
                .rd_en  (bank_rd_en),
                .rd_addr(bank_rd_addr),
                .rd_data(bank_dout[bank][col*MACRO_W+:MACRO_W])
            );
          end else if (MACRO_D == 256) begin : g_256
            ldm_macro_2p_256x32 u_macro (
                .clk    (clk),
                .wr_en  (bank_wr_en),
                .wr_addr(bank_wr_addr),
                .wr_data(wr_data_pad[col*MACRO_W+:MACRO_W]),
                .rd_en  (bank_rd_en),
                .rd_addr(bank_rd_addr),
                .rd_data(bank_dout[bank][col*MACRO_W+:MACRO_W])
            );
          end else if (MACRO_D == 512) begin : g_512
            ldm_macro_2p_512x32 u_macro (
                .clk    (clk),
                .wr_en  (bank_wr_en),
                .wr_addr(bank_wr_addr),
                .wr_data(wr_data_pad[col*MACRO_W+:MACRO_W]),
                .rd_en  (bank_rd_en),
                .rd_addr(bank_rd_addr),
                .rd_data(bank_dout[bank][col*MACRO_W+:MACRO_W])
            );
          end else begin : g_1024
            ldm_macro_2p_1024x32 u_macro (
                .clk    (clk),
                .wr_en  (bank_wr_en),
                .wr_addr(bank_wr_addr),
                .wr_data(wr_data_pad[col*MACRO_W+:MACRO_W]),
                .rd_en  (bank_rd_en),
                .rd_addr(bank_rd_addr),
                .rd_data(bank_dout[bank][col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Register the macro output before any logic, because its access time
      // is about half the clock period.
      always @(posedge clk) begin
        rd_en_q <= rd_en;
        if (rd_en) rd_bank_q <= rd_bank;
        if (rd_en_q) rd_data <= bank_sel[WIDTH-1:0];
      end

    end
  endgenerate

endmodule
