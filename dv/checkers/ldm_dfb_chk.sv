// Bound checker for the delta unit: client handshakes, write coverage, key stream order, job modes and the report.
module ldm_dfb_chk #(
    parameter integer KEY_LANES = 1,
    parameter integer BUS_W     = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        go,
    input wire        active,
    input wire        merge_mode,
    input wire        merge_busy,
    input wire        sp_snap_req_valid,
    input wire        merge_snap_req_valid,
    input wire        halt,
    input wire [20:0] cfg_count,
    input wire [31:0] cfg_res_out,

    input wire        cur_req_valid,
    input wire        cur_req_ready,
    input wire [31:0] cur_req_addr,
    input wire [ 8:0] cur_req_bytes,
    input wire        snap_req_valid,
    input wire        snap_req_ready,
    input wire [31:0] snap_req_addr,
    input wire [ 8:0] snap_req_bytes,
    input wire        res_req_valid,
    input wire        res_req_ready,
    input wire [31:0] res_req_addr,
    input wire [ 8:0] res_req_bytes,

    input wire             rout_req_valid,
    input wire             rout_req_ready,
    input wire [     31:0] rout_req_addr,
    input wire [      8:0] rout_req_bytes,
    input wire [     23:0] rout_req_item,
    input wire             rout_dat_valid,
    input wire             rout_dat_ready,
    input wire [BUS_W-1:0] rout_dat_data,
    input wire             rout_dat_last,
    input wire             rout_ack_valid,

    input wire                    kv_valid,
    input wire                    kv_ready,
    input wire                    kv_end,
    input wire [             2:0] kv_pass,
    input wire                    kv_last,
    input wire [   KEY_LANES-1:0] kv_mask,
    input wire [            20:0] kv_index,
    input wire [KEY_LANES*32-1:0] kv_key,
    input wire [KEY_LANES*32-1:0] kv_acc,

    input wire mtab_req_valid,
    input wire mtab_dat_valid,
    input wire msnap_req_valid,
    input wire msnap_dat_valid,

    input wire kv_push,
    input wire kv_in_ready,
    input wire wd_push,
    input wire wd_in_ready,
    input wire join_take,

    input wire        mtab_req_ready,
    input wire [31:0] mtab_req_addr,
    input wire [23:0] mtab_req_item,
    input wire        mtab_ack_valid,
    input wire        mtab_ack_err,
    input wire        msnap_ack_valid,
    input wire        msnap_ack_err,

    input wire        dfb_done,
    input wire        dfb_fail,
    input wire [ 7:0] dfb_code,
    input wire [23:0] dfb_item,
    input wire [31:0] dfb_addr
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

  wire        cur_fire = cur_req_valid && cur_req_ready;
  wire        snap_fire = snap_req_valid && snap_req_ready;
  wire        wreq_fire = rout_req_valid && rout_req_ready;
  wire        wdat_fire = rout_dat_valid && rout_dat_ready;
  wire        kv_fire = kv_valid && kv_ready;

  // CHECKER STATE
  reg         job_open;
  reg  [31:0] words_owed;  // data words of accepted write requests not yet sent
  reg  [31:0] words_left;  // words left in the request being sent
  reg  [31:0] req_words_q                                                       [0:15];
  reg  [ 3:0] q_head;
  reg  [ 3:0] q_tail;
  reg  [31:0] acks_owed;
  reg  [31:0] wr_accepted;
  reg  [31:0] next_item;
  reg         end_taken;
  reg         beat_seen;
  reg  [ 2:0] last_pass;
  reg  [20:0] last_index;
  reg         last_was_last;

  wire [31:0] req_words = ({23'd0, rout_req_bytes} + BUS_BYTES - 1) / BUS_BYTES;
  wire [31:0] wr_total = ({11'd0, cfg_count} + 32'd63) / 32'd64;
  wire [31:0] res_out_end = cfg_res_out + {9'd0, cfg_count, 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open      <= 1'b0;
      words_owed    <= 32'd0;
      words_left    <= 32'd0;
      q_head        <= 4'd0;
      q_tail        <= 4'd0;
      acks_owed     <= 32'd0;
      wr_accepted   <= 32'd0;
      next_item     <= 32'd0;
      end_taken     <= 1'b0;
      beat_seen     <= 1'b0;
      last_pass     <= 3'd0;
      last_index    <= 21'd0;
      last_was_last <= 1'b0;
    end else begin
      if (go) begin
        job_open    <= 1'b1;
        wr_accepted <= 32'd0;
        next_item   <= 32'd0;
        end_taken   <= 1'b0;
        beat_seen   <= 1'b0;
      end else if (dfb_done) job_open <= 1'b0;
      if (wreq_fire) begin
        req_words_q[q_tail] <= req_words;
        q_tail              <= q_tail + 4'd1;
        wr_accepted         <= wr_accepted + 32'd1;
        next_item           <= next_item + 32'd64;
      end
      words_owed <= words_owed + (wreq_fire ? req_words : 32'd0) - {31'd0, wdat_fire};
      acks_owed  <= acks_owed + {31'd0, wreq_fire} - {31'd0, rout_ack_valid};
      if (wdat_fire) begin
        if (words_left == 32'd0) begin
          words_left <= req_words_q[q_head] - 32'd1;
          q_head     <= q_head + 4'd1;
        end else words_left <= words_left - 32'd1;
      end
      if (kv_fire) begin
        if (kv_end) end_taken <= 1'b1;
        else begin
          beat_seen     <= 1'b1;
          last_pass     <= kv_pass;
          last_index    <= kv_index;
          last_was_last <= kv_last;
        end
      end
    end
  end

  wire [31:0] expected_left = (words_left == 32'd0) ? req_words_q[q_head] : words_left;

  // READ CLIENTS
  a_cur_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   cur_req_valid && !cur_req_ready |=> cur_req_valid && $stable(
      {cur_req_addr, cur_req_bytes}
  ));
  a_snap_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   snap_req_valid && !snap_req_ready |=> snap_req_valid && $stable(
      {snap_req_addr, snap_req_bytes}
  ));
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   res_req_valid && !res_req_ready |=> res_req_valid && $stable(
      {res_req_addr, res_req_bytes}
  ));
  a_row_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   cur_req_valid |-> !cur_req_addr[0] && !cur_req_bytes[0] &&
                   (cur_req_bytes != 9'd0) && (cur_req_bytes <= 9'd256));
  a_snap_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   snap_req_valid |-> !snap_req_addr[0] && !snap_req_bytes[0] &&
                   (snap_req_bytes != 9'd0) && (snap_req_bytes <= 9'd256));
  a_res_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   res_req_valid |-> (res_req_addr[1:0] == 2'b00) && (res_req_bytes[1:0] == 2'b00) &&
                   (res_req_bytes != 9'd0) && (res_req_bytes <= 9'd256));

  // No read starts after a stop. A request already offered stays until taken.
  a_cur_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   halt && (!cur_req_valid || cur_fire) |=> !cur_req_valid);
  a_snap_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   halt && (!snap_req_valid || snap_fire) |=> !snap_req_valid);
  a_res_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   halt && (!res_req_valid || res_req_ready) |=> !res_req_valid);
  a_join_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) join_take |-> !halt);

  // A read of residual-out waits until every residual-out write request of the
  // delta pass was accepted, so the read engine's hazard check covers it.
  a_res_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   res_req_valid && (res_req_addr >= cfg_res_out) && (res_req_addr < res_out_end) |->
                   (wr_accepted == wr_total));

  // RESIDUAL-OUT WRITES
  a_wreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   rout_req_valid && !rout_req_ready |=> rout_req_valid && $stable(
      {rout_req_addr, rout_req_bytes, rout_req_item}
  ));
  a_wdat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   rout_dat_valid && !rout_dat_ready |=> rout_dat_valid && $stable(
      {rout_dat_data, rout_dat_last}
  ));
  a_wreq_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   rout_req_valid |-> (rout_req_addr == cfg_res_out + {6'd0, rout_req_item, 2'b00}) &&
                   (rout_req_bytes[1:0] == 2'b00) && (rout_req_bytes != 9'd0) &&
                   (rout_req_bytes <= 9'd256));
  a_wreq_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   wreq_fire |-> ({8'd0, rout_req_item} == next_item));
  a_wdat_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wdat_fire |-> words_owed != 32'd0);
  a_wdat_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   wdat_fire |-> rout_dat_last == (expected_left == 32'd1));
  a_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rout_ack_valid |-> acks_owed != 32'd0);

  // QUEUES
  a_kv_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) kv_push |-> kv_in_ready);
  a_wd_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wd_push |-> wd_in_ready);

  // KEY STREAM
  a_kv_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   kv_valid && !kv_ready |=> kv_valid && $stable(
      {kv_end, kv_pass, kv_last, kv_mask, kv_index, kv_key, kv_acc}
  ));
  a_kv_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) kv_valid |-> !end_taken);
  a_kv_next_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   kv_fire && !kv_end && beat_seen && !last_was_last |->
                   (kv_pass == last_pass) && (kv_index == last_index + KEY_LANES[20:0]));
  a_kv_next_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   kv_fire && !kv_end && (!beat_seen || last_was_last) |->
                   (kv_index == 21'd0) && (!beat_seen || (kv_pass > last_pass)));
  a_kv_in_region :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   kv_valid && !kv_end |-> kv_mask[0] && (kv_index < cfg_count));

  // JOB MODES
  // The snapshot client belongs to one job at a time, and MERGE leaves the
  // delta pass clients and the key stream quiet.
  a_snap_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   merge_mode ? !sp_snap_req_valid : !merge_snap_req_valid);
  a_merge_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   merge_mode |-> !cur_req_valid && !res_req_valid && !rout_req_valid &&
                   !rout_dat_valid && !kv_valid && !active);
  a_select_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   !merge_mode |-> !mtab_req_valid && !mtab_dat_valid && !msnap_req_valid &&
                   !msnap_dat_valid && !merge_busy);

  // REPORT
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dfb_done |-> job_open && !active);
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   dfb_done |-> (end_taken || merge_mode) && (acks_owed == 32'd0) &&
                   (words_owed == 32'd0));
  a_go_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !active && !merge_busy);

endmodule

bind ldm_dfb ldm_dfb_chk #(
    .KEY_LANES(KEY_LANES),
    .BUS_W    (BUS_W)
) u_ldm_dfb_chk (.*);
