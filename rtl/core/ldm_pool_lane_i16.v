// One int16 pooling lane: term, saturating accumulation and two bag buffers.
module ldm_pool_lane_i16 #(
    parameter integer DEPTH = 64,  // elements of one bag in this lane
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,
    input wire cfg_weighted,

    // ELEMENT IN, STAGE 0
    input wire              in_en,
    input wire [      15:0] in_x,
    input wire [      15:0] in_weight,
    input wire [ADDR_W-1:0] in_addr,
    input wire              in_buf,
    input wire              in_first,   // first lookup of the bag, write the term

    // READ-OUT
    input  wire              out_rd_en,
    input  wire              out_rd_buf,
    input  wire [ADDR_W-1:0] out_rd_addr,
    output wire [      31:0] out_rd_data,  // two cycles after out_rd_en

    output wire ram_sel
);

  localparam [31:0] SAT_MAX = 32'h7FFF_FFFF;
  localparam [31:0] SAT_MIN = 32'h8000_0000;

  // STAGE CONTROL
  reg              en_s1;
  reg              en_s2;
  reg              wen_s3;
  reg              first_s1;
  reg              first_s2;
  reg              buf_s1;
  reg              buf_s2;
  reg              buf_s3;
  reg [ADDR_W-1:0] addr_s1;
  reg [ADDR_W-1:0] addr_s2;
  reg [ADDR_W-1:0] addr_s3;
  reg              out_buf_q1;
  reg              out_buf_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_s1      <= 1'b0;
      en_s2      <= 1'b0;
      wen_s3     <= 1'b0;
      out_buf_q1 <= 1'b0;
      out_buf_q2 <= 1'b0;
    end else begin
      en_s1      <= in_en;
      en_s2      <= en_s1;
      wen_s3     <= en_s2;
      out_buf_q1 <= out_rd_buf;
      out_buf_q2 <= out_buf_q1;
    end
  end

  always @(posedge clk) begin
    if (in_en) begin
      first_s1 <= in_first;
      buf_s1   <= in_buf;
      addr_s1  <= in_addr;
    end
    if (en_s1) begin
      first_s2 <= first_s1;
      buf_s2   <= buf_s1;
      addr_s2  <= addr_s1;
    end
    if (en_s2) begin
      buf_s3  <= buf_s2;
      addr_s3 <= addr_s2;
    end
  end

  // TERM
  // Operands only load for a valid element, so an idle lane does not toggle
  // the multiplier or the adder.
  reg  [15:0] x_s1;
  reg  [15:0] x_s2;
  wire [31:0] product_s2;

  always @(posedge clk) begin
    if (in_en && !cfg_weighted) x_s1 <= in_x;
    if (en_s1 && !cfg_weighted) x_s2 <= x_s1;
  end

  ldm_mul16 #(
      .A_SIGNED(1),
      .B_SIGNED(1)
  ) u_mul (
      .clk   (clk),
      .in_en (in_en && cfg_weighted),
      .mid_en(en_s1 && cfg_weighted),
      .a     (in_x),
      .b     (in_weight),
      .p     (product_s2)
  );

  wire [31:0] term_s2 = cfg_weighted ? product_s2 : {{16{x_s2[15]}}, x_s2};

  // ACCUMULATE
  // The buffer is read in stage 0 and written in stage 3. The same element
  // returns at the earliest four words later (dim 8), after the write.
  wire [63:0] acc_rd_data;
  wire [31:0] acc_s2 = buf_s2 ? acc_rd_data[63:32] : acc_rd_data[31:0];
  wire [32:0] sum_s2 = {acc_s2[31], acc_s2} + {term_s2[31], term_s2};
  wire        over_s2 = sum_s2[32] != sum_s2[31];
  wire [31:0] sat_s2 = over_s2 ? (sum_s2[32] ? SAT_MIN : SAT_MAX) : sum_s2[31:0];
  reg  [31:0] sum_s3;

  always @(posedge clk) begin
    if (en_s2) sum_s3 <= first_s2 ? term_s2 : sat_s2;
  end

  // BAG BUFFERS
  wire [1:0] buf_sel;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_buf
      wire out_here = out_rd_en && (out_rd_buf == bank);
      wire acc_here = in_en && !in_first && (in_buf == bank);

      ldm_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(32)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wen_s3 && (buf_s3 == bank)),
          .wr_addr(addr_s3),
          .wr_data(sum_s3),
          .rd_en  (out_here || acc_here),
          .rd_addr(out_here ? out_rd_addr : in_addr),
          .rd_data(acc_rd_data[bank*32+:32]),
          .sel    (buf_sel[bank])
      );
    end
  endgenerate

  assign out_rd_data = out_buf_q2 ? acc_rd_data[63:32] : acc_rd_data[31:0];
  assign ram_sel = |buf_sel;

endmodule
