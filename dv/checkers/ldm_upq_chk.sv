// Bound checker for the upload queue: room rule, producer index, grants and the publication write.
module ldm_upq_chk #(
    parameter integer BUS_W = 32
) (
    input wire clk,
    input wire rst_n,

    input wire       go,
    input wire [2:0] state,
    input wire       halt_n,

    input wire [15:0] cfg_upq_cons,
    input wire [ 3:0] cfg_upq_log,
    input wire [15:0] grant_next,
    input wire [15:0] st_upq_prod,

    input wire        upq_grant_valid,
    input wire        pkt_grant_ready,
    input wire [31:0] upq_grant_addr,
    input wire        pkt_commit_valid,
    input wire        upq_commit_ready,
    input wire        pkt_commit_end,
    input wire        upq_full,

    input wire             upq_req_valid,
    input wire             upq_req_ready,
    input wire [     31:0] upq_req_addr,
    input wire [      8:0] upq_req_bytes,
    input wire             upq_req_barrier,
    input wire             upq_dat_valid,
    input wire             upq_dat_ready,
    input wire [BUS_W-1:0] upq_dat_data,
    input wire             upq_ack_valid,

    input wire        upq_done,
    input wire [15:0] upq_count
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

  wire        grant_take = upq_grant_valid && pkt_grant_ready;
  wire        commit_take = pkt_commit_valid && upq_commit_ready;
  wire        req_take = upq_req_valid && upq_req_ready;
  wire        commit_end = commit_take && pkt_commit_end;

  reg         job_open;
  reg  [ 1:0] acks_owed;
  reg  [15:0] prod_at_go;
  reg  [15:0] prod_past;
  reg  [15:0] cons_past;
  reg  [ 3:0] log_past;

  // Ring distances modulo 2^16
  wire [15:0] grant_ahead = grant_next - cfg_upq_cons;
  wire [15:0] grant_lead = grant_next - st_upq_prod;
  wire [15:0] full_ahead = st_upq_prod - cons_past;
  wire [16:0] slot_count = 17'd1 << cfg_upq_log;
  wire [15:0] prod_count = st_upq_prod - prod_at_go;
  wire [15:0] prod_next = prod_past + 16'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      acks_owed  <= 2'd0;
      prod_at_go <= 16'd0;
      prod_past  <= 16'd0;
      cons_past  <= 16'd0;
      log_past   <= 4'd0;
    end else begin
      if (go) begin
        job_open   <= 1'b1;
        prod_at_go <= st_upq_prod;
      end else if (upq_done) job_open <= 1'b0;
      acks_owed <= acks_owed + {1'b0, req_take} - {1'b0, upq_ack_valid};
      prod_past <= st_upq_prod;
      cons_past <= cfg_upq_cons;
      log_past  <= cfg_upq_log;
    end
  end

  // ROOM
  // Packet p is granted a slot only while (p - UPQ_CONS) mod 2^16 is below the slot count.
  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   grant_take |-> ((grant_ahead >> cfg_upq_log) == 16'd0));
  // A grant is offered ahead of need, so it is withdrawn only at the job's end message.
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go || halt_n || commit_end)
                   upq_grant_valid && !pkt_grant_ready |=> upq_grant_valid && $stable(
      upq_grant_addr
  ));
  // The flag is registered from the new producer index and the consumer index of the cycle before.
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go)
                   upq_full |-> ((full_ahead >> log_past) != 16'd0));

  // PRODUCER INDEX
  a_prod_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   st_upq_prod != prod_past |-> st_upq_prod == prod_next);
  a_prod_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) st_upq_prod != $past(
      st_upq_prod
  ) |-> $past(
      commit_take && !pkt_commit_end
  ));
  a_prod_behind_grants :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go)
                   state == 3'd2 |-> {1'b0, grant_lead} <= slot_count);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid || go) job_open |-> upq_count == prod_count);

  // PUBLICATION
  a_pub_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   upq_req_valid |-> upq_req_barrier && (upq_req_bytes == 9'd4) &&
                   (upq_req_addr[1:0] == 2'b00));
  a_pub_value :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   upq_dat_valid |-> upq_dat_data[15:0] == st_upq_prod);
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   upq_req_valid && !upq_req_ready |=> upq_req_valid);
  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   upq_dat_valid && !upq_dat_ready |=> upq_dat_valid);
  a_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) upq_ack_valid |-> acks_owed != 2'd0);

  // REPORT
  a_done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) upq_done |-> job_open && $past(
      upq_ack_valid
  ));
  a_go_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !job_open);

  // COVER
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) upq_full && job_open);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) grant_take && (grant_next[3:0] == 4'd0));

endmodule

bind ldm_upq ldm_upq_chk #(.BUS_W(BUS_W)) u_ldm_upq_chk (.*);
