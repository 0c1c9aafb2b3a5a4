// Downlink decoder: reads the MERGE packets twice, checks them and streams their entries to the merge.
module ldm_dnl #(
    parameter integer ELEM_FMT  = 0,
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    // Only a few descriptor words concern this unit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire         job_go,
    input wire [  3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         job_abort,
    input wire         job_stop,

    // DOWNLINK PACKETS, READ CLIENT 9
    output reg              pk_req_valid,
    input  wire             pk_req_ready,
    output reg  [     31:0] pk_req_addr,
    output reg  [      8:0] pk_req_bytes,
    input  wire             pk_rsp_valid,
    output wire             pk_rsp_ready,
    input  wire [BUS_W-1:0] pk_rsp_data,
    input  wire             pk_rsp_last,
    input  wire             pk_rsp_err,

    // ENTRIES TO THE MERGE DATAPATH
    output reg         ent_start,
    output wire        ent_valid,
    input  wire        ent_ready,
    output wire        ent_end,
    output wire [20:0] ent_index,
    output wire [31:0] ent_value,

    // REPORT
    output reg         dnl_done,
    output reg         dnl_fail,
    output reg  [ 7:0] dnl_code,
    output reg  [23:0] dnl_item,
    output reg  [31:0] dnl_addr,
    output reg  [ 3:0] dnl_client,
    output reg  [ 7:0] dnl_reason,
    output reg  [20:0] dnl_count,
    output wire        dnl_busy
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  // SIZES
  localparam integer WINDOW = BUS_BYTES * 4;
  localparam integer PTR_W = $clog2(WINDOW) + 1;
  localparam integer ENT_DEPTH = 8;  // covers the tokens of the decoder and dequantizer stages
  localparam integer ENT_W = 1 + 21 + 32;
  localparam integer INFO_DEPTH = 4;
  localparam integer INFO_W = 8 + 1 + 16 + 10 + 11 + PTR_W;
  localparam integer SLOT_MAX = LDM_PKT_HEADER + LDM_PKT_MAX_PAY + LDM_PKT_CRC;  // bytes read of a slot
  localparam integer REQ_MAX = LDM_MAXREQ;
  localparam integer MERGE_OPEN = 512;  // bytes in flight in the merge pass
  localparam integer FIRST_PAY = LDM_PKT_HEADER % BUS_BYTES;  // first payload byte in its word
  localparam [10:0] HDR_LAST_OFF = 11'd16;  // word holding LENGTH and SCALE
  localparam [10:0] BUS_B11 = BUS_BYTES[10:0];
  localparam [10:0] REQ11 = REQ_MAX[10:0];
  localparam [15:0] BUS_B16 = BUS_BYTES[15:0];
  localparam [16:0] BUS_B17 = BUS_BYTES[16:0];
  localparam [3:0] ENT_FULL = ENT_DEPTH[3:0];

  // STATES
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CHECK = 2'd1;
  localparam [1:0] ST_MERGE = 2'd2;

  reg [1:0] state;

  // JOB CONFIGURATION
  wire go = job_go && (job_op == LDM_OP_MERGE);
  reg [20:0] cfg_count;
  reg [20:0] cfg_packets;
  reg [31:0] cfg_base;
  reg [15:0] cfg_stride;
  reg [31:0] cfg_round;
  reg [22:0] cfg_first;
  reg [2:0] cfg_table;
  reg [10:0] cfg_slot;  // bytes read of each slot

  wire [15:0] desc_stride = job_desc[LDM_JD_MG_PKT_STEP*32+:16];
  wire [10:0] slot_max = SLOT_MAX[10:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_count   <= 21'd0;
      cfg_packets <= 21'd0;
      cfg_base    <= 32'd0;
      cfg_stride  <= 16'd0;
      cfg_round   <= 32'd0;
      cfg_first   <= 23'd0;
      cfg_table   <= 3'd0;
      cfg_slot    <= 11'd0;
    end else if (go) begin
      cfg_count   <= job_desc[LDM_JD_MG_COUNT*32+:21];
      cfg_packets <= job_desc[LDM_JD_MG_PACKETS*32+:21];
      cfg_base    <= job_desc[LDM_JD_MG_PKT_BASE*32+:32];
      cfg_stride  <= desc_stride;
      cfg_round   <= job_desc[LDM_JD_MG_ROUND*32+:32];
      cfg_first   <= job_desc[LDM_JD_MG_FIRST*32+:23];
      cfg_table   <= job_desc[LDM_JD_CTRL*32+LDM_CTRL_TABLE_LSB+:LDM_CTRL_TABLE_W];
      cfg_slot    <= (desc_stride > {5'd0, slot_max}) ? slot_max : desc_stride[10:0];
    end
  end

  wire [10:0] slot_last_off = cfg_slot - BUS_B11;

  // FAILURE AND STOP STATE
  reg active;
  reg fail_q;  // the failure of the job is known
  reg aborted;
  reg err_seen;  // first bus error of the pass
  reg [20:0] err_packet;
  reg [31:0] err_addr;
  reg tok_fail;  // first failing entry of the merge pass
  reg [20:0] tok_fail_packet;
  reg [7:0] tok_fail_reason;

  reg stopped;  // a stop came during the job
  wire stopping = active && (job_abort || job_stop);
  wire halt = stopping || stopped || aborted || fail_q;
  wire in_check = (state == ST_CHECK);
  wire in_merge = (state == ST_MERGE);

  // PACKET REQUESTS
  // Requests run ahead of the data. After a failing entry the requests of
  // its slot still go out, because the verdict waits for the last word of
  // the slot.
  reg req_run;
  reg [20:0] req_left;  // slots still to request
  reg [20:0] req_packet;
  reg [10:0] req_off;
  reg [31:0] req_slot;
  reg [15:0] reads_open;  // requests without their last word
  reg [15:0] bytes_open;  // bytes requested and not yet returned

  wire [10:0] req_rest = cfg_slot - req_off;
  wire req_final = (req_rest <= REQ11);
  wire [8:0] req_size = req_final ? req_rest[8:0] : REQ_MAX[8:0];
  wire [15:0] bytes_after = bytes_open + {7'd0, req_size};

  // The merge pass keeps no more than MERGE_OPEN bytes in flight, because
  // reads held behind a slow decoder would otherwise take the reorder slots
  // that the snapshot reads of the merge need.
  wire req_full = in_merge && (bytes_after > MERGE_OPEN[15:0]);
  wire req_hold = halt || err_seen || req_full || (tok_fail && (req_packet > tok_fail_packet));
  wire req_fire = pk_req_valid && pk_req_ready;
  wire req_step = active && req_run && !req_hold && (!pk_req_valid || pk_req_ready);
  wire pass_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_run      <= 1'b0;
      req_left     <= 21'd0;
      req_packet   <= 21'd0;
      req_off      <= 11'd0;
      req_slot     <= 32'd0;
      pk_req_valid <= 1'b0;
    end else if (go) begin
      req_run      <= 1'b0;
      pk_req_valid <= 1'b0;
    end else begin
      if (pass_start) begin
        req_run    <= (cfg_packets != 21'd0);
        req_left   <= cfg_packets;
        req_packet <= 21'd0;
        req_off    <= 11'd0;
        req_slot   <= cfg_base;
      end else if (req_step) begin
        if (req_final) begin
          req_off    <= 11'd0;
          req_slot   <= req_slot + {16'd0, cfg_stride};
          req_left   <= req_left - 21'd1;
          req_packet <= req_packet + 21'd1;
          if (req_left == 21'd1) req_run <= 1'b0;
        end else begin
          req_off <= req_off + REQ11;
        end
      end
      if (req_step) pk_req_valid <= 1'b1;
      else if (req_fire) pk_req_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (req_step) begin
      pk_req_addr  <= req_slot + {21'd0, req_off};
      pk_req_bytes <= req_size;
    end
  end

  // RESPONSE POSITION
  // The position runs on every word, also while words are dropped, so that
  // the end of each slot is known until the job ends.
  reg  [10:0] rsp_off;  // byte offset of the word in its slot
  reg  [20:0] rsp_packet;  // slots completed
  reg  [31:0] rsp_slot;
  reg  [31:0] rsp_req;  // start address of the word's request
  reg  [16:0] tail_left;  // packet bytes from this word to the end of the CRC

  wire        rsp_fire = pk_rsp_valid && pk_rsp_ready;
  wire        slot_end = (rsp_off == slot_last_off);
  wire [10:0] off_next = rsp_off + BUS_B11;
  wire        req_end = (off_next[7:0] == 8'd0);
  wire [31:0] next_slot = rsp_slot + {16'd0, cfg_stride};
  wire        hdr_word = (rsp_off == HDR_LAST_OFF);
  wire [15:0] word_length = pk_rsp_data[15:0];  // bytes 16 and 17 of the packet
  wire [16:0] tail_after_hdr = {1'b0, word_length} + 17'd24 - 17'd16 - BUS_B17;
  wire [16:0] tail_take = (tail_left < BUS_B17) ? tail_left : BUS_B17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_off    <= 11'd0;
      rsp_packet <= 21'd0;
      rsp_slot   <= 32'd0;
      rsp_req    <= 32'd0;
      tail_left  <= 17'd0;
    end else if (pass_start) begin
      rsp_off    <= 11'd0;
      rsp_packet <= 21'd0;
      rsp_slot   <= cfg_base;
      rsp_req    <= cfg_base;
      tail_left  <= 17'd0;
    end else if (rsp_fire) begin
      if (slot_end) begin
        rsp_off    <= 11'd0;
        rsp_packet <= rsp_packet + 21'd1;
        rsp_slot   <= next_slot;
        rsp_req    <= next_slot;
      end else begin
        rsp_off <= off_next;
        if (req_end) rsp_req <= rsp_req + 32'd256;
      end
      if (hdr_word) tail_left <= tail_after_hdr;
      else if (rsp_off > HDR_LAST_OFF) tail_left <= tail_left - tail_take;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= 16'd0;
      bytes_open <= 16'd0;
    end else begin
      reads_open <= reads_open + {15'd0, req_fire} - {15'd0, rsp_fire && pk_rsp_last};
      bytes_open <= (req_step ? bytes_after : bytes_open) - (rsp_fire ? BUS_B16 : 16'd0);
    end
  end

  // WORD USE
  // A word with a bus error is never used. After the first error of a pass,
  // or a failing entry, every later word is taken and dropped.
  wire drop_state = halt || err_seen || (in_merge && tok_fail) || !(in_check || in_merge);
  wire use_word = rsp_fire && !drop_state && !pk_rsp_err;
  wire info_in_ready;
  wire push_room;
  wire pay_word = hdr_word ? (FIRST_PAY != 0) : ((rsp_off > HDR_LAST_OFF) && (tail_left > 17'd4));
  wire merge_wait = in_merge && !drop_state &&
      ((pay_word && !push_room) || (hdr_word && !info_in_ready));

  assign pk_rsp_ready = !merge_wait;

  // HEADER, CRC AND CHECK PASS VERDICT
  wire             hdr_pending;
  wire [      7:0] hdr_check;
  wire             hdr_raw;
  wire [     15:0] hdr_scale;
  wire [      9:0] hdr_entries;
  wire [     10:0] hdr_length;
  wire [PTR_W-1:0] hdr_start;
  wire [PTR_W-1:0] push_ptr;
  wire             verdict_pending;
  wire [     20:0] verdict_packet;
  wire [      7:0] verdict_reason;

  ldm_dnl_header #(
      .ELEM_FMT (ELEM_FMT),
      .BUS_BYTES(BUS_BYTES),
      .PTR_W    (PTR_W)
  ) u_header (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_table      (cfg_table),
      .cfg_round      (cfg_round),
      .cfg_first      (cfg_first),
      .cfg_stride     (cfg_stride),
      .word_use       (use_word),
      .word_check     (in_check),
      .word_off       (rsp_off),
      .word_data      (pk_rsp_data),
      .word_slot_end  (slot_end),
      .word_packet    (rsp_packet),
      .tail_left      (tail_left),
      .push_ptr       (push_ptr),
      .hdr_pending    (hdr_pending),
      .hdr_check      (hdr_check),
      .hdr_raw        (hdr_raw),
      .hdr_scale      (hdr_scale),
      .hdr_entries    (hdr_entries),
      .hdr_length     (hdr_length),
      .hdr_start      (hdr_start),
      .verdict_pending(verdict_pending),
      .verdict_packet (verdict_packet),
      .verdict_reason (verdict_reason)
  );

  // A bus error fails the check pass at once, because no later field of its
  // packet can come first.
  wire verdict_bad = verdict_pending && (verdict_reason != 8'd0) && !err_seen;
  wire check_done = verdict_pending && (verdict_reason == 8'd0) && !err_seen &&
      (rsp_packet == cfg_packets);

  // PASSES
  // With P zero the check pass ends at once and the merge pass has no packet.
  reg check_begin;
  wire merge_go = in_check && !halt && (check_done || (check_begin && (cfg_packets == 21'd0)));
  assign pass_start = check_begin || merge_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      check_begin <= 1'b0;
      ent_start   <= 1'b0;
    end else if (go) begin
      state       <= ST_CHECK;
      check_begin <= 1'b1;
      ent_start   <= 1'b0;
    end else begin
      ent_start   <= merge_go;
      check_begin <= 1'b0;
      if (merge_go) state <= ST_MERGE;
      else if (dnl_done) state <= ST_IDLE;
    end
  end

  // PACKET INFO TO THE DECODER
  wire info_push = hdr_pending && in_merge && !drop_state;
  wire info_valid;
  wire info_pop;
  wire [INFO_W-1:0] info_data;

  ldm_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (info_push),
      .in_ready (info_in_ready),
      .in_data  ({hdr_check, hdr_raw, hdr_scale, hdr_entries, hdr_length, hdr_start}),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data (info_data)
  );

  // DECODER
  wire        dec_clear = merge_go || go;
  wire        dec_halt = halt || tok_fail;
  wire        dec_push = use_word && in_merge && pay_word;
  wire        tok_valid;
  wire [ 7:0] tok_reason;
  wire        tok_tail_bad;
  wire        tok_last;
  wire [20:0] tok_packet;
  wire [21:0] tok_index;
  wire [15:0] tok_value;
  wire        tok_raw;
  wire [15:0] tok_scale;
  wire [ 1:0] dec_occupancy;
  wire        dec_idle;
  wire [ 2:0] deq_occupancy;
  reg  [ 3:0] ent_occupancy;
  wire [ 3:0] in_flight = {2'd0, dec_occupancy} + {1'b0, deq_occupancy} + ent_occupancy;

  ldm_dnl_decode #(
      .BUS_BYTES(BUS_BYTES),
      .WINDOW   (WINDOW)
  ) u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (dec_clear),
      .halt        (dec_halt),
      .push        (dec_push),
      .push_data   (pk_rsp_data),
      .push_room   (push_room),
      .push_ptr    (push_ptr),
      .info_valid  (info_valid),
      .info_pop    (info_pop),
      .info_reason (info_data[INFO_W-1-:8]),
      .info_raw    (info_data[INFO_W-9]),
      .info_scale  (info_data[INFO_W-10-:16]),
      .info_entries(info_data[PTR_W+11+:10]),
      .info_length (info_data[PTR_W+:11]),
      .info_start  (info_data[PTR_W-1:0]),
      .issue_ok    (in_flight < ENT_FULL),
      .tok_valid   (tok_valid),
      .tok_reason  (tok_reason),
      .tok_tail_bad(tok_tail_bad),
      .tok_last    (tok_last),
      .tok_packet  (tok_packet),
      .tok_index   (tok_index),
      .tok_value   (tok_value),
      .tok_raw     (tok_raw),
      .tok_scale   (tok_scale),
      .occupancy   (dec_occupancy),
      .idle        (dec_idle)
  );

  // ENTRY CHECK
  // The header reasons and the shape of the entry come first, then ORDER,
  // then RANGE, and last a payload that does not end with the last entry.
  wire [ 7:0] tok_final = (tok_reason != 8'd0) ? tok_reason :
      (tok_index >= {1'b0, cfg_count}) ? LDM_BP_RANGE :
      tok_tail_bad ? LDM_BP_PAYLOAD : 8'd0;
  wire tok_drop = halt || tok_fail || (err_seen && (tok_packet >= err_packet));
  wire tok_pass = tok_valid && !tok_drop && (tok_final == 8'd0);
  wire tok_bad = tok_valid && !tok_drop && (tok_final != 8'd0);
  reg [20:0] packets_done;  // packets whose every entry passed
  reg [20:0] entries_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_done <= 21'd0;
      entries_done <= 21'd0;
    end else if (dec_clear) begin
      packets_done <= 21'd0;
      entries_done <= 21'd0;
    end else if (tok_pass) begin
      entries_done <= entries_done + 21'd1;
      if (tok_last) packets_done <= tok_packet + 21'd1;
    end
  end

  // DEQUANTIZER
  wire        deq_valid;
  wire [20:0] deq_index;
  wire [31:0] deq_value;

  ldm_dnl_dequant #(
      .ELEM_FMT(ELEM_FMT)
  ) u_dequant (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (halt),
      .in_valid (tok_pass),
      .in_index (tok_index[20:0]),
      .in_value (tok_value),
      .in_raw   (tok_raw),
      .in_scale (tok_scale),
      .out_valid(deq_valid),
      .out_index(deq_index),
      .out_value(deq_value),
      .occupancy(deq_occupancy)
  );

  // ENTRY QUEUE
  // The end marker follows the last entry once every slot has arrived
  // without error. An abort or stop withdraws the head at once, and the
  // queue is emptied without a handshake.
  reg end_sent;
  // The in-flight count keeps room in the queue, and the bound checker reads its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ent_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ent_out_valid;
  wire [ENT_W-1:0] ent_out_data;
  wire ent_flush = stopping || stopped || aborted;
  wire entry_push = deq_valid && !halt;
  wire           end_push = in_merge && !end_sent && !halt && !err_seen && !tok_fail &&
      (packets_done == cfg_packets) && (rsp_packet == cfg_packets) && dec_idle &&
      (deq_occupancy == 3'd0) && (in_flight < ENT_FULL);
  wire ent_push = entry_push || end_push;
  wire ent_pop = ent_out_valid && (ent_ready || ent_flush);
  wire end_taken = ent_valid && ent_ready && ent_end;

  ldm_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(ENT_DEPTH)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ent_push),
      .in_ready (ent_in_ready),
      .in_data  (end_push ? {1'b1, 21'd0, 32'd0} : {1'b0, deq_index, deq_value}),
      .out_valid(ent_out_valid),
      .out_ready(ent_pop),
      .out_data (ent_out_data)
  );

  // The offer is withdrawn the cycle after a stop or an abort, from the
  // registered flags, and the merge datapath stops on the same inputs.
  assign ent_valid = ent_out_valid && !(stopped || aborted);
  assign ent_end   = ent_out_data[ENT_W-1];
  assign ent_index = ent_out_data[32+:21];
  assign ent_value = ent_out_data[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_occupancy <= 4'd0;
      end_sent      <= 1'b0;
    end else begin
      ent_occupancy <= ent_occupancy + {3'd0, ent_push} - {3'd0, ent_pop};
      if (go) end_sent <= 1'b0;
      else if (end_push) end_sent <= 1'b1;
    end
  end

  // FAILURE ORDER
  // Check pass: a header or CRC verdict, or a bus error, is final at once.
  // Merge pass: packets fail in packet order. A failing entry of packet q
  // waits for the last word of slot q, and a bus error of slot e waits
  // until every packet before e has passed.
  wire err_now = rsp_fire && pk_rsp_err && (in_check || in_merge) && !err_seen && !fail_q &&
      !aborted;
  wire tok_fail_now = tok_bad && !aborted;
  wire err_first = err_seen && (!tok_fail || (err_packet <= tok_fail_packet));
  wire err_final = err_seen && !fail_q && (in_check ||
      (packets_done >= err_packet) || (tok_fail && (tok_fail_packet >= err_packet)));
  wire tok_final_now = tok_fail && !fail_q && !err_first && (rsp_packet > tok_fail_packet);
  wire verdict_final = verdict_bad && !fail_q && !aborted;
  wire failing = fail_q || err_seen || tok_fail || err_now || tok_fail_now || verdict_bad;
  wire abort_now = active && job_abort && !failing && !end_taken && !dnl_done;

  reg [7:0] fail_code;
  reg [20:0] fail_item;
  reg [31:0] fail_addr;
  reg [7:0] fail_reason;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q          <= 1'b0;
      aborted         <= 1'b0;
      stopped         <= 1'b0;
      err_seen        <= 1'b0;
      err_packet      <= 21'd0;
      err_addr        <= 32'd0;
      tok_fail        <= 1'b0;
      tok_fail_packet <= 21'd0;
      tok_fail_reason <= 8'd0;
      fail_code       <= LDM_ST_OK;
      fail_item       <= 21'd0;
      fail_addr       <= 32'd0;
      fail_reason     <= 8'd0;
    end else if (go || merge_go) begin
      fail_q   <= 1'b0;
      err_seen <= 1'b0;
      tok_fail <= 1'b0;
      if (go) aborted <= 1'b0;
      if (go) stopped <= 1'b0;
    end else begin
      if (stopping) stopped <= 1'b1;
      if (abort_now) aborted <= 1'b1;
      if (err_now) begin
        err_seen   <= 1'b1;
        err_packet <= rsp_packet;
        err_addr   <= rsp_req;
      end
      if (tok_fail_now) begin
        tok_fail        <= 1'b1;
        tok_fail_packet <= tok_packet;
        tok_fail_reason <= tok_final;
      end
      if (verdict_final) begin
        fail_q      <= 1'b1;
        fail_code   <= LDM_ST_BAD_PACKET;
        fail_item   <= verdict_packet;
        fail_addr   <= 32'd0;
        fail_reason <= verdict_reason;
      end else if (err_final) begin
        fail_q      <= 1'b1;
        fail_code   <= LDM_ST_READ_ERROR;
        fail_item   <= err_packet;
        fail_addr   <= err_addr;
        fail_reason <= 8'd0;
      end else if (tok_final_now) begin
        fail_q      <= 1'b1;
        fail_code   <= LDM_ST_BAD_PACKET;
        fail_item   <= tok_fail_packet;
        fail_addr   <= 32'd0;
        fail_reason <= tok_fail_reason;
      end
    end
  end

  // JOB END
  // A stop can leave a failure unresolved, and the report then takes the
  // lower packet, with the bus error first on a tie. An abort can end the
  // job in the cycle it arrives, before aborted is set, so the report also
  // looks at the input.
  wire drained = !pk_req_valid && (reads_open == 16'd0) && dec_idle &&
      (deq_occupancy == 3'd0) && !ent_out_valid && (ent_occupancy == 4'd0) && !info_valid &&
      !hdr_pending && !verdict_pending;
  wire stop_end = active && !go && halt && drained && !dnl_done;
  wire open_fail = err_seen || tok_fail;

  assign dnl_busy = active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      dnl_done   <= 1'b0;
      dnl_fail   <= 1'b0;
      dnl_code   <= LDM_ST_OK;
      dnl_item   <= 24'd0;
      dnl_addr   <= 32'd0;
      dnl_client <= 4'd0;
      dnl_reason <= 8'd0;
      dnl_count  <= 21'd0;
    end else if (go) begin
      active   <= 1'b1;
      dnl_done <= 1'b0;
    end else begin
      dnl_done <= 1'b0;
      if (active && end_taken) begin
        active     <= 1'b0;
        dnl_done   <= 1'b1;
        dnl_fail   <= 1'b0;
        dnl_code   <= LDM_ST_OK;
        dnl_item   <= 24'd0;
        dnl_addr   <= 32'd0;
        dnl_client <= 4'd0;
        dnl_reason <= 8'd0;
        dnl_count  <= entries_done;
      end else if (stop_end) begin
        active     <= 1'b0;
        dnl_done   <= 1'b1;
        dnl_fail   <= fail_q || open_fail || aborted || abort_now;
        dnl_count  <= 21'd0;
        dnl_code   <= LDM_ST_OK;
        dnl_item   <= 24'd0;
        dnl_addr   <= 32'd0;
        dnl_client <= 4'd0;
        dnl_reason <= 8'd0;
        if (fail_q) begin
          dnl_code   <= fail_code;
          dnl_item   <= {3'd0, fail_item};
          dnl_addr   <= fail_addr;
          dnl_client <= (fail_code == LDM_ST_READ_ERROR) ? LDM_RC_DNL[3:0] : 4'd0;
          dnl_reason <= fail_reason;
        end else if (open_fail && err_first) begin
          dnl_code   <= LDM_ST_READ_ERROR;
          dnl_item   <= {3'd0, err_packet};
          dnl_addr   <= err_addr;
          dnl_client <= LDM_RC_DNL[3:0];
        end else if (open_fail) begin
          dnl_code   <= LDM_ST_BAD_PACKET;
          dnl_item   <= {3'd0, tok_fail_packet};
          dnl_reason <= tok_fail_reason;
        end else if (aborted || abort_now) begin
          dnl_code <= LDM_ST_ABORTED;
        end
      end
    end
  end

endmodule
