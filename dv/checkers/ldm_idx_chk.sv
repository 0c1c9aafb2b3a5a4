// Bound checker for the index fetcher: client handshakes, lookup stream order and bag release.
module ldm_idx_chk #(
    parameter integer BUS_W = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        go,
    input wire        active,
    input wire        stop_q,
    input wire [15:0] desc_start,
    input wire [16:0] cfg_rows,
    input wire [ 7:0] cfg_dim,

    input wire             bag_req_valid,
    input wire             bag_req_ready,
    input wire [     31:0] bag_req_addr,
    input wire [      8:0] bag_req_bytes,
    input wire             bag_rsp_valid,
    input wire             bag_rsp_ready,
    input wire [BUS_W-1:0] bag_rsp_data,
    input wire             bag_rsp_last,
    input wire             bag_rsp_err,
    input wire             route_empty,

    input wire        row_req_valid,
    input wire        row_req_ready,
    input wire [31:0] row_req_addr,
    input wire [ 8:0] row_req_bytes,

    input wire        lk_valid,
    input wire        lk_ready,
    input wire [15:0] lk_weight,
    input wire [ 5:0] lk_count,
    input wire        lk_first,
    input wire        lk_last,
    input wire        lk_empty,
    input wire        lk_end,
    input wire [15:0] lk_bag,
    input wire [23:0] lk_pos,
    input wire [31:0] lk_addr,
    input wire [15:0] lk_row,
    input wire        cfg_fetch_rows,

    input wire        rsp_idx,
    input wire [ 6:0] beat_words,
    input wire        bag_pop,
    input wire        vd_pop,
    input wire        vd_empty,
    input wire [57:0] vd_head,
    input wire [31:0] bag_head,

    input wire idx_done,
    input wire idx_fail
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

  localparam integer IPW = BUS_W / 32;

  wire           lk_take = lk_valid && lk_ready;
  wire           release_bag = bag_pop && vd_pop;

  // CHECKER STATE
  reg            job_open;
  reg            end_seen;
  reg            in_bag;
  reg     [15:0] next_bag;
  reg     [15:0] bag_now;
  reg     [23:0] pos_now;
  reg     [31:0] passed;  // index words in range, in stream order
  reg     [31:0] released;  // lookups of released bags
  reg     [31:0] words_in_beat;

  integer        k;
  always @(*) begin
    words_in_beat = 32'd0;
    for (k = 0; k < IPW; k = k + 1) begin
      if ((k < beat_words) && !bag_rsp_err && (bag_rsp_data[k*32+17+:15] == 15'd0) &&
          (bag_rsp_data[k*32+:17] < cfg_rows))
        words_in_beat = words_in_beat + 32'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      end_seen <= 1'b0;
      in_bag   <= 1'b0;
      next_bag <= 16'd0;
      bag_now  <= 16'd0;
      pos_now  <= 24'd0;
      passed   <= 32'd0;
      released <= 32'd0;
    end else if (go) begin
      job_open <= 1'b1;
      end_seen <= 1'b0;
      in_bag   <= 1'b0;
      next_bag <= desc_start;
      passed   <= 32'd0;
      released <= 32'd0;
    end else begin
      if (idx_done) job_open <= 1'b0;
      if (rsp_idx) passed <= passed + words_in_beat;
      if (release_bag) released <= released + {26'd0, bag_head[29:24]};
      if (lk_take) begin
        if (lk_end) begin
          end_seen <= 1'b1;
          in_bag   <= 1'b0;
        end else begin
          bag_now <= lk_bag;
          pos_now <= lk_pos;
          in_bag  <= !lk_last;
          if (lk_last) next_bag <= lk_bag + 16'd1;
        end
      end
    end
  end

  // CLIENT HANDSHAKES
  a_bag_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   bag_req_valid && !bag_req_ready |=> bag_req_valid &&
                   $stable(
      bag_req_addr
  ) && $stable(
      bag_req_bytes
  ));
  a_bag_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   bag_req_valid |-> !bag_req_addr[0] && !bag_req_bytes[0] &&
                   (bag_req_bytes != 9'd0) && (bag_req_bytes <= 9'd256));
  a_bag_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   bag_rsp_valid && !bag_rsp_ready |=> bag_rsp_valid &&
                   $stable(
      bag_rsp_data
  ) && $stable(
      bag_rsp_last
  ) && $stable(
      bag_rsp_err
  ));
  a_bag_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) bag_rsp_valid |-> !route_empty);
  a_row_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   row_req_valid && !row_req_ready |=> row_req_valid &&
                   $stable(
      row_req_addr
  ) && $stable(
      row_req_bytes
  ));
  a_row_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   row_req_valid |-> !row_req_addr[0] && (row_req_bytes == {cfg_dim, 1'b0}));
  a_row_req_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) row_req_valid |-> active);
  a_row_req_gather_only :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) row_req_valid |-> cfg_fetch_rows);

  // LOOKUP STREAM
  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   lk_valid && !lk_ready |=> lk_valid && $stable(
      {lk_weight, lk_count, lk_first, lk_last, lk_empty, lk_end, lk_bag, lk_pos, lk_addr, lk_row}
  ));
  a_lk_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lk_valid |-> job_open && !end_seen);
  a_lk_bag_start :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   lk_take && !lk_end |-> (lk_first == !in_bag));
  a_lk_bag_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   lk_take && !lk_end && lk_first |-> lk_bag == next_bag);
  a_lk_bag_same :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   lk_take && !lk_end && !lk_first |-> (lk_bag == bag_now) &&
                   (lk_pos == pos_now + 24'd1));
  a_lk_empty_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   lk_take && lk_empty |-> lk_first && lk_last && (lk_count == 6'd0) && !lk_end);
  a_lk_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   lk_take && !lk_empty && !lk_end |-> (lk_count != 6'd0) && (lk_count <= 6'd32));
  a_lk_end_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lk_take && lk_end |-> !in_bag || stop_q);

  // RELEASE
  a_release_checked :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   release_bag |-> !vd_empty && !vd_head[57] && !vd_head[24] && (bag_head[31:30] == 2'b00));
  a_release_after_indices :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   release_bag |-> (released + {26'd0, bag_head[29:24]}) <= passed);

  // REPORT
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) idx_done |-> job_open && end_seen);
  a_go_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !job_open);
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   idx_done |-> route_empty && !bag_req_valid && !row_req_valid);
  a_fail_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) idx_fail |-> job_open || !active);

endmodule

bind ldm_idx_fetch ldm_idx_chk #(.BUS_W(BUS_W)) u_ldm_idx_chk (.*);
