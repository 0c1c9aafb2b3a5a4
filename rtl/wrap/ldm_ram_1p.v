// Single-port RAM wrapper, one read or one write per cycle.
module ldm_ram_1p #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output reg  [        WIDTH-1:0] rdata,
    output wire                     sel
);

  // Read data appears two cycles after a read (en high, we low) and holds
  // until the next read returns.

  localparam integer AW = $clog2(DEPTH);
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_W = 32;
  localparam integer MACRO_D = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam integer MACRO_AW = $clog2(MACRO_D);
  localparam integer NCOL = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer NBANK = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer BANKW = (NBANK > 1) ? $clog2(NBANK) : 1;
  localparam integer PADW = NCOL * MACRO_W;

  wire rd_en = en && !we;

  assign sel = en;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [   AW-1:0] rd_addr_q;
      reg             rd_en_q;

      always @(posedge clk) begin
        if (en && we) mem[addr] <= wdata;
      end

      always @(posedge clk) begin
        rd_en_q <= rd_en;
        if (rd_en) rd_addr_q <= addr;
        if (rd_en_q) rdata <= mem[rd_addr_q];
      end

    end else begin : g_macro

      // MACRO TILES
      wire [ PADW-1:0] wdata_pad;
      wire [ PADW-1:0] bank_dout [0:NBANK-1];
      wire [BANKW-1:0] bank_sel;
      reg  [BANKW-1:0] rd_bank_q;
      wire [ PADW-1:0] bank_pick;

      if (NBANK > 1) begin : g_bank_mux
        assign bank_pick = bank_dout[rd_bank_q];
      end else begin : g_bank_one
        assign bank_pick = bank_dout[0];
      end
      reg rd_en_q;

      assign wdata_pad = {{(PADW - WIDTH) {1'b0}}, wdata};

      if (NBANK > 1) begin : g_banked
        assign bank_sel = addr[AW-1:MACRO_AW];
      end else begin : g_single
        assign bank_sel = 1'b0;
      end

      genvar bank;
      genvar col;
      for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_bank
        wire                bank_en = en && (bank_sel == bank);
        wire [MACRO_AW-1:0] bank_addr;

        if (AW >= MACRO_AW) begin : g_addr_full
          assign bank_addr = addr[MACRO_AW-1:0];
        end else begin : g_addr_short
          assign bank_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
        end

        for (col = 0; col < NCOL; col = col + 1) begin : g_col
          if (MACRO_D == 256) begin : g_256
            ldm_macro_1p_256x32 u_macro (
                .clk  (clk),
                .en   (bank_en),
                .we   (we),
                .addr (bank_addr),
                .wdata(wdata_pad[col*MACRO_W+:MACRO_W]),
                .rdata(bank_dout[bank][col*MACRO_W+:MACRO_W])
            );
          end else if (MACRO_D == 512) begin : g_512
            ldm_macro_1p_512x32 u_macro (
                .clk  (clk),
                .en   (bank_en),
                .we   (we),
                .addr (bank_addr),
                .wdata(wdata_pad[col*MACRO_W+:MACRO_W]),
                .rdata(bank_dout[bank][col*MACRO_W+:MACRO_W])
            );
          end else begin : g_1024
            ldm_macro_1p_1024x32 u_macro (
                .clk  (clk),
                .en   (bank_en),
                .we   (we),
                .addr (bank_addr),
                .wdata(wdata_pad[col*MACRO_W+:MACRO_W]),
                .rdata(bank_dout[bank][col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Register the macro output before any logic, because its access time
      // is about half the clock period.
      always @(posedge clk) begin
        rd_en_q <= rd_en;
        if (rd_en) rd_bank_q <= bank_sel;
        if (rd_en_q) rdata <= bank_pick[WIDTH-1:0];
      end

    end
  endgenerate

endmodule
