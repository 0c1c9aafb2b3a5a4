// Bound checker for the bfloat16 pooled-vector read-out: queue room, beat order and buffer release.
module ldm_pool_vec_chk #(
    parameter integer PIPE = 8
) (
    input wire            clk,
    input wire            rst_n,
    input wire            go,
    input wire            flush,
    input wire            drain,
    input wire            dropping,
    input wire [PIPE-1:0] p_valid,
    input wire            dat_full,
    input wire            vec_valid,
    input wire            vec_ready,
    input wire            vec_last,
    input wire [    15:0] vec_bag,
    input wire [     1:0] buf_free,
    input wire            read_go,
    input wire            out_idle,
    input wire            rec_valid,
    input wire [     5:0] rec_count,
    input wire            rec_empty
);

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // Bag of the packet on the port side, for the bag order
  reg        sent_any;
  reg [15:0] sent_bag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_any <= 1'b0;
      sent_bag <= 16'd0;
    end else if (go) begin
      sent_any <= 1'b0;
    end else if (vec_valid && vec_ready && vec_last) begin
      sent_any <= 1'b1;
      sent_bag <= vec_bag;
    end
  end

  // FINISHED BAGS
  // The mean scales by a table reciprocal of the lookup count, so a bag that
  // is not empty must hold 1 to 32 lookups.
  a_bag_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_empty |-> rec_count >= 6'd1 && rec_count <= 6'd32);

  // DATA QUEUE
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid[PIPE-1] |-> !dat_full);

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go || flush)
      vec_valid && !vec_ready |=> vec_valid && $stable(
      {vec_last, vec_bag}
  ));

  a_bags_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || go)
      vec_valid && vec_ready && sent_any |-> vec_bag > sent_bag);

  // BUFFERS AND DROPPING
  a_one_buffer_freed :
  assert property (@(posedge clk) disable iff (!rst_n) buf_free != 2'b11);

  a_drop_starts_draining :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      dropping
  ) |-> $past(
      drain
  ));

  a_no_read_when_dropping :
  assert property (@(posedge clk) disable iff (!rst_n) dropping |-> !read_go);

  a_flush_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> out_idle && drain);

endmodule

bind ldm_pool_vec ldm_pool_vec_chk #(.PIPE(PIPE)) u_ldm_pool_vec_chk (.*);
