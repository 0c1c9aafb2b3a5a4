// Bound checker for the write engine: client and memory handshakes, hazard entries, bursts and acks.
module ldm_wr_chk #(
    parameter integer NWC         = 7,
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024,
    parameter integer NHAZ        = 8,
    parameter integer BURST_BEATS = 16,
    parameter integer BUS_W       = BUS_BYTES * 8
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    wr_stop,
    input wire [         NWC-1:0] wr_req_valid,
    input wire [         NWC-1:0] wr_req_ready,
    input wire [      NWC*32-1:0] wr_req_addr,
    input wire [       NWC*9-1:0] wr_req_bytes,
    input wire [      NWC*24-1:0] wr_req_item,
    input wire [         NWC-1:0] wr_req_word_item,
    input wire [       NWC*8-1:0] wr_req_row_elem,
    input wire [       NWC*8-1:0] wr_req_row_dim,
    input wire [         NWC-1:0] wr_req_more,
    input wire [         NWC-1:0] wr_req_barrier,
    input wire [         NWC-1:0] wr_dat_valid,
    input wire [         NWC-1:0] wr_dat_ready,
    input wire [   NWC*BUS_W-1:0] wr_dat_data,
    input wire [         NWC-1:0] wr_dat_last,
    input wire [         NWC-1:0] wr_ack_valid,
    input wire [         NWC-1:0] wr_ack_err,
    input wire [         NWC-1:0] wr_ack_drop,
    input wire [        NHAZ-1:0] haz_valid,
    input wire [     NHAZ*32-1:0] haz_lo,
    input wire [     NHAZ*32-1:0] haz_hi,
    input wire [        NHAZ-1:0] haz_next,
    input wire [            31:0] haz_next_lo,
    input wire [            31:0] haz_next_hi,
    input wire                    mem_aw_valid,
    input wire                    mem_aw_ready,
    input wire [             2:0] mem_aw_id,
    input wire [            31:0] mem_aw_addr,
    input wire [             3:0] mem_aw_len,
    input wire                    mem_w_valid,
    input wire                    mem_w_ready,
    input wire [       BUS_W-1:0] mem_w_data,
    input wire [   BUS_BYTES-1:0] mem_w_strb,
    input wire                    mem_w_last,
    input wire                    mem_b_valid,
    input wire                    mem_b_ready,
    input wire [             2:0] mem_b_id,
    input wire                    mem_b_err,
    input wire                    wr_err_clear,
    input wire                    wr_err_valid,
    input wire [            27:0] wr_err_tag,
    input wire [            31:0] wr_err_addr,
    input wire [            31:0] answer_addr,
    input wire [$clog2(NHAZ)-1:0] accept_entry,
    input wire [            31:0] burst_addr,
    input wire                    aw_push,
    input wire                    aw_room,
    input wire                    beat_push,
    input wire                    beat_room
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

  // RESET STATE
  // The acknowledgements are control state and must be cleared by the reset.
  // They are checked at the unit's first clock edge.
  reg reset_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen && !past_valid |-> wr_ack_valid == '0 && wr_ack_err == '0 && wr_ack_drop == '0);

  `include "ldm_defs.vh"

  localparam integer OFFSET_W = $clog2(BUS_BYTES);
  localparam integer ROW_CLIENT = LDM_WC_OROW;
  localparam integer STATE_CLIENT = LDM_WC_OSTATE;

  // RESET
  // The reset is sampled on the clock here only to check the outputs while it is held.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> (wr_req_ready == '0 && wr_dat_ready == '0 &&
                                               wr_ack_valid == '0 && !mem_aw_valid && !mem_w_valid));
  /* verilator lint_on SYNCASYNCNET */

  // CLIENT HANDSHAKES
  genvar g;
  generate
    for (g = 0; g < NWC; g++) begin : g_client
      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
          wr_req_valid[g] && !wr_req_ready[g] |=> wr_req_valid[g] &&
          $stable(
          {wr_req_addr[g*32+:32], wr_req_bytes[g*9+:9], wr_req_item[g*24+:24],
                   wr_req_more[g], wr_req_barrier[g]}
      ));

      a_dat_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
          wr_dat_valid[g] && !wr_dat_ready[g] |=> wr_dat_valid[g] &&
          $stable(
          {wr_dat_data[g*BUS_W+:BUS_W], wr_dat_last[g]}
      ));

      a_req_shape :
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
          wr_req_valid[g] |-> !wr_req_addr[g*32] && !wr_req_bytes[g*9] &&
          wr_req_bytes[g*9+:9] >= 9'd2 && wr_req_bytes[g*9+:9] <= 9'd256);

      a_hazard_visible :
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
          wr_req_valid[g] && wr_req_ready[g] |=> haz_valid[$past(
          accept_entry
      )] && haz_lo[$past(
          accept_entry
      )*32+:32] == $past(
          wr_req_addr[g*32+:32]
      ) && haz_hi[$past(
          accept_entry
      )*32+:32] == $past(
          wr_req_addr[g*32+:32] + {23'd0, wr_req_bytes[g*9+:9]} - 32'd1
      ));

      a_next_of_accept :
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
          wr_req_valid[g] && wr_req_ready[g] |-> haz_next == (NHAZ'(1) << accept_entry) &&
          haz_next_lo == wr_req_addr[g*32+:32] &&
          haz_next_hi == wr_req_addr[g*32+:32] + {23'd0, wr_req_bytes[g*9+:9]} - 32'd1);
    end
  endgenerate

  // A dropped request is acknowledged as failed, so clients that do not
  // read the drop bit see an error
  a_drop_acked :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      (wr_ack_drop & ~(wr_ack_valid & wr_ack_err)) == '0);

  // The read engine counts on every entry that turns valid having been announced
  a_next_only_at_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      (wr_req_valid & wr_req_ready) == '0 |-> haz_next == '0);

  a_rise_announced :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (haz_valid & ~$past(
      haz_valid
  ) & ~$past(
      haz_next
  )) == '0);

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $onehot0(
      wr_req_valid & wr_req_ready
  ));

  // INTERNAL QUEUES
  a_aw_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) aw_push |-> aw_room);

  a_w_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) beat_push |-> beat_room);

  // MEMORY PORT HANDSHAKES
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid && !mem_aw_ready |=> mem_aw_valid &&
      $stable(
      {mem_aw_id, mem_aw_addr, mem_aw_len}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_w_valid && !mem_w_ready |=> mem_w_valid && $stable(
      {mem_w_data, mem_w_strb, mem_w_last}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_b_valid && !mem_b_ready |=> mem_b_valid && $stable(
      {mem_b_id, mem_b_err}
  ));

  // BURST SHAPE
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid |-> (mem_aw_addr % BUS_BYTES) == 0);

  a_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid |-> int'(mem_aw_addr % BURST_BOUND) + (int'(mem_aw_len) + 1) * BUS_BYTES <= BURST_BOUND);

  a_aw_length :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid |-> int'(mem_aw_len) < BURST_BEATS);

  a_aw_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) mem_aw_valid |-> haz_valid[mem_aw_id]);

  // The burst former holds a bus-aligned address at all times
  assert property (@(posedge clk) disable iff (!rst_n) burst_addr[$clog2(BUS_BYTES)-1:0] == '0);

  // The read engine registers its overlap check, so a valid entry keeps its bounds
  generate
    for (genvar e = 0; e < NHAZ; e++) begin : g_haz_stable
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid) haz_valid[e] && $past(
          haz_valid[e]
      ) |-> $stable(
          haz_lo[32*e+:32]
      ) && $stable(
          haz_hi[32*e+:32]
      ));
    end
  endgenerate

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) mem_w_valid |-> mem_w_strb != '0);

  // A response is matched to a burst start inside its request. The entry's
  // high bound is its last byte.
  a_answer_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_b_valid && mem_b_ready |-> answer_addr >= haz_lo[mem_b_id*32+:32] &&
      answer_addr <= haz_hi[mem_b_id*32+:32]);

  a_b_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) mem_b_valid |-> haz_valid[mem_b_id]);

  // TRANSACTION MODEL
  // Entries are followed from acceptance to ack through the memory port's IDs.
  int               accepted_q      [ NWC] [$];
  int               aw_len_q        [   $];
  int               w_owner_q       [   $];
  bit [BUS_BYTES:0] w_q             [   $];
  int               w_beat;
  int               unit_count;
  bit               unit_open       [ NWC];
  int               unit_of         [ NWC];
  bit               unit_started    [int];
  bit               unit_stopped    [int];  // the stop was seen while the unit was open
  bit               entry_continues [NHAZ];
  int               entry_unit      [NHAZ];
  bit               entry_seen_aw   [NHAZ];
  bit               entry_error     [NHAZ];
  bit               entry_barrier   [NHAZ];
  bit [   NHAZ-1:0] entry_wait      [NHAZ];
  int               entry_bursts_out[NHAZ];
  int               entry_beats     [NHAZ];
  int               entry_expected  [NHAZ];
  bit [   NHAZ-1:0] open_set;
  bit [   NHAZ-1:0] haz_before;
  bit [       31:0] entry_addr      [NHAZ];
  bit [       23:0] entry_item      [NHAZ];
  bit               entry_word_item [NHAZ];
  int               entry_row_elem  [NHAZ];
  int               entry_row_dim   [NHAZ];
  int               entry_client    [NHAZ];
  bit [       31:0] entry_aw_q      [NHAZ] [$];
  int               report_wait;  // edges until the capture shows, two for a row item
  bit [       27:0] report_tag;
  bit [       31:0] report_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NWC; c++) begin
        accepted_q[c].delete();
        unit_open[c] = 0;
        unit_of[c]   = 0;
      end
      aw_len_q.delete();
      w_owner_q.delete();
      w_q.delete();
      unit_started.delete();
      unit_stopped.delete();
      w_beat = 0;
      unit_count = 0;
      open_set = '0;
      haz_before = '0;
      report_wait = 0;
      for (int e = 0; e < NHAZ; e++) begin
        entry_bursts_out[e] = 0;
        entry_wait[e] = '0;
        entry_aw_q[e].delete();
      end
    end else begin
      // the first failing burst since the clear is reported by its first byte
      if (report_wait == 2) begin
        report_wait = wr_err_clear ? 0 : 1;
      end else if (report_wait == 1) begin
        a_err_burst :
        assert (wr_err_valid && wr_err_tag == report_tag && wr_err_addr == report_addr);
        report_wait = 0;
      end

      // hazard entries stay visible while a response is owed
      for (int e = 0; e < NHAZ; e++) begin
        if (haz_before[e] && !haz_valid[e]) begin
          a_hazard_held : assert (entry_bursts_out[e] == 0);
        end
      end
      haz_before = haz_valid;

      // acks in request order, after every response of the request
      for (int c = 0; c < NWC; c++) begin
        if (wr_ack_valid[c]) begin
          int e;
          a_ack_accepted : assert (accepted_q[c].size() > 0);
          if (accepted_q[c].size() > 0) begin
            e = accepted_q[c].pop_front();
            a_ack_complete : assert (entry_bursts_out[e] == 0 && !haz_valid[e]);
            a_ack_error : assert (wr_ack_err[c] == (entry_error[e] || !entry_seen_aw[e]));
            // a drop never reaches the bus and follows a stop
            a_ack_drop : assert (wr_ack_drop[c] == !entry_seen_aw[e]);
            if (wr_ack_drop[c]) begin
              a_drop_after_stop : assert (unit_stopped.exists(entry_unit[e]));
            end
            a_ack_beats :
            assert (!entry_seen_aw[e] || entry_error[e] || entry_beats[e] == entry_expected[e]);
            if (entry_continues[e]) begin
              a_unit_whole : assert (entry_seen_aw[e] == unit_started.exists(entry_unit[e]));
            end
            open_set[e] = 1'b0;
            for (int k = 0; k < NHAZ; k++) entry_wait[k][e] = 1'b0;
          end
        end
      end

      // write responses
      if (mem_b_valid && mem_b_ready) begin
        bit [31:0] first_byte;
        a_b_expected : assert (entry_bursts_out[mem_b_id] > 0);
        entry_bursts_out[mem_b_id]--;
        if (entry_aw_q[mem_b_id].size() > 0) begin
          first_byte = entry_aw_q[mem_b_id].pop_front();
          if (first_byte < entry_addr[mem_b_id]) first_byte = entry_addr[mem_b_id];
          if (mem_b_err && !entry_error[mem_b_id] &&
              (wr_err_clear || (!wr_err_valid && report_wait == 0))) begin
            report_wait = 1;
            report_addr = first_byte;
            report_tag  = {4'(entry_client[mem_b_id]), entry_item[mem_b_id]};
            if (entry_word_item[mem_b_id])
              report_tag[23:0] = entry_item[mem_b_id] + 24'((first_byte - entry_addr[mem_b_id]) / 4);
            if (entry_row_dim[mem_b_id] != 0) begin
              report_wait = 2;
              report_tag[23:0] = entry_item[mem_b_id] + 24'((2 * entry_row_elem[mem_b_id] +
                  int'(first_byte - entry_addr[mem_b_id])) / (2 * entry_row_dim[mem_b_id]));
            end
          end
        end
        if (mem_b_err) entry_error[mem_b_id] = 1'b1;
      end

      // bursts and barriers
      if (mem_aw_valid && mem_aw_ready) begin
        int e;
        e = int'(mem_aw_id);
        if (entry_barrier[e] && !entry_seen_aw[e]) begin
          a_barrier_order : assert (entry_wait[e] == '0);
        end
        if (!entry_continues[e]) unit_started[entry_unit[e]] = 1'b1;
        entry_seen_aw[e] = 1'b1;
        entry_bursts_out[e]++;
        entry_aw_q[e].push_back(mem_aw_addr);
        aw_len_q.push_back(mem_aw_len + 1);
        w_owner_q.push_back(e);
      end

      // write data against the oldest open burst; W may run ahead of AW
      if (mem_w_valid && mem_w_ready) w_q.push_back({mem_w_last, mem_w_strb});
      while (w_q.size() > 0 && aw_len_q.size() > 0) begin
        bit [BUS_BYTES:0] beat;
        beat = w_q.pop_front();
        w_beat++;
        entry_beats[w_owner_q[0]]++;
        a_w_last : assert (beat[BUS_BYTES] == (w_beat == aw_len_q[0]));
        if (w_beat == aw_len_q[0]) begin
          void'(aw_len_q.pop_front());
          void'(w_owner_q.pop_front());
          w_beat = 0;
        end
      end

      // acceptance
      for (int c = 0; c < NWC; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          int e;
          int off;
          int bytes;
          e = int'(accept_entry);
          off = int'(wr_req_addr[c*32+:OFFSET_W]);
          bytes = int'(wr_req_bytes[c*9+:9]);
          a_entry_free : assert (!open_set[e]);
          accepted_q[c].push_back(e);
          if (!unit_open[c]) begin
            unit_count++;
            unit_of[c] = unit_count;
          end
          entry_continues[e] = unit_open[c];
          entry_unit[e] = unit_of[c];
          unit_open[c] = wr_req_more[c];

          // an optimizer row whose state word follows continues on the state client
          if (c == ROW_CLIENT && wr_req_more[c]) begin
            unit_open[c] = 0;
            unit_open[STATE_CLIENT] = 1;
            unit_of[STATE_CLIENT] = unit_of[c];
          end
          entry_seen_aw[e] = 1'b0;
          entry_error[e] = 1'b0;
          entry_addr[e] = wr_req_addr[c*32+:32];
          entry_item[e] = wr_req_item[c*24+:24];
          entry_word_item[e] = wr_req_word_item[c];
          entry_row_elem[e] = int'(wr_req_row_elem[c*8+:8]);
          entry_row_dim[e] = int'(wr_req_row_dim[c*8+:8]);
          entry_client[e] = c;
          entry_aw_q[e].delete();
          entry_bursts_out[e] = 0;
          entry_beats[e] = 0;
          entry_expected[e] = (off + bytes + BUS_BYTES - 1) / BUS_BYTES;
          entry_barrier[e] = wr_req_barrier[c];
          entry_wait[e] = wr_req_barrier[c] ? (open_set & ~(NHAZ'(1) << e)) : '0;
          open_set[e] = 1'b1;
        end
      end

      // stop seen by every open unit, including a state word still to come
      if (wr_stop) begin
        for (int e = 0; e < NHAZ; e++) begin
          if (open_set[e]) unit_stopped[entry_unit[e]] = 1'b1;
        end
        for (int c = 0; c < NWC; c++) begin
          if (unit_open[c]) unit_stopped[unit_of[c]] = 1'b1;
        end
      end
    end
  end

endmodule

bind ldm_wr ldm_wr_chk #(
    .NWC        (NWC),
    .BUS_BYTES  (BUS_BYTES),
    .BURST_BOUND(BURST_BOUND),
    .NHAZ       (NHAZ),
    .BURST_BEATS(BURST_BEATS),
    .BUS_W      (BUS_W)
) u_ldm_wr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_stop         (wr_stop),
    .wr_req_valid    (wr_req_valid),
    .wr_req_ready    (wr_req_ready),
    .wr_req_addr     (wr_req_addr),
    .wr_req_bytes    (wr_req_bytes),
    .wr_req_item     (wr_req_item),
    .wr_req_word_item(wr_req_word_item),
    .wr_req_row_elem (wr_req_row_elem),
    .wr_req_row_dim  (wr_req_row_dim),
    .wr_req_more     (wr_req_more),
    .wr_req_barrier  (wr_req_barrier),
    .wr_dat_valid    (wr_dat_valid),
    .wr_dat_ready    (wr_dat_ready),
    .wr_dat_data     (wr_dat_data),
    .wr_dat_last     (wr_dat_last),
    .wr_ack_valid    (wr_ack_valid),
    .wr_ack_err      (wr_ack_err),
    .wr_ack_drop     (wr_ack_drop),
    .haz_valid       (haz_valid),
    .haz_lo          (haz_lo),
    .haz_hi          (haz_hi),
    .haz_next        (haz_next),
    .haz_next_lo     (haz_next_lo),
    .haz_next_hi     (haz_next_hi),
    .mem_aw_valid    (mem_aw_valid),
    .mem_aw_ready    (mem_aw_ready),
    .mem_aw_id       (mem_aw_id),
    .mem_aw_addr     (mem_aw_addr),
    .mem_aw_len      (mem_aw_len),
    .mem_w_valid     (mem_w_valid),
    .mem_w_ready     (mem_w_ready),
    .mem_w_data      (mem_w_data),
    .mem_w_strb      (mem_w_strb),
    .mem_w_last      (mem_w_last),
    .mem_b_valid     (mem_b_valid),
    .mem_b_ready     (mem_b_ready),
    .mem_b_id        (mem_b_id),
    .mem_b_err       (mem_b_err),
    .wr_err_clear    (wr_err_clear),
    .wr_err_valid    (wr_err_valid),
    .wr_err_tag      (wr_err_tag),
    .wr_err_addr     (wr_err_addr),
    .answer_addr     (answer_addr),
    .accept_entry    (accept_entry_q),
    .burst_addr      (former_addr_q),
    .aw_push         (burst_end),
    .aw_room         (aw_in_ready),
    .beat_push       (beat_push),
    .beat_room       (buffer_count_q != BUFFER_FULL)
);
