// Bound assertions for the read engine, its request queues and its realigners.

// The three checkers of the read engine share this file, so its name matches
// only the first.
/* verilator lint_off DECLFILENAME */

module ldm_gather_chk #(
    parameter int NRC         = 9,
    parameter int BUS_BYTES   = 4,
    parameter int BURST_BOUND = 1024,
    parameter int NHAZ        = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NRC-1:0] rd_active,

    input logic [            NRC-1:0] rd_req_valid,
    input logic [            NRC-1:0] rd_req_ready,
    input logic [         NRC*32-1:0] rd_req_addr,
    input logic [          NRC*9-1:0] rd_req_bytes,
    input logic [            NRC-1:0] rd_rsp_valid,
    input logic [            NRC-1:0] rd_rsp_ready,
    input logic [NRC*BUS_BYTES*8-1:0] rd_rsp_data,
    input logic [            NRC-1:0] rd_rsp_last,
    input logic [            NRC-1:0] rd_rsp_err,

    input logic [   NHAZ-1:0] haz_valid,
    input logic [NHAZ*32-1:0] haz_lo,
    input logic [NHAZ*32-1:0] haz_hi,
    input logic [   NHAZ-1:0] haz_next,
    input logic [   NHAZ-1:0] haz_seen,
    input logic [   NHAZ-1:0] haz_announced,

    input logic        mem_ar_valid,
    input logic        mem_ar_ready,
    input logic [ 2:0] mem_ar_id,
    input logic [31:0] mem_ar_addr,
    input logic [ 3:0] mem_ar_len,
    input logic        mem_r_valid,
    input logic        mem_r_ready,
    input logic [ 2:0] mem_r_id,
    input logic        mem_r_last,

    input logic gather_busy,

    // INTERNAL ISSUE DECISION
    input logic                            issue_fire,
    input logic [                 NRC-1:0] issue_grant,
    input logic [32-$clog2(BUS_BYTES)-1:0] issue_word,
    input logic [                     3:0] issue_len,
    input logic [                     2:0] free_slot,
    input logic [                     7:0] slot_busy
);

  localparam int BOFF = $clog2(BUS_BYTES);
  localparam int NSLOT = 8;

  // Assertions start in the second cycle after reset from a flop of their own,
  // so the reset net is used only as an asynchronous reset.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

  // RESET STATE
  // The hazard history is control state and must be cleared by the reset. It
  // is checked at the unit's first clock edge, because the clock is gated.
  logic reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen && !checking |-> haz_seen == '0 && haz_announced == '0);

  // MEMORY PORT HANDSHAKES
  ar_held :
  assert property (@(posedge clk) disable iff (!checking)
      mem_ar_valid && !mem_ar_ready |=> mem_ar_valid && $stable(
      mem_ar_id
  ) && $stable(
      mem_ar_addr
  ) && $stable(
      mem_ar_len
  ));

  ar_aligned :
  assert property (@(posedge clk) disable iff (!checking)
      mem_ar_valid |-> mem_ar_addr[BOFF-1:0] == '0);

  ar_inside_bound :
  assert property (@(posedge clk) disable iff (!checking)
      mem_ar_valid |-> ((mem_ar_addr % BURST_BOUND) + (32'(mem_ar_len) + 1) * BUS_BYTES)
      <= BURST_BOUND);

  r_always_ready :
  assert property (@(posedge clk) disable iff (!checking) mem_r_ready);

  // ID LIFETIME
  logic [NSLOT-1:0] id_open;
  logic [      4:0] id_beats  [NSLOT];
  logic [      4:0] id_len    [NSLOT];
  logic [  NRC-1:0] slot_owner[NSLOT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_open <= '0;
    end else begin
      if (mem_r_valid && mem_r_ready) begin
        id_beats[mem_r_id] <= id_beats[mem_r_id] + 1'b1;
        if (mem_r_last) id_open[mem_r_id] <= 1'b0;
      end
      if (mem_ar_valid && mem_ar_ready) begin
        id_open[mem_ar_id]  <= 1'b1;
        id_beats[mem_ar_id] <= '0;
        id_len[mem_ar_id]   <= {1'b0, mem_ar_len} + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) slot_owner[free_slot] <= issue_grant;
  end

  id_not_reused :
  assert property (@(posedge clk) disable iff (!checking)
      mem_ar_valid && mem_ar_ready |-> !id_open[mem_ar_id]);

  beat_has_open_id :
  assert property (@(posedge clk) disable iff (!checking) mem_r_valid |-> id_open[mem_r_id]);

  beat_last_matches_len :
  assert property (@(posedge clk) disable iff (!checking)
      mem_r_valid |-> mem_r_last == (id_beats[mem_r_id] + 1'b1 == id_len[mem_r_id]));

  // HAZARD RULE
  // An entry's high bound is its last byte. A burst may end at 2^32, so its
  // end is formed in 33 bits.
  logic [NHAZ-1:0] issue_overlap;
  logic [    31:0] issue_lo;
  logic [    32:0] issue_end;

  assign issue_lo  = {issue_word, {BOFF{1'b0}}};
  assign issue_end = 33'(issue_lo) + (33'(issue_len) + 33'd1) * 33'(BUS_BYTES);

  always_comb begin
    for (int e = 0; e < NHAZ; e++) begin
      issue_overlap[e] = haz_valid[e] && (issue_lo <= haz_hi[32*e+:32]) &&
          (33'(haz_lo[32*e+:32]) < issue_end);
    end
  end

  no_issue_over_hazard :
  assert property (@(posedge clk) disable iff (!checking) issue_fire |-> issue_overlap == '0);

  next_one_entry :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(haz_next));

  // SLOT RESERVATION
  logic [NRC-1:0] holds;
  int             free_slots;
  int             lacking_others;

  always_comb begin
    holds = '0;
    free_slots = 0;
    for (int s = 0; s < NSLOT; s++) begin
      if (slot_busy[s]) holds = holds | slot_owner[s];
      else free_slots++;
    end
    lacking_others = $countones(rd_active & ~holds & ~issue_grant);
  end

  slot_rule :
  assert property (@(posedge clk) disable iff (!checking) issue_fire |-> free_slots > lacking_others);

  busy_follows_work :
  assert property (@(posedge clk) disable iff (!checking)
      (slot_busy != '0) || (rd_req_valid & rd_req_ready) != '0 |=> gather_busy);

  // CLIENT CHANNELS
  for (genvar c = 0; c < NRC; c++) begin : g_client
    logic [8:0] req_bytes;
    int         words_due  [$];
    int         word_count;

    assign req_bytes = rd_req_bytes[9*c+:9];

    req_held :
    assert property (@(posedge clk) disable iff (!checking)
        rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] &&
        $stable(
        rd_req_addr[32*c+:32]
    ) && $stable(
        rd_req_bytes[9*c+:9]
    ));

    req_legal :
    assert property (@(posedge clk) disable iff (!checking)
        rd_req_valid[c] |-> !rd_req_addr[32*c] && !req_bytes[0] && req_bytes >= 2 && req_bytes <= 256);

    rsp_held :
    assert property (@(posedge clk) disable iff (!checking)
        rd_rsp_valid[c] && !rd_rsp_ready[c] |=> rd_rsp_valid[c] &&
        $stable(
        rd_rsp_data[BUS_BYTES*8*c+:BUS_BYTES*8]
    ) && $stable(
        rd_rsp_last[c]
    ) && $stable(
        rd_rsp_err[c]
    ));

    // Every request returns exactly ceil(bytes / BUS_BYTES) words in request
    // order, the last one flagged.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        words_due.delete();
        word_count <= 0;
      end else begin
        if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
          if (rd_rsp_last[c]) begin
            void'(words_due.pop_front());
            word_count <= 0;
          end else begin
            word_count <= word_count + 1;
          end
        end
        if (rd_req_valid[c] && rd_req_ready[c])
          words_due.push_back((int'(req_bytes) + BUS_BYTES - 1) / BUS_BYTES);
      end
    end

    rsp_has_request :
    assert property (@(posedge clk) disable iff (!checking) rd_rsp_valid[c] |-> words_due.size() != 0);

    rsp_last_in_order :
    assert property (@(posedge clk) disable iff (!checking)
        rd_rsp_valid[c] && words_due.size() != 0 |->
        rd_rsp_last[c] == (word_count + 1 == words_due[0]));
  end

endmodule

// Queue invariants of one client's request queue.
module ldm_gather_req_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       req_valid,
    input logic       req_ready,
    input logic       cand_valid,
    input logic       take,
    input logic [1:0] count
);

  // Assertions start in the second cycle after reset from a flop of their own,
  // so the reset net is used only as an asynchronous reset.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

  count_in_range :
  assert property (@(posedge clk) disable iff (!checking) count <= 2);

  ready_when_room :
  assert property (@(posedge clk) disable iff (!checking) req_ready == (count < 2));

  take_needs_request :
  assert property (@(posedge clk) disable iff (!checking) take |-> cand_valid);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!checking) req_valid && req_ready |-> count < 2);

endmodule

// Credit and queue invariants of one client's realigner.
module ldm_gather_align_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       beat_valid,
    input logic       flush_pend,
    input logic       word_push,
    input logic       rsp_valid,
    input logic [1:0] count,
    input logic [1:0] used,
    input logic [1:0] reserve,
    input logic [1:0] space
);

  // Assertions start in the second cycle after reset from a flop of their own,
  // so the reset net is used only as an asynchronous reset.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

  queue_within_credit :
  assert property (@(posedge clk) disable iff (!checking) count <= used);

  credit_in_range :
  assert property (@(posedge clk) disable iff (!checking) used <= 3);

  reserve_within_space :
  assert property (@(posedge clk) disable iff (!checking) reserve <= space);

  one_word_a_cycle :
  assert property (@(posedge clk) disable iff (!checking) !(beat_valid && flush_pend));

  valid_follows_count :
  assert property (@(posedge clk) disable iff (!checking) rsp_valid == (count != 0));

  push_has_room :
  assert property (@(posedge clk) disable iff (!checking) word_push |-> count < 3 || rsp_valid);

endmodule

bind ldm_gather ldm_gather_chk #(
    .NRC        (NRC),
    .BUS_BYTES  (BUS_BYTES),
    .BURST_BOUND(BURST_BOUND),
    .NHAZ       (NHAZ)
) u_gather_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_active   (rd_active),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_addr (rd_req_addr),
    .rd_req_bytes(rd_req_bytes),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp_data (rd_rsp_data),
    .rd_rsp_last (rd_rsp_last),
    .rd_rsp_err  (rd_rsp_err),
    .haz_valid   (haz_valid),
    .haz_lo      (haz_lo),
    .haz_hi      (haz_hi),
    .haz_next    (haz_next),
    .haz_seen    (haz_seen),
    .haz_announced(haz_announced),
    .mem_ar_valid(mem_ar_valid),
    .mem_ar_ready(mem_ar_ready),
    .mem_ar_id   (mem_ar_id),
    .mem_ar_addr (mem_ar_addr),
    .mem_ar_len  (mem_ar_len),
    .mem_r_valid (mem_r_valid),
    .mem_r_ready (mem_r_ready),
    .mem_r_id    (mem_r_id),
    .mem_r_last  (mem_r_last),
    .gather_busy (gather_busy),
    .issue_fire  (issue_fire),
    .issue_grant (issue_grant),
    .issue_word  (issue_word),
    .issue_len   (issue_len),
    .free_slot   (free_slot),
    .slot_busy   (slot_busy)
);

bind ldm_gather_req ldm_gather_req_chk u_req_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .cand_valid(cand_valid),
    .take      (take),
    .count     (count)
);

bind ldm_gather_align ldm_gather_align_chk u_align_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .beat_valid(beat_valid),
    .flush_pend(flush_pend),
    .word_push (word_push),
    .rsp_valid (rsp_valid),
    .count     (count),
    .used      (used),
    .reserve   (reserve),
    .space     (space)
);
