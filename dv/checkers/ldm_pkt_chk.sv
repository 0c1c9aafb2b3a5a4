// Bound checker for the packetizer: stream, write client and upload-queue handshakes, buffer use and the report.
module ldm_pkt_chk #(
    parameter integer BUS_W = 32
) (
    input wire clk,
    input wire rst_n,

    input wire go,
    input wire active,
    input wire halt,
    input wire end_in,
    input wire in_push,

    input wire se_valid,
    input wire se_ready,
    input wire se_end,

    input wire [ 9:0] fill_count,
    input wire [10:0] fill_bytes,
    input wire [10:0] cfg_payload,
    input wire [ 1:0] buf_closed,
    input wire        buf_wr_en,
    input wire [ 9:0] buf_wr_addr,
    input wire        rd_en,
    input wire [ 9:0] rd_addr,

    input wire             pkt_req_valid,
    input wire             pkt_req_ready,
    input wire [     31:0] pkt_req_addr,
    input wire [      8:0] pkt_req_bytes,
    input wire [     23:0] pkt_req_item,
    input wire             pkt_req_more,
    input wire             pkt_req_barrier,
    input wire             pkt_dat_valid,
    input wire             pkt_dat_ready,
    input wire [BUS_W-1:0] pkt_dat_data,
    input wire             pkt_dat_last,
    input wire             pkt_ack_valid,

    input wire upq_grant_valid,
    input wire pkt_grant_ready,
    input wire pkt_commit_valid,
    input wire upq_commit_ready,
    input wire pkt_commit_end,

    input wire pkt_done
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

  wire        req_take = pkt_req_valid && pkt_req_ready;
  wire        dat_take = pkt_dat_valid && pkt_dat_ready;
  wire        commit_take = pkt_commit_valid && upq_commit_ready;

  // CHECKER STATE
  reg         job_open;
  reg         end_done;
  reg  [31:0] words_owed;  // data words of accepted requests not yet sent
  reg  [31:0] words_left;  // words left in the request being sent
  reg  [31:0] acks_owed;
  reg  [31:0] req_queue_words                                                  [0:15];
  reg  [ 3:0] q_head;
  reg  [ 3:0] q_tail;

  wire [31:0] req_words = ({23'd0, pkt_req_bytes} + BUS_BYTES - 1) / BUS_BYTES;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      end_done   <= 1'b0;
      words_owed <= 32'd0;
      words_left <= 32'd0;
      acks_owed  <= 32'd0;
      q_head     <= 4'd0;
      q_tail     <= 4'd0;
    end else begin
      if (go) begin
        job_open <= 1'b1;
        end_done <= 1'b0;
      end else if (pkt_done) job_open <= 1'b0;
      if (commit_take && pkt_commit_end) end_done <= 1'b1;
      if (req_take) begin
        req_queue_words[q_tail] <= req_words;
        q_tail <= q_tail + 4'd1;
      end
      words_owed <= words_owed + (req_take ? req_words : 32'd0) - {31'd0, dat_take};
      acks_owed  <= acks_owed + {31'd0, req_take} - {31'd0, pkt_ack_valid};
      if (dat_take) begin
        if (words_left == 32'd0) begin
          words_left <= req_queue_words[q_head] - 32'd1;
          q_head     <= q_head + 4'd1;
        end else words_left <= words_left - 32'd1;
      end
    end
  end

  wire [31:0] expected_left = (words_left == 32'd0) ? req_queue_words[q_head] : words_left;

  // SELECTED-ELEMENT STREAM
  a_ready_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) se_ready |-> active);
  a_nothing_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) in_push |-> !end_in);

  // WRITE CLIENT
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go)
                   pkt_req_valid && !pkt_req_ready |=> pkt_req_valid && $stable(
      {pkt_req_addr, pkt_req_bytes, pkt_req_item, pkt_req_more, pkt_req_barrier}
  ));
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go)
                   pkt_dat_valid && !pkt_dat_ready |=> pkt_dat_valid && $stable(
      {pkt_dat_data, pkt_dat_last}
  ));
  a_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   pkt_req_valid |-> (pkt_req_addr[1:0] == 2'b00) && (pkt_req_bytes[1:0] == 2'b00) &&
                   (pkt_req_bytes != 9'd0) && (pkt_req_bytes <= 9'd64) && !pkt_req_more &&
                   !pkt_req_barrier);
  a_dat_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dat_take |-> words_owed != 32'd0);
  a_dat_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   dat_take |-> pkt_dat_last == (expected_left == 32'd1));
  a_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pkt_ack_valid |-> acks_owed != 32'd0);
  a_req_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) acks_owed < 32'd16);

  // No write starts after an abort or a stop.
  a_no_req_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go) pkt_req_valid && !$past(
      pkt_req_valid
  ) |-> !$past(
      halt
  ));

  // PACKET BUFFERS
  a_entries_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fill_count <= 10'd512);
  a_payload_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) fill_bytes <= cfg_payload);
  a_write_open_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) buf_wr_en |-> !buf_closed[buf_wr_addr[9]]);
  a_read_closed_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rd_en |-> buf_closed[rd_addr[9]]);

  // UPLOAD QUEUE CHANNEL
  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go)
                   pkt_commit_valid && !upq_commit_ready |=> pkt_commit_valid && $stable(
      pkt_commit_end
  ));
  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) commit_take && pkt_commit_end |-> !end_done);
  // The ready is registered, so it falls in the cycle after the halt.
  a_grant_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go) pkt_grant_ready |-> active && !$past(
      halt
  ));

  // REPORT
  a_done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pkt_done |-> job_open && end_done);
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   pkt_done |-> (acks_owed == 32'd0) && (words_owed == 32'd0));
  a_go_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !job_open);

  // COVER
  c_halt_with_grant_wait :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) halt && upq_grant_valid == 1'b0 && active);
  c_end_only :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) in_push && se_end && fill_count == 10'd0);
  c_stream_stalled :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) se_valid && !se_ready && active);

endmodule

bind ldm_pkt ldm_pkt_chk #(.BUS_W(BUS_W)) u_ldm_pkt_chk (.*);
