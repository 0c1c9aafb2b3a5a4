// Bound checker for every flop FIFO of the index fetcher and pooling.
module ldm_idx_fifo_chk #(
    parameter integer DEPTH = 8,
    parameter integer CNTW  = 4,
    parameter integer PUSHW = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire [PUSHW-1:0] push_count,
    input wire             pop,
    input wire [ CNTW-1:0] count,
    input wire             empty,
    input wire             full
);

  // The unit's clock is gated and stops during reset, so samples taken before
  // reset are stale until one edge has passed after it.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // LEVEL
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   (32'(count) + 32'(push_count) - 32'(pop)) <= DEPTH);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pop |-> !empty);
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   (empty == (count == 0)) && (full == (32'(count) == DEPTH)));

endmodule

bind ldm_idx_fifo ldm_idx_fifo_chk #(
    .DEPTH(DEPTH),
    .CNTW (CNTW),
    .PUSHW(PUSHW)
) u_ldm_idx_fifo_chk (.*);
