// Bound checker for the top-k selector: stream handshakes, pass plan, emitted count and order.
module ldm_topk_chk #(
    parameter integer KEY_LANES = 1
) (
    input wire clk,
    input wire rst_n,

    input wire        go,
    input wire [ 3:0] state,
    input wire        job_abort,
    input wire        job_stop,
    input wire [14:0] cfg_k,

    input wire                    kv_valid,
    input wire                    kv_ready,
    input wire                    kv_end,
    input wire [             2:0] kv_pass,
    input wire [   KEY_LANES-1:0] kv_mask,
    input wire [KEY_LANES*32-1:0] kv_key,

    input wire                    hd_valid,
    input wire                    hd_end,
    input wire [             2:0] hd_pass,
    input wire                    hist_take,
    input wire                    emit_beat,
    input wire [   KEY_LANES-1:0] hd_mask,
    input wire [KEY_LANES*32-1:0] hd_key,
    input wire [   KEY_LANES-1:0] pick_lane,
    input wire [             1:0] cur_pass,
    input wire                    scan_hit,
    input wire [            20:0] scan_above,
    input wire [            20:0] bin_total,
    input wire [            20:0] need,

    input wire [2:0] tk_granted,
    input wire       tk_final_known,
    input wire [2:0] tk_final,

    input wire        se_valid,
    input wire        se_ready,
    input wire [20:0] se_index,
    input wire [31:0] se_acc,
    input wire        se_end,
    input wire        se_push,
    input wire        se_in_ready,

    input wire       topk_done,
    input wire       topk_fail,
    input wire [2:0] topk_passes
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

  localparam [3:0] T_IDLE = 4'd0;

  wire           se_fire = se_valid && se_ready;

  // CHECKER STATE
  reg            job_open;
  reg            stopped;
  reg            end_sent;
  reg            elem_seen;
  reg     [20:0] last_index;
  reg     [31:0] sent;
  reg     [31:0] nonzero;
  reg     [31:0] picked;
  reg     [31:0] min_picked;
  reg     [31:0] max_withheld;
  integer        lane;
  reg     [31:0] nonzero_step;
  reg     [31:0] picked_step;
  reg     [31:0] min_step;
  reg     [31:0] max_step;

  always @(*) begin
    nonzero_step = 32'd0;
    picked_step  = 32'd0;
    min_step     = min_picked;
    max_step     = max_withheld;
    for (lane = 0; lane < KEY_LANES; lane = lane + 1) begin
      if (hist_take && !hd_end && (hd_pass == 3'd0) && hd_mask[lane] &&
          (hd_key[lane*32+:32] != 32'd0)) begin
        nonzero_step = nonzero_step + 32'd1;
      end
      if (emit_beat && hd_mask[lane] && (hd_key[lane*32+:32] != 32'd0)) begin
        if (pick_lane[lane]) begin
          picked_step = picked_step + 32'd1;
          if (hd_key[lane*32+:32] < min_step) min_step = hd_key[lane*32+:32];
        end else if (hd_key[lane*32+:32] > max_step) max_step = hd_key[lane*32+:32];
      end
    end
  end

  wire [31:0] k_wide = {17'd0, cfg_k};
  wire [31:0] m_expected = (k_wide < nonzero) ? k_wide : nonzero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      stopped      <= 1'b0;
      end_sent     <= 1'b0;
      elem_seen    <= 1'b0;
      last_index   <= 21'd0;
      sent         <= 32'd0;
      nonzero      <= 32'd0;
      picked       <= 32'd0;
      min_picked   <= 32'hFFFF_FFFF;
      max_withheld <= 32'd0;
    end else if (go) begin
      job_open     <= 1'b1;
      stopped      <= 1'b0;
      end_sent     <= 1'b0;
      elem_seen    <= 1'b0;
      sent         <= 32'd0;
      nonzero      <= 32'd0;
      picked       <= 32'd0;
      min_picked   <= 32'hFFFF_FFFF;
      max_withheld <= 32'd0;
    end else begin
      if (topk_done) job_open <= 1'b0;
      if (job_open && (job_abort || job_stop)) stopped <= 1'b1;
      if (hd_valid && hd_end && (state != T_IDLE)) stopped <= stopped || (state != 4'd8);
      nonzero      <= nonzero + nonzero_step;
      picked       <= picked + picked_step;
      min_picked   <= min_step;
      max_withheld <= max_step;
      if (se_fire) begin
        if (se_end) end_sent <= 1'b1;
        else begin
          elem_seen  <= 1'b1;
          last_index <= se_index;
          sent       <= sent + 32'd1;
        end
      end
    end
  end

  // STREAMS
  a_kv_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) kv_valid && kv_ready |-> job_open || go);
  a_se_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   se_valid && !se_ready |=> se_valid && $stable(
      {se_index, se_acc, se_end}
  ));
  a_se_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) se_push |-> se_in_ready);
  a_se_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) se_valid |-> !end_sent);
  a_se_ascending :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   se_fire && !se_end && elem_seen |-> se_index > last_index);

  // PASS PLAN
  a_pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   hist_take && !hd_end |-> hd_pass == {1'b0, cur_pass});
  a_granted_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) job_open && !go |=> (tk_granted == $past(
      tk_granted
  )) || (tk_granted == $past(
      tk_granted
  ) + 3'd1));
  a_final_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   tk_final_known && !go |=> tk_final_known && $stable(
      tk_final
  ));
  a_final_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) tk_final_known |-> tk_final <= 3'd4);
  a_passes_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) topk_passes <= 3'd4);

  // BOUNDARY SEARCH
  a_scan_reaches_need :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) scan_hit |-> scan_above + bin_total >= need);

  // SELECTION
  // Every selected key is at least as large as every withheld one, and a
  // complete job sends exactly min(k, nonzero keys).
  a_emit_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   (picked != 32'd0) |-> max_withheld <= min_picked);
  a_sent_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) sent <= k_wide);
  a_sent_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   topk_done && !stopped && !topk_fail |-> sent == m_expected);

  // REPORT
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) topk_done |-> job_open && end_sent);
  a_go_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> state == T_IDLE);

endmodule

bind ldm_topk ldm_topk_chk #(.KEY_LANES(KEY_LANES)) u_ldm_topk_chk (.*);
