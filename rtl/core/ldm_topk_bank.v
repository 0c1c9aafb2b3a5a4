// Histogram bank: 256 bin counts in a two-port RAM with per-bin valid flags and increment forwarding.
module ldm_topk_bank #(
    parameter integer COUNT_W = 21
) (
    input wire clk,
    input wire rst_n,

    input wire clear,  // every bin back to zero

    // INCREMENTS
    input wire       inc_valid,
    input wire [7:0] inc_bin,

    // BOUNDARY SEARCH
    input  wire               look_valid,
    input  wire [        7:0] look_bin,
    output wire [COUNT_W-1:0] look_count,  // two cycles after look_valid

    output wire ram_sel
);

  // BIN FLAGS
  // A bin whose flag is clear counts zero and is never read, so the RAM
  // needs no clearing and no unwritten word is used.
  reg  [      255:0] bin_used;

  // RAM
  wire               ram_wr_en;
  wire [        7:0] ram_wr_addr;
  wire [COUNT_W-1:0] ram_wr_data;
  wire               ram_rd_en;
  wire [        7:0] ram_rd_addr;
  wire [COUNT_W-1:0] ram_rd_data;

  assign ram_rd_addr = inc_valid ? inc_bin : look_bin;
  assign ram_rd_en   = (inc_valid && bin_used[inc_bin]) || (look_valid && bin_used[look_bin]);

  ldm_ram_2p #(
      .DEPTH(256),
      .WIDTH(COUNT_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .sel    (ram_sel)
  );

  // INCREMENT PIPELINE
  reg inc_valid_s1;
  reg [7:0] inc_bin_s1;
  reg inc_read_s1;
  reg inc_valid_s2;
  reg [7:0] inc_bin_s2;
  reg inc_read_s2;
  reg look_read_s1;
  reg look_read_s2;

  // The bin is read two cycles before its write, and a read in the cycle of
  // a write to the same word is undefined, so the two writes before this
  // one are forwarded instead of the RAM word whenever they hit the bin.
  reg prev_valid_w1;
  reg [7:0] prev_bin_w1;
  reg [COUNT_W-1:0] prev_count_w1;
  reg prev_valid_w2;
  reg [7:0] prev_bin_w2;
  reg [COUNT_W-1:0] prev_count_w2;

  wire hit_w1 = prev_valid_w1 && (prev_bin_w1 == inc_bin_s2);
  wire hit_w2 = prev_valid_w2 && (prev_bin_w2 == inc_bin_s2);
  wire [COUNT_W-1:0] base_count = hit_w1 ? prev_count_w1 :
      hit_w2 ? prev_count_w2 : inc_read_s2 ? ram_rd_data : {COUNT_W{1'b0}};

  assign ram_wr_en   = inc_valid_s2;
  assign ram_wr_addr = inc_bin_s2;
  assign ram_wr_data = base_count + {{(COUNT_W - 1) {1'b0}}, 1'b1};
  assign look_count  = look_read_s2 ? ram_rd_data : {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_s1  <= 1'b0;
      inc_read_s1   <= 1'b0;
      inc_valid_s2  <= 1'b0;
      inc_read_s2   <= 1'b0;
      look_read_s1  <= 1'b0;
      look_read_s2  <= 1'b0;
      prev_valid_w1 <= 1'b0;
      prev_valid_w2 <= 1'b0;
      bin_used      <= 256'd0;
    end else begin
      inc_valid_s1  <= inc_valid;
      inc_read_s1   <= inc_valid && bin_used[inc_bin];
      inc_valid_s2  <= inc_valid_s1;
      inc_read_s2   <= inc_read_s1;
      look_read_s1  <= look_valid && !inc_valid && bin_used[look_bin];
      look_read_s2  <= look_read_s1;
      prev_valid_w1 <= inc_valid_s2;
      prev_valid_w2 <= prev_valid_w1;
      if (clear) bin_used <= 256'd0;
      else if (inc_valid_s2) bin_used[inc_bin_s2] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    inc_bin_s1 <= inc_bin;
    inc_bin_s2 <= inc_bin_s1;
    if (inc_valid_s2) begin
      prev_bin_w1   <= inc_bin_s2;
      prev_count_w1 <= ram_wr_data;
    end
    prev_bin_w2   <= prev_bin_w1;
    prev_count_w2 <= prev_count_w1;
  end

endmodule
