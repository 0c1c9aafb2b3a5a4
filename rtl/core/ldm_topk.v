// Top-k selector: radix histogram passes, boundary search and the emit pass.
module ldm_topk #(
    parameter integer BUS_BYTES = 4,
    parameter integer KEY_LANES = BUS_BYTES / 4
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    // Only k concerns this unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire         job_go,
    input wire [  3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         job_abort,
    input wire         job_stop,

    // KEY STREAM FROM THE DELTA UNIT
    input  wire                    kv_valid,
    output wire                    kv_ready,
    input  wire                    kv_end,
    input  wire [             2:0] kv_pass,
    input  wire                    kv_last,
    input  wire [   KEY_LANES-1:0] kv_mask,
    input  wire [            20:0] kv_index,
    input  wire [KEY_LANES*32-1:0] kv_key,
    input  wire [KEY_LANES*32-1:0] kv_acc,

    // PASS PLAN TO THE DELTA UNIT
    output reg [2:0] tk_granted,
    output reg       tk_final_known,
    output reg [2:0] tk_final,

    // SELECTED ELEMENTS
    output wire        se_valid,
    input  wire        se_ready,
    output wire [20:0] se_index,
    output wire [31:0] se_acc,
    output wire        se_end,

    // REPORT
    output reg         topk_done,
    output reg         topk_fail,
    output reg  [ 7:0] topk_code,
    output wire [23:0] topk_item,
    output reg  [ 2:0] topk_passes,
    output wire        topk_busy,
    output wire        topk_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  localparam integer KL = KEY_LANES;
  localparam integer CW = 21;  // bin and group counts
  localparam integer KV_W = 1 + 3 + 1 + KL + 21 + KL * 64;
  localparam integer SE_W = 1 + 21 + 32;
  localparam integer LANE_W = (KL > 1) ? $clog2(KL) : 1;

  // STATES
  localparam [3:0] T_IDLE = 4'd0;
  localparam [3:0] T_HIST = 4'd1;
  localparam [3:0] T_DRAIN = 4'd2;
  localparam [3:0] T_TREE = 4'd3;
  localparam [3:0] T_PICK = 4'd4;
  localparam [3:0] T_BINS = 4'd5;
  localparam [3:0] T_DECIDE = 4'd6;
  localparam [3:0] T_EMIT = 4'd7;
  localparam [3:0] T_FLUSH = 4'd8;

  integer i;
  integer j;
  integer g;
  integer t;
  integer p;
  integer b;
  integer e;
  integer s;
  integer u;
  genvar lane;

  reg  [3:0] state;
  wire       go = job_go && (job_op == LDM_OP_SELECT_PACK);
  wire       stop_now = job_abort || job_stop;

  assign topk_item = 24'd0;
  assign topk_busy = (state != T_IDLE);

  // KEY INPUT QUEUE
  wire            hd_valid;
  wire [KV_W-1:0] hd_data;
  wire            hd_pop;

  ldm_fifo #(
      .WIDTH(KV_W),
      .DEPTH(2)
  ) u_kv_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kv_valid),
      .in_ready (kv_ready),
      .in_data  ({kv_end, kv_pass, kv_last, kv_mask, kv_index, kv_key, kv_acc}),
      .out_valid(hd_valid),
      .out_ready(hd_pop),
      .out_data (hd_data)
  );

  wire             hd_end = hd_data[KV_W-1];
  wire [      2:0] hd_pass = hd_data[KV_W-2-:3];
  wire             hd_last = hd_data[KV_W-5];
  wire [   KL-1:0] hd_mask = hd_data[KV_W-6-:KL];
  wire [     20:0] hd_index = hd_data[KL*64+:21];
  wire [KL*32-1:0] hd_key = hd_data[KL*32+:KL*32];
  wire [KL*32-1:0] hd_acc = hd_data[0+:KL*32];

  // JOB STATE
  reg  [     14:0] cfg_k;
  reg  [      1:0] cur_pass;  // histogram pass 0 to 3
  reg  [     31:0] prefix;
  reg  [     31:0] prefix_mask;
  reg  [   CW-1:0] need;  // keys still to take from the prefix's keys
  reg              aborted;
  reg              end_seen;
  reg              se_end_sent;
  reg              emit_tail;  // last beat of the emit pass taken
  reg              stream_cut;  // the key stream ended inside the emit pass
  reg              stop_seen;

  // SELECTED-ELEMENT QUEUE
  wire             se_in_ready;
  reg              se_push;
  reg  [ SE_W-1:0] se_in;
  wire [ SE_W-1:0] se_out;

  ldm_fifo #(
      .WIDTH(SE_W),
      .DEPTH(2)
  ) u_se_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (se_push),
      .in_ready (se_in_ready),
      .in_data  (se_in),
      .out_valid(se_valid),
      .out_ready(se_ready),
      .out_data (se_out)
  );

  assign se_end   = se_out[SE_W-1];
  assign se_index = se_out[32+:21];
  assign se_acc   = se_out[31:0];

  // HISTOGRAM INTAKE
  wire            hist_take = (state == T_HIST) && hd_valid && !stop_now;
  wire            hist_beat = hist_take && !hd_end;
  wire [  KL-1:0] lane_inc;
  wire [KL*8-1:0] lane_bin;
  wire            bank_clear;

  generate
    for (lane = 0; lane < KL; lane = lane + 1) begin : g_intake
      wire [31:0] key = hd_key[lane*32+:32];
      assign lane_inc[lane] = hist_beat && hd_mask[lane] && (key != 32'd0) &&
          ((key & prefix_mask) == prefix);
      assign lane_bin[lane*8+:8] = key[31-8*cur_pass-:8];
    end
  endgenerate

  // BANKS
  reg  [   KL-1:0] look_valid;
  reg  [      7:0] look_bin;
  wire [KL*CW-1:0] look_count;
  wire [   KL-1:0] bank_sel;

  generate
    for (lane = 0; lane < KL; lane = lane + 1) begin : g_bank
      ldm_topk_bank #(
          .COUNT_W(CW)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (bank_clear),
          .inc_valid (lane_inc[lane]),
          .inc_bin   (lane_bin[lane*8+:8]),
          .look_valid(look_valid[lane]),
          .look_bin  (look_bin),
          .look_count(look_count[lane*CW+:CW]),
          .ram_sel   (bank_sel[lane])
      );
    end
  endgenerate

  assign topk_ram_sel = |bank_sel;

  // GROUP COUNTERS
  // Sixteen flop counters, each the sum of 16 bins, find the boundary group
  // without reading the RAM.
  reg [CW-1:0] group_count[0:15];
  reg [CW-1:0] group_step [0:15];

  always @(*) begin
    for (i = 0; i < 16; i = i + 1) begin
      group_step[i] = {CW{1'b0}};
      for (j = 0; j < KL; j = j + 1) begin
        if (lane_inc[j] && (lane_bin[j*8+4+:4] == i[3:0])) begin
          group_step[i] = group_step[i] + {{(CW - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < 16; g = g + 1) group_count[g] <= {CW{1'b0}};
    end else if (bank_clear) begin
      for (g = 0; g < 16; g = g + 1) group_count[g] <= {CW{1'b0}};
    end else begin
      for (g = 0; g < 16; g = g + 1) group_count[g] <= group_count[g] + group_step[g];
    end
  end

  // SUFFIX SUMS
  // Four doubling steps turn the group counts into the number of keys in
  // each group and every group above it. Each step's addend is picked from
  // the previous step's sums and registered, so the step select does not sit
  // in front of the adders.
  reg  [CW-1:0] suffix                         [0:15];
  reg  [CW-1:0] partner                        [0:15];  // addend of the next doubling step
  reg  [CW-1:0] tree_sum                       [0:15];
  reg  [   1:0] tree_step;
  wire [  31:0] next_span = 32'd2 << tree_step;

  always @(*) begin
    for (t = 0; t < 16; t = t + 1) tree_sum[t] = suffix[t] + partner[t];
  end

  always @(posedge clk) begin
    if (state == T_DRAIN) begin
      for (t = 0; t < 16; t = t + 1) begin
        suffix[t]  <= group_count[t];
        partner[t] <= (t < 15) ? group_count[(t+1)%16] : {CW{1'b0}};
      end
    end else if (state == T_TREE) begin
      for (t = 0; t < 16; t = t + 1) begin
        suffix[t]  <= tree_sum[t];
        partner[t] <= {CW{1'b0}};
        for (u = 1; u < 16; u = u + 1) begin
          if (t + next_span == u) partner[t] <= tree_sum[u];
        end
      end
    end
  end

  // GROUP PICK
  wire [CW-1:0] nonzero = suffix[0];
  wire [CW-1:0] k_wide = {{(CW - 15) {1'b0}}, cfg_k};
  wire [CW-1:0] m_first = (k_wide < nonzero) ? k_wide : nonzero;
  wire [CW-1:0] need_now = (cur_pass == 2'd0) ? m_first : need;
  reg  [   3:0] pick_group;
  reg  [CW-1:0] pick_above;

  always @(*) begin
    pick_group = 4'd0;
    pick_above = suffix[1];
    for (p = 1; p < 16; p = p + 1) begin
      if (suffix[p] >= need_now) begin
        pick_group = p[3:0];
        pick_above = (p == 15) ? {CW{1'b0}} : suffix[(p+1)%16];
      end
    end
  end

  // BIN SCAN
  // The group's bins are read from the top, one per cycle, and the first bin
  // that brings the running count to the need is the boundary.
  reg [   3:0] scan_group;
  reg [   4:0] scan_issue;  // bins left to read
  reg [   3:0] scan_bin_s1;
  reg [   3:0] scan_bin_s2;
  reg          scan_valid_s1;
  reg          scan_valid_s2;
  reg [CW-1:0] scan_above;
  reg [CW-1:0] bin_total;
  reg [   7:0] found_bin;
  reg [CW-1:0] found_above;
  reg [CW-1:0] found_count;

  always @(*) begin
    bin_total = {CW{1'b0}};
    for (b = 0; b < KL; b = b + 1) bin_total = bin_total + look_count[b*CW+:CW];
  end

  // The group's lowest bin always ends the scan, so a count that disagrees
  // with its group can never leave the search waiting.
  wire scan_hit = (state == T_BINS) && scan_valid_s2 &&
      ((scan_above + bin_total >= need) || (scan_bin_s2 == 4'd0));

  always @(*) begin
    look_valid = {KL{1'b0}};
    look_bin   = {scan_group, scan_issue[3:0] - 4'd1};
    if ((state == T_BINS) && (scan_issue != 5'd0)) look_valid = {KL{1'b1}};
  end

  // DECISION
  wire [       4:0] byte_shift = 5'd24 - {cur_pass, 3'd0};
  wire [      31:0] prefix_next = prefix | ({24'd0, found_bin} << byte_shift);
  wire [      31:0] mask_next = prefix_mask | (32'hFF << byte_shift);
  wire              exact = (found_above + found_count == need);
  wire              to_emit = exact || (cur_pass == 2'd3);

  // EMIT SELECTION
  reg  [    CW-1:0] ties_need;
  reg  [    CW-1:0] ties_taken;
  reg  [    CW-1:0] ties_run;
  reg  [    KL-1:0] pick_lane;
  reg  [    KL-1:0] ser_sel;
  reg  [      20:0] ser_index;
  reg  [ KL*32-1:0] ser_acc;
  reg  [LANE_W-1:0] ser_lane;
  wire [      31:0] ser_acc_lane;

  generate
    if (KL > 1) begin : g_acc_lanes
      assign ser_acc_lane = ser_acc[ser_lane*32+:32];
    end else begin : g_acc_one
      assign ser_acc_lane = ser_acc[31:0];
    end
  endgenerate
  reg ser_one;  // at most one lane left

  always @(*) begin
    ties_run  = ties_taken;
    pick_lane = {KL{1'b0}};
    for (e = 0; e < KL; e = e + 1) begin
      if (hd_mask[e] && (hd_key[e*32+:32] != 32'd0)) begin
        if ((hd_key[e*32+:32] & prefix_mask) > prefix) begin
          pick_lane[e] = 1'b1;
        end else if (((hd_key[e*32+:32] & prefix_mask) == prefix) && (ties_run < ties_need)) begin
          pick_lane[e] = 1'b1;
          ties_run     = ties_run + {{(CW - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @(*) begin
    ser_lane = {LANE_W{1'b0}};
    for (s = KL - 1; s >= 0; s = s - 1) begin
      if (ser_sel[s]) ser_lane = s[LANE_W-1:0];
    end
    ser_one = 1'b1;
    for (s = 0; s < KL; s = s + 1) begin
      if (ser_sel[s] && (s[LANE_W-1:0] != ser_lane)) ser_one = 1'b0;
    end
  end

  wire ser_push = (ser_sel != {KL{1'b0}}) && se_in_ready;
  wire ser_free = (ser_sel == {KL{1'b0}}) || (ser_one && ser_push);
  wire emit_take = (state == T_EMIT) && hd_valid && !stop_now && !emit_tail && ser_free;
  wire emit_beat = emit_take && !hd_end && (hd_pass == tk_final);

  // FLUSH
  assign bank_clear = go || ((state == T_DECIDE) && !to_emit && !stop_now);
  wire flush_take = (state == T_FLUSH) && hd_valid && !end_seen;
  // A stream cut inside the emit pass means the delta unit failed. Its end
  // entry is held until the stop arrives, so the packetizer drops the packet
  // it is filling instead of closing it short.
  wire end_push = (state == T_FLUSH) && !se_end_sent && (ser_sel == {KL{1'b0}}) && se_in_ready &&
      (!stream_cut || stop_seen || stop_now);

  assign hd_pop = hist_take || emit_take || flush_take;

  always @(*) begin
    se_push = 1'b0;
    se_in   = {1'b0, ser_index + {{(21 - LANE_W) {1'b0}}, ser_lane}, ser_acc_lane};
    if (ser_push && (state == T_EMIT) && !stop_now) begin
      se_push = 1'b1;
    end else if (end_push) begin
      se_push = 1'b1;
      se_in   = {1'b1, {(SE_W - 1) {1'b0}}};
    end
  end

  // CONTROL
  wire finish = (state == T_FLUSH) && end_seen && se_end_sent && !se_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= T_IDLE;
      cfg_k          <= 15'd0;
      cur_pass       <= 2'd0;
      prefix         <= 32'd0;
      prefix_mask    <= 32'd0;
      need           <= {CW{1'b0}};
      aborted        <= 1'b0;
      end_seen       <= 1'b0;
      se_end_sent    <= 1'b0;
      emit_tail      <= 1'b0;
      stream_cut     <= 1'b0;
      stop_seen      <= 1'b0;
      tree_step      <= 2'd0;
      scan_group     <= 4'd0;
      scan_issue     <= 5'd0;
      scan_valid_s1  <= 1'b0;
      scan_valid_s2  <= 1'b0;
      scan_above     <= {CW{1'b0}};
      found_bin      <= 8'd0;
      found_above    <= {CW{1'b0}};
      found_count    <= {CW{1'b0}};
      ties_need      <= {CW{1'b0}};
      ties_taken     <= {CW{1'b0}};
      ser_sel        <= {KL{1'b0}};
      tk_granted     <= 3'd0;
      tk_final_known <= 1'b0;
      tk_final       <= 3'd0;
      topk_done      <= 1'b0;
      topk_fail      <= 1'b0;
      topk_code      <= LDM_ST_OK;
      topk_passes    <= 3'd0;
    end else begin
      topk_done     <= 1'b0;
      scan_valid_s1 <= (state == T_BINS) && (scan_issue != 5'd0);
      scan_valid_s2 <= scan_valid_s1;
      if (ser_push) ser_sel <= ser_sel & ~({{(KL - 1) {1'b0}}, 1'b1} << ser_lane);
      if ((state != T_IDLE) && stop_now) stop_seen <= 1'b1;

      if (go) begin
        state          <= T_HIST;
        cfg_k          <= job_desc[LDM_JD_SP_K*32+:15];
        cur_pass       <= 2'd0;
        prefix         <= 32'd0;
        prefix_mask    <= 32'd0;
        need           <= {CW{1'b0}};
        aborted        <= 1'b0;
        end_seen       <= 1'b0;
        se_end_sent    <= 1'b0;
        emit_tail      <= 1'b0;
        stream_cut     <= 1'b0;
        stop_seen      <= 1'b0;
        ser_sel        <= {KL{1'b0}};
        tk_granted     <= 3'd0;
        // With k zero the delta pass is the last one, so no residual-out is read early.
        tk_final_known <= (job_desc[LDM_JD_SP_K*32+:15] == 15'd0);
        tk_final       <= 3'd0;
        topk_fail      <= 1'b0;
        topk_code      <= LDM_ST_OK;
        topk_passes    <= 3'd0;
      end else if ((state != T_IDLE) && (state != T_FLUSH) && stop_now) begin
        // A stop ends selection at once, and the stream is drained up to its end beat.
        state   <= T_FLUSH;
        ser_sel <= {KL{1'b0}};
        if (job_abort) aborted <= 1'b1;
      end else begin
        case (state)
          T_HIST: begin
            if (hist_take && hd_end) begin
              end_seen <= 1'b1;
              state    <= T_FLUSH;
            end else if (hist_take && hd_last) begin
              state <= T_DRAIN;
            end
          end

          // The last increments land in the RAM while the group sums settle.
          T_DRAIN: begin
            tree_step <= 2'd0;
            state     <= T_TREE;
          end

          T_TREE: begin
            tree_step <= tree_step + 2'd1;
            if (tree_step == 2'd3) state <= T_PICK;
          end

          T_PICK: begin
            if (cur_pass == 2'd0) need <= m_first;
            if (need_now == {CW{1'b0}}) begin
              topk_passes    <= 3'd1;
              tk_final_known <= 1'b1;
              tk_final       <= 3'd0;
              state          <= T_FLUSH;
            end else begin
              scan_group <= pick_group;
              scan_above <= pick_above;
              scan_issue <= 5'd16;
              state      <= T_BINS;
            end
          end

          T_BINS: begin
            if (scan_issue != 5'd0) scan_issue <= scan_issue - 5'd1;
            if (scan_hit) begin
              found_bin   <= {scan_group, scan_bin_s2};
              found_above <= scan_above;
              found_count <= bin_total;
              scan_issue  <= 5'd0;
              state       <= T_DECIDE;
            end else if (scan_valid_s2) begin
              scan_above <= scan_above + bin_total;
            end
          end

          T_DECIDE: begin
            topk_passes <= {1'b0, cur_pass} + 3'd1;
            tk_granted  <= {1'b0, cur_pass} + 3'd1;
            prefix      <= prefix_next;
            prefix_mask <= mask_next;
            if (to_emit) begin
              ties_need      <= need - found_above;
              ties_taken     <= {CW{1'b0}};
              tk_final_known <= 1'b1;
              tk_final       <= {1'b0, cur_pass} + 3'd1;
              state          <= T_EMIT;
            end else begin
              need     <= need - found_above;
              cur_pass <= cur_pass + 2'd1;
              state    <= T_HIST;
            end
          end

          T_EMIT: begin
            if (emit_take && hd_end) begin
              end_seen   <= 1'b1;
              stream_cut <= 1'b1;
              state      <= T_FLUSH;
            end else if (emit_beat) begin
              ties_taken <= ties_run;
              ser_sel    <= pick_lane;
              ser_index  <= hd_index;
              ser_acc    <= hd_acc;
              if (hd_last) emit_tail <= 1'b1;
            end
            if (emit_tail && (ser_sel == {KL{1'b0}})) state <= T_FLUSH;
          end

          T_FLUSH: begin
            if (flush_take && hd_end) end_seen <= 1'b1;
            if (end_push) se_end_sent <= 1'b1;
            if (finish) begin
              state     <= T_IDLE;
              topk_done <= 1'b1;
              topk_fail <= aborted;
              topk_code <= aborted ? LDM_ST_ABORTED : LDM_ST_OK;
            end
          end

          default: state <= T_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    scan_bin_s1 <= scan_issue[3:0] - 4'd1;
    scan_bin_s2 <= scan_bin_s1;
  end

endmodule
