// One bfloat16 pooling lane: binary32 term, in-order accumulation and two bag buffers.
module ldm_pool_lane_bf16 #(
    parameter integer DEPTH = 32,  // elements of one bag in this lane
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,
    input wire cfg_weighted,

    // ELEMENT IN, STAGE 0
    input wire              in_en,
    input wire [      15:0] in_x,       // bfloat16
    input wire [      15:0] in_weight,  // int16 with 14 fraction bits
    input wire [ADDR_W-1:0] in_addr,
    input wire              in_buf,
    input wire              in_first,   // first lookup of the bag, start from +0

    // READ-OUT
    input  wire              out_rd_en,
    input  wire              out_rd_buf,
    input  wire [ADDR_W-1:0] out_rd_addr,
    output wire [      31:0] out_rd_data,  // two cycles after out_rd_en

    output wire ram_sel
);

  `include "ldm_fp32.vh"

  // The term is ready at stage TERM_STAGE and the sum is written at WRITE_STAGE.
  localparam integer TERM_STAGE = 1 + LDM_FP32_MUL_LAT;
  localparam integer WRITE_STAGE = TERM_STAGE + LDM_FP32_ADD_LAT;
  localparam integer READ_STAGE = TERM_STAGE - 2;
  localparam integer CTRL_W = ADDR_W + 2;  // address, buffer and first flag

  // STAGE CONTROL
  // en[s] and ctrl[s] belong to the element in stage s, for s = 1 to WRITE_STAGE.
  reg [WRITE_STAGE:1] en;
  reg [   CTRL_W-1:0] ctrl       [1:WRITE_STAGE];
  reg                 out_buf_q1;
  reg                 out_buf_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en         <= {WRITE_STAGE{1'b0}};
      out_buf_q1 <= 1'b0;
      out_buf_q2 <= 1'b0;
    end else begin
      en         <= {en[WRITE_STAGE-1:1], in_en};
      out_buf_q1 <= out_rd_buf;
      out_buf_q2 <= out_buf_q1;
    end
  end

  integer stage;

  always @(posedge clk) begin
    if (in_en) ctrl[1] <= {in_first, in_buf, in_addr};
    for (stage = 2; stage <= WRITE_STAGE; stage = stage + 1) begin
      if (en[stage-1]) ctrl[stage] <= ctrl[stage-1];
    end
  end

  wire    [ADDR_W-1:0] read_addr = ctrl[READ_STAGE][ADDR_W-1:0];
  wire                 read_buf = ctrl[READ_STAGE][ADDR_W];
  wire                 read_first = ctrl[READ_STAGE][ADDR_W+1];
  wire    [ADDR_W-1:0] term_addr = ctrl[TERM_STAGE][ADDR_W-1:0];
  wire                 term_buf = ctrl[TERM_STAGE][ADDR_W];
  wire                 term_first = ctrl[TERM_STAGE][ADDR_W+1];
  wire    [ADDR_W-1:0] write_addr = ctrl[WRITE_STAGE][ADDR_W-1:0];
  wire                 write_buf = ctrl[WRITE_STAGE][ADDR_W];

  // STAGE 0, WEIGHT TO BINARY32
  // wf = w * 2^-14 is exact. A magnitude with z leading zeros in 16 bits has
  // the biased exponent 128 - z.
  wire                 weight_sign = in_weight[15];
  wire    [      15:0] weight_mag = weight_sign ? (~in_weight + 16'd1) : in_weight;
  reg     [       4:0] weight_zeros;
  integer              bit_index;

  always @(*) begin
    weight_zeros = 5'd16;
    for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
      if (weight_mag[bit_index]) weight_zeros = 5'd15 - bit_index[4:0];
    end
  end

  wire [14:0] weight_norm = weight_mag[14:0] << weight_zeros[3:0];
  wire [7:0] weight_exp = 8'd128 - {3'd0, weight_zeros};
  wire [31:0] weight_f32 = (|weight_mag) ? {weight_sign, weight_exp, weight_norm, 8'd0} : 32'd0;

  reg [15:0] x_delay[1:TERM_STAGE];
  reg [31:0] weight_s1;

  always @(posedge clk) begin
    if (in_en) x_delay[1] <= in_x;
    if (in_en && cfg_weighted) weight_s1 <= weight_f32;
  end

  // TERM
  // Sums skip the multiplier, whose operands then hold, and take the
  // widened element through a delay line of the same length.
  wire        product_valid;
  wire [31:0] product;

  ldm_fp32_mul u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (en[1] && cfg_weighted),
      .in_a      ({x_delay[1], 16'd0}),
      .in_b      (weight_s1),
      .out_valid (product_valid),
      .out_result(product)
  );

  always @(posedge clk) begin
    for (stage = 2; stage <= TERM_STAGE; stage = stage + 1) begin
      if (en[stage-1] && !cfg_weighted) x_delay[stage] <= x_delay[stage-1];
    end
  end

  wire [      31:0] term = product_valid ? product : {x_delay[TERM_STAGE], 16'd0};

  // ACCUMULATOR FORWARDING
  // The buffer is read two stages before the add and written as the sum
  // leaves the adder, so an element that returns fewer than six cycles
  // after its last add takes its sum from the adder output or from one of
  // the two results after it. Fewer than three cycles is not allowed, see
  // the lane checker.
  wire              sum_valid;
  wire [      31:0] sum;
  reg               late1_valid;
  reg  [CTRL_W-2:0] late1_key;
  reg  [      31:0] late1_sum;
  reg  [      31:0] late2_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late1_valid <= 1'b0;
    end else begin
      late1_valid <= sum_valid;
    end
  end

  always @(posedge clk) begin
    if (sum_valid) begin
      late1_key <= {write_buf, write_addr};
      late1_sum <= sum;
    end
    if (late1_valid) late2_sum <= late1_sum;
  end

  // The sources are compared one stage ahead and selected one-hot, so the
  // accumulator mux is an AND-OR of flops in front of the adder.
  wire [CTRL_W-2:0] next_key = ctrl[TERM_STAGE-1][CTRL_W-2:0];
  wire              next_buf = ctrl[TERM_STAGE-1][ADDR_W];
  wire              next_first = ctrl[TERM_STAGE-1][ADDR_W+1];
  wire [CTRL_W-2:0] adding_key = ctrl[WRITE_STAGE-1][CTRL_W-2:0];
  wire              next_hit0 = en[WRITE_STAGE-1] && (adding_key == next_key);
  wire              next_hit1 = sum_valid && ({write_buf, write_addr} == next_key);
  wire              next_hit2 = late1_valid && (late1_key == next_key);
  wire              next_stored = !next_first && !next_hit0 && !next_hit1 && !next_hit2;
  reg               hit0;
  reg               hit1;
  reg               hit2;
  reg               stored0;
  reg               stored1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit0    <= 1'b0;
      hit1    <= 1'b0;
      hit2    <= 1'b0;
      stored0 <= 1'b0;
      stored1 <= 1'b0;
    end else begin
      hit0    <= !next_first && next_hit0;
      hit1    <= !next_first && !next_hit0 && next_hit1;
      hit2    <= !next_first && !next_hit0 && !next_hit1 && next_hit2;
      stored0 <= next_stored && !next_buf;
      stored1 <= next_stored && next_buf;
    end
  end

  wire [63:0] buf_rd_data;
  wire [31:0] acc = ({32{hit0}} & sum) | ({32{hit1}} & late1_sum) | ({32{hit2}} & late2_sum) |
      ({32{stored0}} & buf_rd_data[31:0]) | ({32{stored1}} & buf_rd_data[63:32]);

  // ACCUMULATE
  ldm_fp32_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (en[TERM_STAGE]),
      .in_a      (acc),
      .in_b      (term),
      .in_sub    (1'b0),
      .out_valid (sum_valid),
      .out_result(sum)
  );

  // BAG BUFFERS
  wire [1:0] buf_sel;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_buf
      wire out_here = out_rd_en && (out_rd_buf == bank);
      wire acc_here = en[READ_STAGE] && !read_first && (read_buf == bank);

      ldm_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(32)
      ) u_ram (
          .clk    (clk),
          .wr_en  (sum_valid && (write_buf == bank)),
          .wr_addr(write_addr),
          .wr_data(sum),
          .rd_en  (out_here || acc_here),
          .rd_addr(out_here ? out_rd_addr : read_addr),
          .rd_data(buf_rd_data[bank*32+:32]),
          .sel    (buf_sel[bank])
      );
    end
  endgenerate

  assign out_rd_data = out_buf_q2 ? buf_rd_data[63:32] : buf_rd_data[31:0];
  assign ram_sel = |buf_sel;

endmodule
