// Bound checker for the flop FIFO wrapper: flags, pointers and the output register.
module ldm_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2,
    parameter integer PW    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter integer CW    = $clog2(DEPTH + 1)
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_ready,
    input wire             out_valid,
    input wire [WIDTH-1:0] out_data,
    input wire [   PW-1:0] wr_ptr,
    input wire [   PW-1:0] rd_ptr,
    input wire [   CW-1:0] count,
    input wire [WIDTH-1:0] head_word  // storage word at the read pointer
);

  // The ready and valid flags are registered, so they agree with the count
  // only from the first clock edge after reset.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // The read pointer plus the count, wrapped at the depth
  wire [31:0] rd_plus_count = 32'(rd_ptr) + 32'(count);
  wire [31:0] wr_expected = (rd_plus_count >= DEPTH) ? rd_plus_count - DEPTH : rd_plus_count;

  // FLAGS AND POINTERS
  // The slot proofs use these as induction invariants of the operation queue.
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(DEPTH));
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      out_valid == (count != '0) && in_ready == (count != CW'(DEPTH)));
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr == PW'(wr_expected));
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_data == head_word);

endmodule

bind ldm_fifo ldm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_data (out_data),
    .wr_ptr   (wr_ptr),
    .rd_ptr   (rd_ptr),
    .count    (count),
    .head_word(storage[rd_ptr])
);
