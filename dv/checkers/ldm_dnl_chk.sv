// Bound checker for the downlink decoder: packet reads, the entry stream and the report.
module ldm_dnl_chk (
    input wire clk,
    input wire rst_n,

    input wire        go,
    input wire        active,
    input wire        halt,
    input wire        in_check,
    input wire [20:0] cfg_count,
    input wire        job_abort,
    input wire        job_stop,

    input wire        pk_req_valid,
    input wire        pk_req_ready,
    input wire [31:0] pk_req_addr,
    input wire [ 8:0] pk_req_bytes,
    input wire        pk_rsp_ready,

    input wire        ent_start,
    input wire        ent_valid,
    input wire        ent_ready,
    input wire        ent_end,
    input wire [20:0] ent_index,
    input wire [31:0] ent_value,

    input wire       ent_push,
    input wire       ent_in_ready,
    input wire       ent_out_valid,
    input wire [3:0] ent_occupancy,
    input wire [2:0] deq_occupancy,
    input wire       dec_idle,
    input wire       info_valid,
    input wire       dec_push,
    input wire       push_room,

    input wire dnl_done,
    input wire dnl_fail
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

  wire        req_fire = pk_req_valid && pk_req_ready;
  wire        ent_fire = ent_valid && ent_ready;

  // CHECKER STATE
  reg         job_open;
  reg         start_seen;
  reg         end_taken;
  reg         entry_seen;
  reg         stop_seen;
  reg  [20:0] last_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      start_seen <= 1'b0;
      end_taken  <= 1'b0;
      entry_seen <= 1'b0;
      stop_seen  <= 1'b0;
      last_index <= 21'd0;
    end else begin
      if (go) begin
        job_open   <= 1'b1;
        start_seen <= 1'b0;
        end_taken  <= 1'b0;
        entry_seen <= 1'b0;
        stop_seen  <= 1'b0;
      end else if (dnl_done) job_open <= 1'b0;
      if (job_open && job_stop) stop_seen <= 1'b1;
      if (ent_start) start_seen <= 1'b1;
      if (ent_fire && ent_end) end_taken <= 1'b1;
      if (ent_fire && !ent_end) begin
        entry_seen <= 1'b1;
        last_index <= ent_index;
      end
    end
  end

  // PACKET READS
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   pk_req_valid && !pk_req_ready |=> pk_req_valid && $stable(
      {pk_req_addr, pk_req_bytes}
  ));
  a_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   pk_req_valid |-> (pk_req_addr[2:0] == 3'd0) && (pk_req_bytes[2:0] == 3'd0) &&
                   (pk_req_bytes != 9'd0) && (pk_req_bytes <= 9'd256));
  a_req_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pk_req_valid |-> active);

  // No read starts after a stop. A request already offered stays until taken.
  a_req_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   halt && (!pk_req_valid || req_fire) |=> !pk_req_valid);

  // The check pass takes a word every cycle.
  a_check_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) in_check |-> pk_rsp_ready);

  // QUEUES
  a_ent_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ent_push |-> ent_in_ready);
  a_window_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dec_push |-> push_room);

  // ENTRY STREAM
  // An abort or a stop withdraws an offered entry, because the merge
  // datapath stops on the same signals.
  a_ent_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ent_valid && !ent_ready |=> job_abort || job_stop || (ent_valid && $stable(
      {ent_end, ent_index, ent_value}
  )));
  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ent_start |-> job_open && !start_seen);
  a_ent_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ent_valid |-> start_seen);
  // Nothing left for the next job
  a_ent_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ent_valid |-> active);
  a_empty_at_go :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   go |-> !ent_out_valid && (ent_occupancy == 4'd0) && (deq_occupancy == 3'd0) &&
                   dec_idle && !info_valid);
  a_ent_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ent_valid |-> !end_taken);
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ent_valid && !ent_end |-> (ent_index < cfg_count));
  a_index_rising :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ent_fire && !ent_end && entry_seen |-> (ent_index > last_index));

  // REPORT
  a_done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dnl_done |-> job_open);
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !job_open);
  a_done_success :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   dnl_done && !dnl_fail |-> end_taken || stop_seen || job_stop);
  a_end_only_success :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   dnl_done && dnl_fail |-> !end_taken);

endmodule

bind ldm_dnl ldm_dnl_chk u_ldm_dnl_chk (.*);
