// Packet serializer: slot grant, header, buffer read-out, quantization and LEB128 groups.
module ldm_pkt_ser #(
    parameter integer ELEM_FMT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire flush,  // drop every packet not yet started and the groups in flight
    input wire halt,   // start no packet

    // JOB
    input wire        cfg_raw,
    input wire [ 2:0] cfg_table,
    input wire [31:0] cfg_round,
    input wire [22:0] cfg_region,

    // CLOSED BUFFERS
    input  wire [   1:0] buf_closed,
    input  wire [  19:0] meta_entries,  // per buffer, 10 bits
    input  wire [  21:0] meta_length,   // per buffer, 11 bits
    input  wire [  63:0] meta_kmax,     // per buffer, 32 bits
    input  wire [  41:0] meta_first,    // per buffer, 21 bits
    output reg  [   1:0] buf_release,

    // SLOT GRANT
    input  wire        upq_grant_valid,
    output reg         pkt_grant_ready,
    input  wire [31:0] upq_grant_addr,

    // PACKET START, TO THE FRAMER
    input  wire        info_room,
    output reg         info_push,
    output reg  [31:0] info_addr,
    output reg  [23:0] info_item,

    // BUFFER READ
    output wire        rd_en,
    output wire [ 9:0] rd_addr,
    input  wire [53:0] rd_data,

    // GROUP STREAM
    output wire        grp_valid,
    input  wire        grp_ready,
    output wire        grp_header,
    output wire        grp_last,
    output wire [39:0] grp_bytes,
    output wire [ 2:0] grp_count,
    output wire [31:0] grp_resid,
    output wire [20:0] grp_index,
    output wire        grp_run_end,

    output wire ser_quiet,  // no slot in flight and no packet open
    output wire ser_idle
);

  `include "ldm_defs.vh"

  localparam integer GRP_W = 1 + 1 + 40 + 3 + 32 + 21 + 1;
  localparam integer GRP_DEPTH = 8;
  localparam integer CLOG_GRP = $clog2(GRP_DEPTH);
  localparam integer HDR_SLOTS = 4;  // 20 header bytes in groups of five
  localparam [7:0] MAGIC = 8'h4C;
  localparam [7:0] VERSION = 8'h01;
  localparam integer EXP_W = (ELEM_FMT == LDM_FMT_INT16) ? 4 : 6;  // scale exponent
  localparam integer QLAT = (ELEM_FMT == LDM_FMT_INT16) ? 3 : 4;  // quantizer stages
  localparam integer CTL_W = 3 + 40 + EXP_W;

  // STATES
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_GRANT = 2'd1;
  localparam [1:0] S_SLOTS = 2'd2;

  reg [1:0] state;
  reg cur_buf;
  reg [10:0] slot;  // header slots, then entries
  reg [10:0] slot_end;
  reg [EXP_W-1:0] pkt_exp;
  reg [15:0] pkt_scale;
  reg [15:0] seq;
  reg [159:0] header;

  // SCALE
  wire [31:0] kmax_cur = meta_kmax[cur_buf*32+:32];
  wire [EXP_W-1:0] scale_exp;
  wire [15:0] scale_bits;

  // SLOT PIPELINE
  // Slots are read in p1, leave the buffer in p2 and then travel beside the
  // quantizer, whose last stage feeds the group queue.
  reg valid_p1;
  reg valid_p2;
  reg [QLAT-1:0] valid_q;
  reg [CTL_W-1:0] ctl_p1;  // header, first, last, 40 header bytes, exponent
  reg [CTL_W-1:0] ctl_p2;
  reg [2:0] ctl_q[0:QLAT-1];  // header, last, run end
  reg [39:0] hdr_q[0:QLAT-1];
  reg [20:0] delta_q[0:QLAT-1];
  reg [20:0] index_q[0:QLAT-1];
  reg [20:0] prev_index;
  integer stage;

  wire [CLOG_GRP:0] grp_count_q;
  wire grp_empty;
  // The room checks use the counts, so the full flag stays unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire grp_full;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [3:0] in_flight;

  always @(*) begin
    in_flight = {3'd0, valid_p1} + {3'd0, valid_p2};
    for (stage = 0; stage < QLAT; stage = stage + 1) begin
      in_flight = in_flight + {3'd0, valid_q[stage]};
    end
  end

  wire credit = ({1'b0, grp_count_q} + {1'b0, in_flight}) < GRP_DEPTH[4:0];
  wire issue = (state == S_SLOTS) && !halt && credit;
  wire issue_entry = issue && (slot >= HDR_SLOTS[10:0]);
  wire issue_last = issue && (slot == slot_end);
  wire grant_fire = upq_grant_valid && pkt_grant_ready;
  wire [8:0] entry_slot = slot[8:0] - HDR_SLOTS[8:0];

  // PACKET SEQUENCE
  reg [1:0] state_n;

  always @(*) begin
    state_n = state;
    case (state)
      S_IDLE:  if (!halt && buf_closed[cur_buf] && info_room) state_n = S_GRANT;
      S_GRANT: begin
        if (halt) state_n = S_IDLE;
        else if (grant_fire) state_n = S_SLOTS;
      end
      default: if (halt || issue_last) state_n = S_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= S_IDLE;
      cur_buf         <= 1'b0;
      slot            <= 11'd0;
      slot_end        <= 11'd0;
      pkt_exp         <= {EXP_W{1'b0}};
      pkt_scale       <= 16'd0;
      seq             <= 16'd0;
      header          <= 160'd0;
      pkt_grant_ready <= 1'b0;
      buf_release     <= 2'b00;
      info_push       <= 1'b0;
      info_addr       <= 32'd0;
      info_item       <= 24'd0;
    end else if (flush) begin
      state           <= S_IDLE;
      cur_buf         <= 1'b0;
      seq             <= 16'd0;
      pkt_grant_ready <= 1'b0;
      buf_release     <= 2'b00;
      info_push       <= 1'b0;
    end else begin
      state           <= state_n;
      pkt_grant_ready <= (state_n == S_GRANT);
      buf_release     <= 2'b00;
      info_push       <= 1'b0;
      if (state == S_IDLE && state_n == S_GRANT) begin
        pkt_exp   <= scale_exp;
        pkt_scale <= cfg_raw ? 16'd0 : scale_bits;
      end
      if (grant_fire && !halt) begin
        info_push <= 1'b1;
        info_addr <= upq_grant_addr;
        info_item <= {3'd0, meta_first[cur_buf*21+:21]};
        slot <= 11'd0;
        slot_end <= {1'b0, meta_entries[cur_buf*10+:10]} + HDR_SLOTS[10:0] - 11'd1;
        header <= {
          pkt_scale,
          5'd0,
          meta_length[cur_buf*11+:11],
          6'd0,
          meta_entries[cur_buf*10+:10],
          seq,
          9'd0,
          cfg_region,
          cfg_round,
          6'd0,
          (ELEM_FMT == LDM_FMT_BF16) ? 1'b1 : 1'b0,
          cfg_raw,
          5'd0,
          cfg_table,
          VERSION,
          MAGIC
        };
        seq <= seq + 16'd1;
      end
      if (issue) slot <= slot + 11'd1;
      if (issue_last) begin
        buf_release[cur_buf] <= 1'b1;
        cur_buf <= !cur_buf;
      end
    end
  end

  // BUFFER READ
  assign rd_en   = issue_entry;
  assign rd_addr = {cur_buf, entry_slot};

  // PIPELINE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_q  <= {QLAT{1'b0}};
    end else if (flush) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_q  <= {QLAT{1'b0}};
    end else begin
      valid_p1 <= issue;
      valid_p2 <= valid_p1;
      valid_q  <= {valid_q[QLAT-2:0], valid_p2};
    end
  end

  // SLOT RECORDS
  wire        hdr_p2 = ctl_p2[CTL_W-1];
  wire        first_p2 = ctl_p2[CTL_W-2];
  wire        last_p2 = ctl_p2[CTL_W-3];
  wire [20:0] index_p2 = rd_data[52:32];
  wire [31:0] acc_p2 = rd_data[31:0];
  wire        run_end_p2 = rd_data[53];
  wire [20:0] base_p2 = first_p2 ? 21'd0 : prev_index;

  always @(posedge clk) begin
    if (issue) begin
      ctl_p1 <= {
        !issue_entry, slot == HDR_SLOTS[10:0], issue_last, header[slot[1:0]*40+:40], pkt_exp
      };
    end
    if (valid_p1) ctl_p2 <= ctl_p1;
    if (valid_p2) begin
      ctl_q[0]   <= {hdr_p2, last_p2, run_end_p2};
      hdr_q[0]   <= ctl_p2[EXP_W+:40];
      delta_q[0] <= index_p2 - base_p2;
      index_q[0] <= index_p2;
      if (!hdr_p2) prev_index <= index_p2;
    end
    for (stage = 1; stage < QLAT; stage = stage + 1) begin
      if (valid_q[stage-1]) begin
        ctl_q[stage]   <= ctl_q[stage-1];
        hdr_q[stage]   <= hdr_q[stage-1];
        delta_q[stage] <= delta_q[stage-1];
        index_q[stage] <= index_q[stage-1];
      end
    end
  end

  wire        valid_out = valid_q[QLAT-1];
  wire [ 2:0] ctl_out = ctl_q[QLAT-1];
  wire [39:0] hdr_out = hdr_q[QLAT-1];
  wire [20:0] delta_out = delta_q[QLAT-1];
  wire [20:0] index_out = index_q[QLAT-1];

  // QUANTIZATION
  wire [15:0] value_out;
  wire [31:0] resid_out;

  generate
    if (ELEM_FMT == LDM_FMT_INT16) begin : g_int16
      ldm_pkt_quant_i16 u_quant (
          .clk       (clk),
          .rst_n     (rst_n),
          .kmax      (kmax_cur),
          .scale_exp (scale_exp),
          .scale_bits(scale_bits),
          .in_valid  (valid_p2 && !hdr_p2),
          .in_acc    (acc_p2),
          .in_exp    (ctl_p2[EXP_W-1:0]),
          .in_raw    (cfg_raw),
          .out_value (value_out),
          .out_resid (resid_out)
      );
    end else begin : g_bf16
      ldm_pkt_quant_bf16 u_quant (
          .clk       (clk),
          .rst_n     (rst_n),
          .kmax      (kmax_cur),
          .scale_exp (scale_exp),
          .scale_bits(scale_bits),
          .in_valid  (valid_p2 && !hdr_p2),
          .in_acc    (acc_p2),
          .in_exp    (ctl_p2[EXP_W-1:0]),
          .in_raw    (cfg_raw),
          .out_value (value_out),
          .out_resid (resid_out)
      );
    end
  endgenerate

  // LEB128 AND VALUE BYTES
  reg [39:0] entry_bytes;
  reg [ 2:0] entry_count;
  reg [23:0] leb;
  reg [ 1:0] leb_len;

  always @(*) begin
    leb = {
      1'b0,
      delta_out[20:14],
      delta_out[20:14] != 7'd0,
      delta_out[13:7],
      delta_out[20:7] != 14'd0,
      delta_out[6:0]
    };
    if (delta_out[20:14] != 7'd0) leb_len = 2'd3;
    else if (delta_out[13:7] != 7'd0) leb_len = 2'd2;
    else leb_len = 2'd1;
    entry_bytes = 40'd0;
    case (leb_len)
      2'd1: begin
        entry_bytes[7:0] = leb[7:0];
        if (cfg_raw) entry_bytes[23:8] = value_out;
        else entry_bytes[15:8] = value_out[7:0];
      end
      2'd2: begin
        entry_bytes[15:0] = leb[15:0];
        if (cfg_raw) entry_bytes[31:16] = value_out;
        else entry_bytes[23:16] = value_out[7:0];
      end
      default: begin
        entry_bytes[23:0] = leb;
        if (cfg_raw) entry_bytes[39:24] = value_out;
        else entry_bytes[31:24] = value_out[7:0];
      end
    endcase
    entry_count = {1'b0, leb_len} + (cfg_raw ? 3'd2 : 3'd1);
  end

  // GROUP QUEUE
  wire hdr_flag = ctl_out[2];
  wire [GRP_W-1:0] grp_in = {
    hdr_flag,
    ctl_out[1],
    hdr_flag ? hdr_out : entry_bytes,
    hdr_flag ? 3'd5 : entry_count,
    resid_out,
    index_out,
    ctl_out[0]
  };
  wire [GRP_W-1:0] grp_head;
  wire grp_pop = grp_valid && grp_ready;

  ldm_idx_fifo #(
      .WIDTH(GRP_W),
      .DEPTH(GRP_DEPTH)
  ) u_groups (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_count(valid_out),
      .push_data (grp_in),
      .pop       (grp_pop),
      .head      (grp_head),
      .count     (grp_count_q),
      .empty     (grp_empty),
      .full      (grp_full)
  );

  assign grp_valid   = !grp_empty;
  assign grp_header  = grp_head[GRP_W-1];
  assign grp_last    = grp_head[GRP_W-2];
  assign grp_bytes   = grp_head[GRP_W-3-:40];
  assign grp_count   = grp_head[GRP_W-43-:3];
  assign grp_resid   = grp_head[GRP_W-46-:32];
  assign grp_index   = grp_head[21:1];
  assign grp_run_end = grp_head[0];

  assign ser_quiet = (in_flight == 4'd0) && (state != S_SLOTS);
  assign ser_idle  = ser_quiet && grp_empty && (state == S_IDLE) && !info_push;

endmodule
