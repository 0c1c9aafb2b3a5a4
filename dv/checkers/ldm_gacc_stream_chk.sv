// Bound checker for the LB gradient source: bag buffer occupancy and fill order.
module ldm_gacc_stream_chk #(
    parameter integer GBUF = 2,
    parameter integer GSW  = 1
) (
    input wire            clk,
    input wire            rst_n,
    input wire            go,
    input wire            gq_keep,
    input wire            beat_keep,
    input wire            fill_close,
    input wire            buf_release,
    input wire [ GSW-1:0] fill_ptr,
    input wire [ GSW-1:0] free_ptr,
    input wire [   GSW:0] alloc_count,
    input wire [   GSW:0] wait_count,
    input wire [GBUF-1:0] filled,
    input wire            gr_valid
);

  localparam [GSW:0] BAGS = GBUF[GSW:0];

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // OCCUPANCY
  // Every allocated bag is either waiting for its beats or whole in the buffer.
  a_alloc_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) alloc_count <= BAGS);

  a_wait_within_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wait_count <= alloc_count);

  a_filled_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $countones(
      filled
  ) == alloc_count - wait_count);

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      gq_keep && !buf_release |-> alloc_count < BAGS);

  // FILL AND RELEASE
  // A beat is written only into a requested bag that is not yet whole, and
  // the accumulator releases only whole bags.
  a_fill_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      beat_keep |-> (wait_count != 0) && !filled[fill_ptr]);

  a_release_whole :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      buf_release |-> filled[free_ptr]);

  a_arrival_after_close :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go)
      fill_close |=> gr_valid);

endmodule

bind ldm_gacc_stream ldm_gacc_stream_chk #(
    .GBUF(GBUF),
    .GSW (GSW)
) u_ldm_gacc_stream_chk (.*);
