// Bound checker for the deduplicator: tag pipeline, slot channel order and job reports.
module ldm_idx_dedup_chk (
    input wire clk,
    input wire rst_n,

    input wire       job_go,
    input wire [3:0] job_op,
    input wire       bwd_active,
    input wire       upd_active,

    input wire lk_valid,
    input wire lk_ready,

    input wire        gq_valid,
    input wire        gq_ready,
    input wire [15:0] gq_bag,

    input wire        so_valid,
    input wire        so_ready,
    input wire        so_kind,
    input wire [ 7:0] so_slot,
    input wire [15:0] so_row,
    input wire        so_first,
    input wire        so_flush,
    input wire [15:0] so_weight,
    input wire [ 5:0] so_count,
    input wire [15:0] so_bag,
    input wire [ 4:0] so_pos,
    input wire        so_last,
    input wire        so_end,

    input wire       sf_valid,
    input wire [7:0] sf_slot,
    input wire       sf_ok,

    input wire         issue_lookup,
    input wire [  5:0] head_set,
    input wire         tag_write,
    input wire [  5:0] tag_write_set,
    input wire         rq_push,
    input wire         rq_pop,
    input wire [  2:0] rq_count,
    input wire [  1:0] a_act,
    input wire [  5:0] a_set,
    input wire [  1:0] a_state,
    input wire [  7:0] a_slot,
    input wire [255:0] way_valid,
    input wire [ 15:0] cfg_start_bag,
    input wire [  4:0] cfg_start_lookup,

    input wire        dd_done,
    input wire [15:0] dd_count,
    input wire [ 4:0] dd_lookup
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

  localparam integer RQ_DEPTH = 4;
  localparam [1:0] ACT_PASS = 2'd3;
  localparam [1:0] A_WAIT = 2'd1;

  wire job_start = job_go && ((job_op == 4'd2) || (job_op == 4'd3));
  wire so_take = so_valid && so_ready;
  wire so_contrib = so_take && !so_end && !so_kind;
  wire so_readout = so_take && !so_end && so_kind;

  // HANDSHAKES
  a_so_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_valid && !so_ready |=> so_valid && $stable(
      {so_kind, so_slot, so_row, so_first, so_flush, so_weight, so_count, so_bag, so_pos, so_last,
       so_end}
  ));
  a_gq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   gq_valid && !gq_ready |=> gq_valid && $stable(
      gq_bag
  ));
  a_lk_only_backward :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lk_ready |-> bwd_active);

  // TAG PIPELINE
  // Lookups per set between issue and the action that writes the set. A new
  // lookup never reads a set whose update is still in flight.
  reg [3:0] set_inflight[0:63];
  integer set_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (set_index = 0; set_index < 64; set_index = set_index + 1) set_inflight[set_index] = 4'd0;
    end else if (job_start) begin
      for (set_index = 0; set_index < 64; set_index = set_index + 1) set_inflight[set_index] = 4'd0;
    end else begin
      if (issue_lookup) set_inflight[head_set] = set_inflight[head_set] + 4'd1;
      if (rq_pop && (a_act != ACT_PASS)) set_inflight[a_set] = set_inflight[a_set] - 4'd1;
    end
  end

  a_set_stall :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   issue_lookup |-> (set_inflight[head_set] == 4'd0));
  a_no_read_on_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   issue_lookup && tag_write |-> (head_set != tag_write_set));
  a_result_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   (rq_count <= 3'(RQ_DEPTH)) && (!rq_push || rq_pop || (rq_count < 3'(RQ_DEPTH))));

  // SLOT OPERATIONS
  // Read-outs waiting for their free, per slot and in all.
  reg [255:0] readout_open;
  reg [  8:0] frees_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_open = 256'd0;
      frees_owed   = 9'd0;
    end else begin
      if (sf_valid) begin
        readout_open[sf_slot] = 1'b0;
        frees_owed = frees_owed - 9'd1;
      end
      if (so_readout) begin
        readout_open[so_slot] = 1'b1;
        frees_owed = frees_owed + 9'd1;
      end
    end
  end

  a_free_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   sf_valid |-> (frees_owed != 9'd0) && readout_open[sf_slot]);
  a_free_victim :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   sf_valid && bwd_active |-> (a_state == A_WAIT) && (sf_slot == a_slot));
  a_readout_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_readout |-> way_valid[so_slot] && !readout_open[so_slot]);
  a_add_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_contrib |-> way_valid[so_slot] && !readout_open[so_slot]);
  a_flush_only_update :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_readout |-> (so_flush == upd_active));
  a_no_add_in_update :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) so_contrib |-> bwd_active);

  // Contributions leave in lookup order: positions follow each other within
  // a bag, and a new bag starts at its first applied position.
  reg        any_contrib;
  reg [15:0] last_bag;
  reg [ 4:0] last_pos;
  reg        last_closed;
  reg [ 7:0] last_flush_slot;
  reg        any_flush;
  reg [ 1:0] ends_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_contrib     <= 1'b0;
      last_bag        <= 16'd0;
      last_pos        <= 5'd0;
      last_closed     <= 1'b0;
      last_flush_slot <= 8'd0;
      any_flush       <= 1'b0;
      ends_sent       <= 2'd0;
    end else if (job_start) begin
      any_contrib <= 1'b0;
      any_flush   <= 1'b0;
      ends_sent   <= 2'd0;
    end else begin
      if (so_contrib) begin
        any_contrib <= 1'b1;
        last_bag    <= so_bag;
        last_pos    <= so_pos;
        last_closed <= so_last;
      end
      if (so_readout && so_flush) begin
        any_flush       <= 1'b1;
        last_flush_slot <= so_slot;
      end
      if (so_take && so_end && (ends_sent != 2'd3)) ends_sent <= ends_sent + 2'd1;
    end
  end

  wire bag_entry_pos = (so_bag == cfg_start_bag) ? (so_pos == cfg_start_lookup) : (so_pos == 5'd0);

  a_order_within_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_contrib && any_contrib && !last_closed |->
                   (so_bag == last_bag) && (so_pos == last_pos + 5'd1));
  a_order_new_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_contrib && any_contrib && last_closed |-> (so_bag > last_bag) && bag_entry_pos);
  a_order_first_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_contrib && !any_contrib |-> bag_entry_pos);
  a_flush_ascending :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_readout && so_flush && any_flush |-> so_slot > last_flush_slot);

  // REPORT
  // One slot channel end and one done per job, the done after the end.
  reg job_open;
  reg job_backward;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      job_backward <= 1'b0;
    end else if (job_start) begin
      job_open     <= 1'b1;
      job_backward <= (job_op == 4'd2);
    end else if (dd_done) begin
      job_open <= 1'b0;
    end
  end

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_take && so_end |-> job_open && (ends_sent == 2'd0));
  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   dd_done |-> job_open && (ends_sent == 2'd1) && (frees_owed == 9'd0));
  a_go_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) job_start |-> !job_open);
  a_progress_after_contrib :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   dd_done && job_backward && any_contrib |->
                   (last_closed ? (dd_count > last_bag) && (dd_lookup == 5'd0) :
                    (dd_count == last_bag) && (dd_lookup == last_pos + 5'd1)));

endmodule

bind ldm_idx_dedup ldm_idx_dedup_chk u_ldm_idx_dedup_chk (.*);
