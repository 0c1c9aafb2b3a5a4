// Bound checker for pooling: client handshakes, write order per bag and the job report.
module ldm_pool_chk #(
    parameter integer BUS_W = 32
) (
    input wire clk,
    input wire rst_n,

    input wire         go,
    input wire         active,
    input wire         end_seen,
    input wire [  7:0] cfg_dim,
    input wire [ 31:0] cfg_pooled,
    input wire [511:0] job_desc,

    input wire lk_valid,
    input wire lk_ready,
    input wire lk_end,
    input wire row_rsp_valid,
    input wire row_rsp_ready,

    input wire             out_req_valid,
    input wire             out_req_ready,
    input wire [     31:0] out_req_addr,
    input wire [      8:0] out_req_bytes,
    input wire [     23:0] out_req_item,
    input wire             out_req_more,
    input wire             out_req_barrier,
    input wire             out_dat_valid,
    input wire             out_dat_ready,
    input wire [BUS_W-1:0] out_dat_data,
    input wire             out_dat_last,
    input wire             out_ack_valid,

    input wire [1:0] buf_busy,
    input wire [1:0] buf_free,

    input wire        pool_done,
    input wire [15:0] pool_count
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

  localparam integer BUS_BYTES = BUS_W / 8;

  wire        req_take = out_req_valid && out_req_ready;
  wire        dat_take = out_dat_valid && out_dat_ready;

  // CHECKER STATE
  reg         job_open;
  reg  [15:0] desc_bags;
  reg         any_write;
  reg  [23:0] last_item;
  reg  [31:0] next_addr;  // continuation of the current bag
  reg  [31:0] bag_bytes;  // bytes requested for the current bag
  reg  [31:0] words_owed;  // data words of accepted requests not yet sent
  reg  [31:0] words_left;  // words left in the request being sent
  reg  [31:0] acks_owed;
  reg  [31:0] req_queue_words                                                     [0:15];
  reg  [ 3:0] q_head;
  reg  [ 3:0] q_tail;

  wire [31:0] req_words = ({23'd0, out_req_bytes} + BUS_BYTES - 1) / BUS_BYTES;
  wire [31:0] bag_base = cfg_pooled + {8'd0, out_req_item} * {24'd0, cfg_dim} * 4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      desc_bags  <= 16'd0;
      any_write  <= 1'b0;
      last_item  <= 24'd0;
      next_addr  <= 32'd0;
      bag_bytes  <= 32'd0;
      words_owed <= 32'd0;
      words_left <= 32'd0;
      acks_owed  <= 32'd0;
      q_head     <= 4'd0;
      q_tail     <= 4'd0;
    end else begin
      if (go) begin
        job_open  <= 1'b1;
        any_write <= 1'b0;
        desc_bags <= job_desc[2*32+:16];
      end else if (pool_done) job_open <= 1'b0;
      if (req_take) begin
        any_write <= 1'b1;
        last_item <= out_req_item;
        next_addr <= out_req_addr + {23'd0, out_req_bytes};
        bag_bytes <= ((out_req_item == last_item) && any_write ? bag_bytes : 32'd0) +
            {23'd0, out_req_bytes};
        req_queue_words[q_tail] <= req_words;
        q_tail <= q_tail + 4'd1;
      end
      words_owed <= words_owed + (req_take ? req_words : 32'd0) - {31'd0, dat_take};
      acks_owed  <= acks_owed + {31'd0, req_take} - {31'd0, out_ack_valid};
      if (dat_take) begin
        if (words_left == 32'd0) begin
          words_left <= req_queue_words[q_head] - 32'd1;
          q_head     <= q_head + 4'd1;
        end else words_left <= words_left - 32'd1;
      end
    end
  end

  wire [31:0] expected_left = (words_left == 32'd0) ? req_queue_words[q_head] : words_left;

  // CLIENT HANDSHAKES
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   out_req_valid && !out_req_ready |=> out_req_valid && $stable(
      {out_req_addr, out_req_bytes, out_req_item, out_req_more, out_req_barrier}
  ));
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   out_dat_valid && !out_dat_ready |=> out_dat_valid &&
                   $stable(
      out_dat_data
  ) && $stable(
      out_dat_last
  ));
  a_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   out_req_valid |-> (out_req_addr[1:0] == 2'b00) && (out_req_bytes[1:0] == 2'b00) &&
                   (out_req_bytes != 9'd0) && (out_req_bytes <= 9'd256) && !out_req_more &&
                   !out_req_barrier);
  a_dat_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dat_take |-> words_owed != 32'd0);
  a_dat_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   dat_take |-> out_dat_last == (expected_left == 32'd1));
  a_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) out_ack_valid |-> acks_owed != 32'd0);
  a_req_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) acks_owed < 32'd16);

  // ONE WRITE PER BAG
  // A bag's requests follow each other from its first element, and a later
  // request never goes back to an earlier bag.
  a_bag_continue :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   req_take && any_write && (out_req_item == last_item) |->
                   (out_req_addr == next_addr) &&
                   (bag_bytes + {23'd0, out_req_bytes} <= {22'd0, cfg_dim, 2'b00}));
  a_bag_first :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   req_take && (!any_write || (out_req_item != last_item)) |->
                   (out_req_addr == bag_base) && ({1'b0, out_req_bytes} <= {cfg_dim, 2'b00}));
  a_bag_ascending :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   req_take && any_write |-> out_req_item >= last_item);
  a_bag_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   req_take |-> out_req_item < {8'd0, desc_bags});

  // BAG BUFFERS
  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (buf_free & ~buf_busy) == 2'b00);

  // INTAKE
  a_no_rows_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) row_rsp_ready |-> active);
  a_no_lookups_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lk_valid && lk_ready |-> !end_seen);

  // REPORT
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pool_done |-> job_open);
  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   pool_done |-> end_seen && (acks_owed == 32'd0) && (words_owed == 32'd0));
  a_go_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !job_open);
  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n || go) active && $past(
      active
  ) |-> pool_count >= $past(
      pool_count
  ));
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) active |-> pool_count <= desc_bags);

endmodule

bind ldm_pool ldm_pool_chk #(.BUS_W(BUS_W)) u_ldm_pool_chk (.*);
