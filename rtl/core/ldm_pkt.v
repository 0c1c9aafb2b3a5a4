// Quantizer and packetizer: packet buffers, packet close, serializer and writes.
module ldm_pkt #(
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

    // SELECTED-ELEMENT STREAM
    input  wire        se_valid,
    output reg         se_ready,
    input  wire [20:0] se_index,
    input  wire [31:0] se_acc,
    input  wire        se_end,

    // WRITE CLIENT, PACKETS AND RESIDUAL CORRECTIONS
    output wire             pkt_req_valid,
    input  wire             pkt_req_ready,
    output wire [     31:0] pkt_req_addr,
    output wire [      8:0] pkt_req_bytes,
    output wire [     23:0] pkt_req_item,
    output wire             pkt_req_more,
    output wire             pkt_req_barrier,
    output wire             pkt_req_word_item,
    output wire             pkt_dat_valid,
    input  wire             pkt_dat_ready,
    output wire [BUS_W-1:0] pkt_dat_data,
    output wire             pkt_dat_last,
    input  wire             pkt_ack_valid,
    input  wire             pkt_ack_err,

    // UPLOAD QUEUE
    input  wire        upq_grant_valid,
    output wire        pkt_grant_ready,
    input  wire [31:0] upq_grant_addr,
    output reg         pkt_commit_valid,
    input  wire        upq_commit_ready,
    output reg         pkt_commit_end,
    input  wire        upq_full,

    // REPORT
    output reg  pkt_done,
    output wire pkt_busy,
    output wire pkt_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  localparam integer ENTRY_W = 1 + 21 + 32;  // run end, region index, acc
  localparam integer RUN_MAX = 16;  // corrections in one write request
  localparam integer CHUNK = 64;  // packet bytes in one write request

  // JOB
  reg         active;
  reg         halt;
  reg         end_in;  // se_end has entered the input queue
  reg         end_seen;  // se_end has been taken
  reg         cfg_raw;
  reg  [10:0] cfg_payload;
  reg  [31:0] cfg_res_out;
  reg  [31:0] cfg_round;
  reg  [22:0] cfg_region;
  reg  [ 2:0] cfg_table;

  wire        go = job_go && (job_op == LDM_OP_SELECT_PACK);
  wire [31:0] desc_ctrl = job_desc[LDM_JD_CTRL*32+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_raw     <= 1'b0;
      cfg_payload <= 11'd0;
      cfg_res_out <= 32'd0;
      cfg_round   <= 32'd0;
      cfg_region  <= 23'd0;
      cfg_table   <= 3'd0;
    end else if (go) begin
      cfg_raw     <= desc_ctrl[LDM_CTRL_FMT];
      cfg_payload <= job_desc[LDM_JD_SP_PAYLOAD*32+:11];
      cfg_res_out <= job_desc[LDM_JD_SP_RES_OUT*32+:32];
      cfg_round   <= job_desc[LDM_JD_SP_ROUND*32+:32];
      cfg_region  <= job_desc[LDM_JD_SP_FIRST*32+:23];
      cfg_table   <= desc_ctrl[LDM_CTRL_TABLE_LSB+:LDM_CTRL_TABLE_W];
    end
  end

  // ENTRY COST
  function [2:0] leb_bytes;
    input [20:0] value;
    begin
      if (value >= 21'd16384) leb_bytes = 3'd3;
      else if (value >= 21'd128) leb_bytes = 3'd2;
      else leb_bytes = 3'd1;
    end
  endfunction

  // The key orders magnitudes: saturated |acc| for int32, the sign-cleared bits for binary32.
  function [31:0] key_of;
    input [31:0] acc;
    begin
      if (ELEM_FMT == LDM_FMT_BF16) key_of = {1'b0, acc[30:0]};
      else if (acc == 32'h8000_0000) key_of = 32'h7FFF_FFFF;
      else if (acc[31]) key_of = -acc;
      else key_of = acc;
    end
  endfunction

  // INPUT QUEUE
  // Each entry's cost, key and run step are computed as it enters, against
  // the entry pushed before it, to keep them off the packet-fill path. Until
  // the end entry every pushed entry is taken in order, so that entry is also
  // the one held when the cost is used.
  localparam integer QUEUE_W = ENTRY_W + 3 + 3 + 1 + 32;
  reg  [QUEUE_W-1:0] in_mem                                                         [0:1];
  reg                in_wr;
  reg                in_rd;
  reg  [        1:0] in_count;
  reg  [       20:0] push_prev;  // index of the entry pushed last
  wire               in_push = se_valid && se_ready;
  wire               in_pop;
  wire [        1:0] in_count_n = in_count + {1'b0, in_push} - {1'b0, in_pop};
  wire               head_valid = (in_count != 2'd0);
  wire [QUEUE_W-1:0] head = in_mem[in_rd];
  wire               head_end = head[QUEUE_W-1];
  wire [       20:0] head_index = head[QUEUE_W-2-:21];
  wire [       31:0] head_acc = head[QUEUE_W-23-:32];
  wire [        2:0] head_cost_index = head[38:36];
  wire [        2:0] head_cost_step = head[35:33];
  wire               head_step = head[32];
  wire [       31:0] head_key = head[31:0];

  wire [        2:0] value_bytes = cfg_raw ? 3'd2 : 3'd1;
  wire [        2:0] push_cost_index = leb_bytes(se_index) + value_bytes;
  wire [        2:0] push_cost_step = leb_bytes(se_index - push_prev) + value_bytes;
  wire               push_step = (se_index == push_prev + 21'd1);

  always @(posedge clk) begin
    if (in_push) begin
      in_mem[in_wr] <= {
        se_end, se_index, se_acc, push_cost_index, push_cost_step, push_step, key_of(se_acc)
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr     <= 1'b0;
      in_rd     <= 1'b0;
      in_count  <= 2'd0;
      push_prev <= 21'd0;
    end else if (go) begin
      in_wr     <= 1'b0;
      in_rd     <= 1'b0;
      in_count  <= 2'd0;
      push_prev <= 21'd0;
    end else begin
      if (in_push) in_wr <= !in_wr;
      if (in_pop) in_rd <= !in_rd;
      if (in_push && !se_end) push_prev <= se_index;
      in_count <= in_count_n;
    end
  end

  // FILL
  reg  [ 1:0] buf_closed;
  wire [ 1:0] buf_release;
  reg         fill_buf;
  reg  [ 9:0] fill_count;  // entries of the filling packet, the newest one held
  reg  [10:0] fill_bytes;
  reg  [31:0] fill_kmax;
  reg  [20:0] fill_first;
  reg  [ 4:0] run_len;
  reg  [20:0] held_index;
  reg  [31:0] held_acc;
  reg  [19:0] meta_entries;
  reg  [21:0] meta_length;
  reg  [63:0] meta_kmax;
  reg  [41:0] meta_first;
  wire        flush;

  wire        filling = (fill_count != 10'd0);
  wire [ 2:0] cost_delta = filling ? head_cost_step : head_cost_index;
  wire [ 2:0] cost_index = head_cost_index;
  wire [11:0] bytes_after = {1'b0, fill_bytes} + {9'd0, cost_delta};
  wire        fits = !filling || (bytes_after <= {1'b0, cfg_payload});
  wire        other_free = !buf_closed[!fill_buf];
  wire        take_entry = head_valid && !head_end && !halt && (fits || other_free);
  wire        take_end = head_valid && head_end && !halt;
  wire        discard = head_valid && halt;
  wire        close = (take_entry && !fits) || (take_end && filling);
  wire        run_continues = head_step && (run_len < RUN_MAX[4:0]);

  assign in_pop = take_entry || take_end || discard;

  // BUFFER WRITE
  // The newest entry is held back until the next one shows whether it ends a run.
  wire               buf_wr_en = filling && (take_entry || take_end);
  wire [        9:0] buf_wr_addr = {fill_buf, fill_count[8:0] - 9'd1};
  wire [ENTRY_W-1:0] buf_wr_data = {close || !run_continues, held_index, held_acc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_closed   <= 2'b00;
      fill_buf     <= 1'b0;
      fill_count   <= 10'd0;
      fill_bytes   <= 11'd0;
      fill_kmax    <= 32'd0;
      fill_first   <= 21'd0;
      run_len      <= 5'd0;
      held_index   <= 21'd0;
      held_acc     <= 32'd0;
      meta_entries <= 20'd0;
      meta_length  <= 22'd0;
      meta_kmax    <= 64'd0;
      meta_first   <= 42'd0;
    end else if (go || flush) begin
      buf_closed <= 2'b00;
      fill_buf   <= 1'b0;
      fill_count <= 10'd0;
      fill_bytes <= 11'd0;
      fill_kmax  <= 32'd0;
      run_len    <= 5'd0;
    end else begin
      buf_closed <= buf_closed & ~buf_release;
      if (close) begin
        buf_closed[fill_buf]          <= 1'b1;
        meta_entries[fill_buf*10+:10] <= fill_count;
        meta_length[fill_buf*11+:11]  <= fill_bytes;
        meta_kmax[fill_buf*32+:32]    <= fill_kmax;
        meta_first[fill_buf*21+:21]   <= fill_first;
        fill_buf                      <= !fill_buf;
      end
      if (take_entry) begin
        held_index <= head_index;
        held_acc   <= head_acc;
        if (!fits) begin
          fill_count <= 10'd1;
          fill_bytes <= {8'd0, cost_index};
          fill_kmax  <= head_key;
          fill_first <= head_index;
          run_len    <= 5'd1;
        end else begin
          fill_count <= fill_count + 10'd1;
          fill_bytes <= bytes_after[10:0];
          if (!filling || head_key > fill_kmax) fill_kmax <= head_key;
          if (!filling) fill_first <= head_index;
          run_len <= (filling && run_continues) ? run_len + 5'd1 : 5'd1;
        end
      end else if (take_end) begin
        fill_count <= 10'd0;
        fill_bytes <= 11'd0;
        fill_kmax  <= 32'd0;
        run_len    <= 5'd0;
      end
    end
  end

  // PACKET BUFFERS
  wire               rd_en;
  wire [        9:0] rd_addr;
  wire [ENTRY_W-1:0] rd_data;

  ldm_ram_2p #(
      .DEPTH(1024),
      .WIDTH(ENTRY_W)
  ) u_buffers (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .sel    (pkt_ram_sel)
  );

  // SERIALIZER
  wire        info_room;
  wire        info_push;
  wire [31:0] info_addr;
  wire [23:0] info_item;
  wire        grp_valid;
  wire        grp_ready;
  wire        grp_header;
  wire        grp_last;
  wire [39:0] grp_bytes;
  wire [ 2:0] grp_count;
  wire [31:0] grp_resid;
  wire [20:0] grp_index;
  wire        grp_run_end;
  wire        ser_quiet;
  wire        ser_idle;

  ldm_pkt_ser #(
      .ELEM_FMT(ELEM_FMT)
  ) u_ser (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (go || flush),
      .halt           (halt),
      .cfg_raw        (cfg_raw),
      .cfg_table      (cfg_table),
      .cfg_round      (cfg_round),
      .cfg_region     (cfg_region),
      .buf_closed     (buf_closed),
      .meta_entries   (meta_entries),
      .meta_length    (meta_length),
      .meta_kmax      (meta_kmax),
      .meta_first     (meta_first),
      .buf_release    (buf_release),
      .upq_grant_valid(upq_grant_valid),
      .pkt_grant_ready(pkt_grant_ready),
      .upq_grant_addr (upq_grant_addr),
      .info_room      (info_room),
      .info_push      (info_push),
      .info_addr      (info_addr),
      .info_item      (info_item),
      .rd_en          (rd_en),
      .rd_addr        (rd_addr),
      .rd_data        (rd_data),
      .grp_valid      (grp_valid),
      .grp_ready      (grp_ready),
      .grp_header     (grp_header),
      .grp_last       (grp_last),
      .grp_bytes      (grp_bytes),
      .grp_count      (grp_count),
      .grp_resid      (grp_resid),
      .grp_index      (grp_index),
      .grp_run_end    (grp_run_end),
      .ser_quiet      (ser_quiet),
      .ser_idle       (ser_idle)
  );

  // GROUP SPLIT
  // An entry group feeds the framer and the correction path in the same cycle.
  wire frame_in_ready;
  wire corr_ready;
  wire frame_in_valid = grp_valid && (grp_header || corr_ready);
  wire corr_valid = grp_valid && !grp_header && frame_in_ready;

  assign grp_ready = frame_in_ready && (grp_header || corr_ready);

  // FRAMER
  wire             word_room;
  wire             word_push;
  wire [BUS_W-1:0] word_data;
  wire             desc_room;
  wire             desc_push;
  wire [     31:0] desc_addr;
  wire [      8:0] desc_bytes;
  wire [     23:0] desc_item;
  wire             desc_last;
  wire             frame_idle;

  ldm_pkt_frame #(
      .BUS_BYTES(BUS_BYTES),
      .BUS_W    (BUS_W),
      .CHUNK    (CHUNK)
  ) u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (go || flush),
      .info_push (info_push),
      .info_addr (info_addr),
      .info_item (info_item),
      .info_room (info_room),
      .in_valid  (frame_in_valid),
      .in_ready  (frame_in_ready),
      .in_bytes  (grp_bytes),
      .in_count  (grp_count),
      .in_end    (grp_last),
      .word_room (word_room),
      .word_push (word_push),
      .word_data (word_data),
      .desc_room (desc_room),
      .desc_push (desc_push),
      .desc_addr (desc_addr),
      .desc_bytes(desc_bytes),
      .desc_item (desc_item),
      .desc_last (desc_last),
      .frame_idle(frame_idle)
  );

  // WRITES
  wire commit;
  wire fail_valid;
  wire out_streaming;
  wire out_idle;

  ldm_pkt_out #(
      .BUS_BYTES(BUS_BYTES),
      .BUS_W    (BUS_W),
      .CHUNK    (CHUNK)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (go),
      .flush          (flush),
      .halt           (halt),
      .cfg_res_out    (cfg_res_out),
      .word_push      (word_push),
      .word_data      (word_data),
      .word_room      (word_room),
      .desc_push      (desc_push),
      .desc_addr      (desc_addr),
      .desc_bytes     (desc_bytes),
      .desc_item      (desc_item),
      .desc_last      (desc_last),
      .desc_room      (desc_room),
      .corr_valid     (corr_valid),
      .corr_ready     (corr_ready),
      .corr_value     (grp_resid),
      .corr_index     (grp_index),
      .corr_run_end   (grp_run_end),
      .out_req_valid  (pkt_req_valid),
      .out_req_ready  (pkt_req_ready),
      .out_req_addr   (pkt_req_addr),
      .out_req_bytes  (pkt_req_bytes),
      .out_req_item   (pkt_req_item),
      .out_req_more   (pkt_req_more),
      .out_req_barrier(pkt_req_barrier),
      .out_req_word_item(pkt_req_word_item),
      .out_dat_valid  (pkt_dat_valid),
      .out_dat_ready  (pkt_dat_ready),
      .out_dat_data   (pkt_dat_data),
      .out_dat_last   (pkt_dat_last),
      .out_ack_valid  (pkt_ack_valid),
      .out_ack_err    (pkt_ack_err),
      .commit         (commit),
      .fail_valid     (fail_valid),
      .out_streaming  (out_streaming),
      .out_idle       (out_idle)
  );

  // STOP
  // After an abort or a stop, queued work is dropped once no write request
  // still owes data, and the stream is drained up to its end entry.
  assign flush = halt && ser_quiet && !out_streaming;

  // COMMITS TO THE UPLOAD QUEUE
  reg  [3:0] commit_owed;
  reg        end_sent;
  wire       commit_fire = pkt_commit_valid && upq_commit_ready;
  wire       commit_slot = !pkt_commit_valid || commit_fire;
  wire       fill_empty = !filling && (buf_closed == 2'b00) && !head_valid;
  wire       all_idle = end_seen && fill_empty && ser_idle && frame_idle && out_idle;
  wire       send_commit = commit_slot && (commit_owed != 4'd0);
  wire       send_end = commit_slot && (commit_owed == 4'd0) && !commit && all_idle && !end_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_owed      <= 4'd0;
      end_sent         <= 1'b0;
      pkt_commit_valid <= 1'b0;
      pkt_commit_end   <= 1'b0;
    end else if (go) begin
      commit_owed      <= 4'd0;
      end_sent         <= 1'b0;
      pkt_commit_valid <= 1'b0;
      pkt_commit_end   <= 1'b0;
    end else begin
      commit_owed <= commit_owed + {3'd0, commit} - {3'd0, send_commit};
      if (commit_fire) pkt_commit_valid <= 1'b0;
      if (send_commit || send_end) begin
        pkt_commit_valid <= 1'b1;
        pkt_commit_end   <= send_end;
      end
      if (send_end) end_sent <= 1'b1;
    end
  end

  // JOB STATE AND STREAM READY
  // A failed write of this unit halts it at once. Later packets could not be
  // published in order, and the ring would run out of room waiting for them.
  // The unit keeps no report of the failure, because the write engine's
  // capture of the failing burst is the one reported.
  wire halt_n = halt || job_abort || job_stop || fail_valid;
  wire end_in_n = end_in || (in_push && se_end);
  wire finish = commit_fire && pkt_commit_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      halt      <= 1'b0;
      end_in    <= 1'b0;
      end_seen  <= 1'b0;
      se_ready  <= 1'b0;
      pkt_done  <= 1'b0;
    end else if (go) begin
      active    <= 1'b1;
      halt      <= 1'b0;
      end_in    <= 1'b0;
      end_seen  <= 1'b0;
      se_ready  <= 1'b0;
      pkt_done  <= 1'b0;
    end else begin
      pkt_done <= finish;
      if (finish) active <= 1'b0;
      if (active) begin
        halt <= halt_n;
        end_in <= end_in_n;
        if ((take_end || discard) && head_end) end_seen <= 1'b1;
      end
      se_ready <= active && !finish && !end_in_n && (in_count_n != 2'd2) && (halt_n || !upq_full);
    end
  end

  // The done pulse needs one more clock edge to clear, so busy covers it.
  assign pkt_busy = active || pkt_done;

endmodule
