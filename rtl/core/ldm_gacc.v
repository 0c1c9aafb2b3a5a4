// Gradient accumulator: expansion into the slot buffer, slot interlock and read-outs.
module ldm_gacc #(
    parameter integer ELEM_FMT = 0,
    parameter integer LANES    = 2,
    parameter integer BUS_W    = 32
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
    input wire         job_failed, // the job has a failure recorded

    // GRADIENT READ CLIENT
    output wire             grad_req_valid,
    input  wire             grad_req_ready,
    output wire [     31:0] grad_req_addr,
    output wire [      8:0] grad_req_bytes,
    input  wire             grad_rsp_valid,
    output wire             grad_rsp_ready,
    input  wire [BUS_W-1:0] grad_rsp_data,
    input  wire             grad_rsp_last,
    input  wire             grad_rsp_err,

    // GRADIENT STREAM PORT (LB)
    output wire                gs_go,
    output wire                gs_stop,
    output wire [         7:0] gs_dim,
    output wire [        15:0] gs_start,
    output wire [        15:0] gs_bags,
    input  wire                gs_valid,
    output wire                gs_ready,
    input  wire [LANES*32-1:0] gs_data,
    input  wire                gs_last,
    input  wire [        15:0] gs_bag,
    input  wire                gs_err,
    input  wire [        15:0] gs_err_bag,
    input  wire                gs_busy,
    input  wire                gs_done,

    // GRADIENT REQUESTS
    input  wire        gq_valid,
    output wire        gq_ready,
    input  wire [15:0] gq_bag,

    // GRADIENT ARRIVALS
    output wire gr_valid,
    output wire gr_err,

    // SLOT OPERATIONS
    input  wire        so_valid,
    output wire        so_ready,
    input  wire        so_kind,
    input  wire [ 7:0] so_slot,
    input  wire [15:0] so_row,
    input  wire        so_first,
    input  wire        so_flush,
    input  wire [15:0] so_weight,
    input  wire [ 5:0] so_count,
    // Bags arrive in gradient order, so bag and position are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] so_bag,
    input  wire [ 4:0] so_pos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        so_last,
    input  wire        so_end,

    // READ-OUTS
    output wire                ro_valid,
    input  wire                ro_ready,
    output wire [        15:0] ro_row,
    output wire [         7:0] ro_slot,
    output wire [LANES*32-1:0] ro_data,
    output wire                ro_first,
    output wire                ro_last,
    output wire                ro_flush,
    output wire                ro_end,

    // REPORT
    output reg         gacc_done,
    output reg         gacc_fail,
    output reg  [23:0] gacc_item,
    output reg  [31:0] gacc_addr,
    output wire        gacc_busy,
    output wire        gacc_ram_sel
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"
  `include "ldm_fp32.vh"

  localparam integer LANEW = $clog2(LANES);
  localparam integer NBANK = 8 / LANES;  // slot buffer banks per lane
  localparam integer BANKW = (NBANK > 1) ? $clog2(NBANK) : 1;
  localparam integer GROUPS = LDM_MAX_DIM / LANES;
  localparam integer GGW = $clog2(GROUPS);
  // LQ keeps four bags to cover the read latency of its gradient fetch. The
  // LB stream needs only the bag being applied and the next one.
  localparam integer GBUF = (ELEM_FMT == LDM_FMT_INT16) ? 4 : 2;  // bags held
  localparam integer GSW = (ELEM_FMT == LDM_FMT_INT16) ? 2 : 1;
  localparam integer SLOTW = 8;
  localparam integer GPOSW = 13 - LANEW;  // lane group address in the slot buffer

  // The adder takes two stages in LQ (sum, saturation) and three in LB. A new
  // operation on a slot waits until the previous one has left the adder. The
  // LB lane reads its slot word one cycle later than LQ, so that the word
  // meets the product of the five-stage multiplier.
  localparam INT_LANE = (ELEM_FMT == LDM_FMT_INT16);
  localparam integer ADD_STAGES = INT_LANE ? 2 : LDM_FP32_ADD_LAT;
  localparam integer LOCK = 1 + ADD_STAGES;  // slot read to last adder stage
  localparam integer READ_STAGE = INT_LANE ? 4 : 5;  // issue to slot read
  localparam integer LAT = READ_STAGE + 2 + ADD_STAGES;  // issue to write and read-out word
  localparam integer OPW = INT_LANE ? 16 : 32;  // weight or reciprocal

  localparam integer SO_DEPTH = 4;
  localparam integer RO_DEPTH = 16;  // covers the credit loop from issue to pop
  localparam integer ROCW = 5;

  // OPERATION ENTRY
  localparam integer OP_ROW = 0;
  localparam integer OP_WEIGHT = 16;
  localparam integer OP_SLOT = 32;
  localparam integer OP_COUNT = 40;
  localparam integer OP_KIND = 46;
  localparam integer OP_FIRST = 47;
  localparam integer OP_FLUSH = 48;
  localparam integer OP_LAST = 49;
  localparam integer OP_END = 50;
  localparam integer OP_W = 51;

  // GROUP KINDS
  localparam [1:0] K_CONTRIB = 2'd0;
  localparam [1:0] K_READOUT = 2'd1;
  localparam [1:0] K_END = 2'd2;

  // EXPANSION MODES
  localparam [1:0] MODE_PASS = 2'd0;
  localparam [1:0] MODE_HALF = 2'd1;
  localparam [1:0] MODE_MEAN = 2'd2;
  localparam [1:0] MODE_WSUM = 2'd3;

  // CONTROL VECTOR OF A GROUP
  localparam integer C_ROW = 0;
  localparam integer C_SLOT = 16;
  localparam integer C_MASK = 24;
  localparam integer C_GFIRST = C_MASK + LANES;
  localparam integer C_GLAST = C_GFIRST + 1;
  localparam integer C_FLUSH = C_GLAST + 1;
  localparam integer C_KIND = C_FLUSH + 1;
  localparam integer C_W = C_KIND + 2;

  localparam integer RO_W = LANES * 32 + 28;

  // MEAN RECIPROCALS
  // round(2^16 / n) for n from 3 on. One and two lookups need no multiply.
  function [15:0] reciprocal;
    input [5:0] n;
    begin
      case (n)
        6'd3: reciprocal = 16'd21845;
        6'd4: reciprocal = 16'd16384;
        6'd5: reciprocal = 16'd13107;
        6'd6: reciprocal = 16'd10923;
        6'd7: reciprocal = 16'd9362;
        6'd8: reciprocal = 16'd8192;
        6'd9: reciprocal = 16'd7282;
        6'd10: reciprocal = 16'd6554;
        6'd11: reciprocal = 16'd5958;
        6'd12: reciprocal = 16'd5461;
        6'd13: reciprocal = 16'd5041;
        6'd14: reciprocal = 16'd4681;
        6'd15: reciprocal = 16'd4369;
        6'd16: reciprocal = 16'd4096;
        6'd17: reciprocal = 16'd3855;
        6'd18: reciprocal = 16'd3641;
        6'd19: reciprocal = 16'd3449;
        6'd20: reciprocal = 16'd3277;
        6'd21: reciprocal = 16'd3121;
        6'd22: reciprocal = 16'd2979;
        6'd23: reciprocal = 16'd2849;
        6'd24: reciprocal = 16'd2731;
        6'd25: reciprocal = 16'd2621;
        6'd26: reciprocal = 16'd2521;
        6'd27: reciprocal = 16'd2427;
        6'd28: reciprocal = 16'd2341;
        6'd29: reciprocal = 16'd2260;
        6'd30: reciprocal = 16'd2185;
        6'd31: reciprocal = 16'd2114;
        6'd32: reciprocal = 16'd2048;
        default: reciprocal = 16'd0;
      endcase
    end
  endfunction

  // BINARY32 WEIGHT
  // wf = w x 2^-14, exact, from a leading-zero count and a shift.
  function [31:0] weight_f32;
    input [15:0] w;
    reg     [15:0] magnitude;
    reg     [14:0] normal;
    reg     [ 4:0] zeros;
    integer        bit_index;
    begin
      magnitude = w[15] ? (~w + 16'd1) : w;
      zeros = 5'd16;
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
        if (magnitude[bit_index]) zeros = 5'd15 - bit_index[4:0];
      end
      normal = magnitude[14:0] << zeros[3:0];
      if (w == 16'd0) weight_f32 = 32'd0;
      else weight_f32 = {w[15], 8'd128 - {3'd0, zeros}, normal, 8'd0};
    end
  endfunction

  // JOB CONFIGURATION
  wire                bwd_go = job_go && (job_op == LDM_OP_BACKWARD);
  wire                upd_go = job_go && (job_op == LDM_OP_UPDATE);
  wire                go = bwd_go || upd_go;
  wire    [      7:0] desc_dim = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
  wire    [      1:0] desc_pool = job_desc[LDM_JD_CTRL*32+LDM_CTRL_POOL_LSB+:LDM_CTRL_POOL_W];
  wire    [      6:0] desc_dim_m1 = desc_dim[6:0] - 7'd1;  // dim 128 wraps to 127

  reg                 active;
  reg                 bwd_active;
  reg     [      7:0] cfg_dim;
  reg     [      2:0] cfg_shift;  // log2 of the slot size in lane groups
  reg     [  GGW-1:0] cfg_groups_m1;
  reg     [LANES-1:0] cfg_last_mask;
  reg     [      1:0] cfg_pool;
  reg     [     31:0] cfg_pooled;

  integer             mask_lane;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_dim       <= 8'd0;
      cfg_shift     <= 3'd3 - LANEW[2:0];
      cfg_groups_m1 <= {GGW{1'b0}};
      cfg_last_mask <= {LANES{1'b1}};
      cfg_pool      <= LDM_POOL_SUM;
      cfg_pooled    <= 32'd0;
    end else if (go) begin
      cfg_dim <= desc_dim;
      cfg_shift <= ((desc_dim <= 8'd8) ? 3'd3 : (desc_dim <= 8'd16) ? 3'd4 :
          (desc_dim <= 8'd32) ? 3'd5 : (desc_dim <= 8'd64) ? 3'd6 : 3'd7) - LANEW[2:0];
      cfg_groups_m1 <= desc_dim_m1[LANEW+:GGW];
      for (mask_lane = 0; mask_lane < LANES; mask_lane = mask_lane + 1) begin
        cfg_last_mask[mask_lane] <= (mask_lane[LANEW-1:0] <= desc_dim_m1[LANEW-1:0]);
      end
      cfg_pool   <= desc_pool;
      cfg_pooled <= job_desc[LDM_JD_POOLED*32+:32];
    end
  end

  // OPERATION QUEUE
  wire [OP_W-1:0] so_entry = {
    so_end, so_last, so_flush, so_first, so_kind, so_count, so_slot, so_weight, so_row
  };
  wire op_valid;
  wire op_pop;
  wire [OP_W-1:0] op;

  ldm_fifo #(
      .WIDTH(OP_W),
      .DEPTH(SO_DEPTH)
  ) u_op_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (so_valid),
      .in_ready (so_ready),
      .in_data  (so_entry),
      .out_valid(op_valid),
      .out_ready(op_pop),
      .out_data (op)
  );

  wire                op_end = op[OP_END];
  wire                op_readout = op[OP_KIND];
  wire [   SLOTW-1:0] op_slot = op[OP_SLOT+:SLOTW];
  wire [         5:0] op_count = op[OP_COUNT+:6];

  // GRADIENT SOURCE
  wire [LANES*32-1:0] grad_data;
  wire [    GBUF-1:0] buf_filled;
  wire                buf_rd_en;
  reg  [     GSW-1:0] use_ptr;
  reg                 release_q;
  reg                 end_issued;
  wire                fetch_fail;
  wire [        23:0] fetch_item;
  wire [        31:0] fetch_addr;
  wire                fetch_idle;
  wire                fetch_sel;
  reg  [     GGW-1:0] grp;

  // After a failure no bag can start, so the queued gradient requests are
  // taken and dropped. Waiting for buffer room would deadlock, because the
  // bags that hold the buffer are never closed.
  wire                fetch_halt = job_abort || job_stop || fetch_fail;
  wire                fetch_drain = end_issued || fetch_halt;

  generate
    if (ELEM_FMT == LDM_FMT_INT16) begin : g_fetch
      ldm_gacc_fetch #(
          .LANES(LANES),
          .BUS_W(BUS_W),
          .GBUF (GBUF),
          .GSW  (GSW),
          .GGW  (GGW)
      ) u_fetch (
          .clk           (clk),
          .rst_n         (rst_n),
          .go            (go),
          .active        (bwd_active),
          .cfg_pooled    (cfg_pooled),
          .cfg_dim       (cfg_dim),
          .halt          (fetch_halt),
          .drain         (fetch_drain),
          .gq_valid      (gq_valid),
          .gq_ready      (gq_ready),
          .gq_bag        (gq_bag),
          .grad_req_valid(grad_req_valid),
          .grad_req_ready(grad_req_ready),
          .grad_req_addr (grad_req_addr),
          .grad_req_bytes(grad_req_bytes),
          .grad_rsp_valid(grad_rsp_valid),
          .grad_rsp_ready(grad_rsp_ready),
          .grad_rsp_data (grad_rsp_data),
          .grad_rsp_last (grad_rsp_last),
          .grad_rsp_err  (grad_rsp_err),
          .gr_valid      (gr_valid),
          .gr_err        (gr_err),
          .buf_rd_en     (buf_rd_en),
          .buf_rd_addr   ({use_ptr, grp}),
          .buf_rd_data   (grad_data),
          .buf_filled    (buf_filled),
          .buf_release   (release_q),
          .fail          (fetch_fail),
          .fail_item     (fetch_item),
          .fail_addr     (fetch_addr),
          .idle          (fetch_idle),
          .ram_sel       (fetch_sel)
      );

      assign gs_go    = 1'b0;
      assign gs_stop  = 1'b0;
      assign gs_dim   = 8'd0;
      assign gs_start = 16'd0;
      assign gs_bags  = 16'd0;
      assign gs_ready = 1'b0;

      // LQ has no gradient stream
      wire unused_stream = &{
        1'b0, gs_valid, gs_data, gs_last, gs_bag, gs_err, gs_err_bag, gs_busy, gs_done, job_failed
      };
    end else begin : g_stream
      // The port takes the job's packets from START on and stops taking beats
      // once the job has failed or is aborted, so it never waits for them.
      // A failure reported elsewhere (an index out of range, say) stops the
      // port only after the end marker has issued, because the bags requested
      // before it must still arrive to be applied.
      wire stream_stop = fetch_halt || (job_failed && end_issued);

      assign gs_go    = bwd_go;
      assign gs_stop  = stream_stop;
      assign gs_dim   = desc_dim;
      assign gs_start = job_desc[LDM_JD_START*32+:16];
      assign gs_bags  = job_desc[LDM_JD_BAGS*32+:16];

      ldm_gacc_stream #(
          .LANES(LANES),
          .GBUF (GBUF),
          .GSW  (GSW),
          .GGW  (GGW)
      ) u_stream (
          .clk        (clk),
          .rst_n      (rst_n),
          .go         (go),
          .active     (bwd_active),
          .halt       (fetch_halt),
          .drain      (fetch_drain),
          .gq_valid   (gq_valid),
          .gq_ready   (gq_ready),
          .gq_bag     (gq_bag),
          .gs_valid   (gs_valid),
          .gs_ready   (gs_ready),
          .gs_data    (gs_data),
          .gs_last    (gs_last),
          .gs_bag     (gs_bag),
          .gs_err     (gs_err),
          .gs_err_bag (gs_err_bag),
          .gs_busy    (gs_busy),
          .gr_valid   (gr_valid),
          .buf_rd_en  (buf_rd_en),
          .buf_rd_addr({use_ptr, grp}),
          .buf_rd_data(grad_data),
          .buf_filled (buf_filled),
          .buf_release(release_q),
          .fail       (fetch_fail),
          .fail_item  (fetch_item),
          .idle       (fetch_idle),
          .ram_sel    (fetch_sel)
      );

      // A malformed packet fails the job without a bus request.
      assign gr_err         = 1'b0;
      assign fetch_addr     = 32'd0;
      assign grad_req_valid = 1'b0;
      assign grad_req_addr  = 32'd0;
      assign grad_req_bytes = 9'd0;
      assign grad_rsp_ready = 1'b0;

      // LB takes no gradient from memory
      wire unused_read = &{
        1'b0, grad_req_ready, grad_rsp_valid, grad_rsp_data, grad_rsp_last, grad_rsp_err,
        cfg_pooled, cfg_dim
      };
    end
  endgenerate

  // ISSUE
  // One lane group per cycle. A contribution waits for its bag's gradient,
  // a read-out for room in the read-out queue, and the first group of either
  // for the slot interlock.
  reg     [        LOCK:1] lock_valid;
  reg     [SLOTW*LOCK-1:0] lock_slot;
  reg     [      ROCW-1:0] ro_credit;
  reg                      slot_locked;
  integer                  lock_index;

  always @(*) begin
    slot_locked = 1'b0;
    for (lock_index = 1; lock_index <= LOCK; lock_index = lock_index + 1) begin
      if (lock_valid[lock_index] && (lock_slot[(lock_index-1)*SLOTW+:SLOTW] == op_slot)) begin
        slot_locked = 1'b1;
      end
    end
  end

  wire group_first = (grp == {GGW{1'b0}});
  wire group_last = (grp == cfg_groups_m1);
  wire ro_room = (ro_credit < RO_DEPTH[ROCW-1:0]);
  wire slot_clear = !group_first || !slot_locked;
  wire grad_ready = buf_filled[use_ptr];
  wire issue = active && op_valid && !end_issued &&
      (op_end ? ro_room : slot_clear && (op_readout ? ro_room : grad_ready));
  wire issue_slot = issue && !op_end;
  wire issue_contrib = issue_slot && !op_readout;
  wire issue_ro = issue && (op_end || op_readout);
  wire bag_close = issue_contrib && group_last && op[OP_LAST];

  assign op_pop = issue && (op_end || group_last);
  assign buf_rd_en = issue_contrib;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp        <= {GGW{1'b0}};
      use_ptr    <= {GSW{1'b0}};
      release_q  <= 1'b0;
      end_issued <= 1'b0;
      lock_valid <= {LOCK{1'b0}};
      lock_slot  <= {(SLOTW * LOCK) {1'b0}};
    end else if (go) begin
      grp        <= {GGW{1'b0}};
      use_ptr    <= {GSW{1'b0}};
      release_q  <= 1'b0;
      end_issued <= 1'b0;
      lock_valid <= {LOCK{1'b0}};
    end else begin
      if (op_pop) grp <= {GGW{1'b0}};
      else if (issue) grp <= grp + 1'b1;
      if (bag_close) use_ptr <= use_ptr + 1'b1;
      release_q <= bag_close;
      if (issue && op_end) end_issued <= 1'b1;
      lock_valid <= {lock_valid[LOCK-1:1], issue_slot};
      lock_slot  <= {lock_slot[SLOTW*(LOCK-1)-1:0], op_slot};
    end
  end

  // GROUP SET-UP
  // LQ passes one lookup and halves two without a multiply. LB multiplies
  // every mean by RB[n], because the product canonicalizes a NaN.
  wire [      1:0] op_mode = (cfg_pool == LDM_POOL_WEIGHTED) ? MODE_WSUM :
      (cfg_pool != LDM_POOL_MEAN) ? MODE_PASS : !INT_LANE ? MODE_MEAN :
      (op_count == 6'd1) ? MODE_PASS : (op_count == 6'd2) ? MODE_HALF : MODE_MEAN;
  wire [OPW-1:0] op_operand;

  generate
    if (INT_LANE) begin : g_int_operand
      assign op_operand = (op_mode == MODE_WSUM) ? op[OP_WEIGHT+:16] :
          (op_mode == MODE_MEAN) ? reciprocal(
          op_count
      ) : 16'd0;
    end else begin : g_f32_operand
      wire [31:0] op_rb;

      ldm_rb_table u_rb_table (
          .count({2'b00, op_count}),
          .rb   (op_rb)
      );

      assign op_operand = (op_mode == MODE_WSUM) ? weight_f32(
          op[OP_WEIGHT+:16]
      ) : (op_mode == MODE_MEAN) ? op_rb : 32'd0;
    end
  endgenerate

  // Lane group n of the buffer covers words n x LANES and up, so its bank is
  // n mod (8 / LANES) within each lane.
  wire [GPOSW-1:0] slot_base = {{(GPOSW - SLOTW) {1'b0}}, op_slot} << cfg_shift;
  wire [GPOSW-1:0] group_pos = slot_base + {{(GPOSW - GGW) {1'b0}}, grp};
  wire [LANES-1:0] group_mask = group_last ? cfg_last_mask : {LANES{1'b1}};
  wire [1:0] group_kind = op_end ? K_END : op_readout ? K_READOUT : K_CONTRIB;
  wire [C_W-1:0] group_ctl = {
    group_kind,
    op[OP_FLUSH],
    group_last,
    group_first,
    (op_end ? {LANES{1'b0}} : group_mask),
    op_slot,
    op[OP_ROW+:16]
  };

  // PIPELINE
  // Stage 2 meets the gradient buffer output, the lanes take over from there.
  reg [LAT:1] x_valid;
  reg [C_W-1:0] x_ctl[1:LAT];
  reg x1_first;
  reg [1:0] x1_mode;
  reg [OPW-1:0] x1_operand;
  reg [BANKW-1:0] x1_bank;
  reg [9:0] x1_addr;
  reg x2_first;
  reg [1:0] x2_mode;
  reg [OPW-1:0] x2_operand;
  reg [BANKW-1:0] x2_bank;
  reg [9:0] x2_addr;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid <= {LAT{1'b0}};
    end else begin
      x_valid <= {x_valid[LAT-1:1], issue};
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      x_ctl[1]   <= group_ctl;
      x1_first   <= op[OP_FIRST];
      x1_mode    <= op_mode;
      x1_operand <= op_operand;
      x1_bank    <= group_pos[BANKW-1:0];
      x1_addr    <= group_pos[GPOSW-1:BANKW];
    end
    if (x_valid[1]) begin
      x2_first   <= x1_first;
      x2_mode    <= x1_mode;
      x2_operand <= x1_operand;
      x2_bank    <= x1_bank;
      x2_addr    <= x1_addr;
    end
    for (stage = 2; stage <= LAT; stage = stage + 1) begin
      if (x_valid[stage-1]) x_ctl[stage] <= x_ctl[stage-1];
    end
  end

  wire [         1:0] x2_kind = x_ctl[2][C_KIND+:2];
  wire [   LANES-1:0] x2_mask = x_ctl[2][C_MASK+:LANES];

  // LANES
  wire [LANES*32-1:0] lane_data;
  wire [   LANES-1:0] lane_sel;

  genvar lane;
  generate
    if (ELEM_FMT == LDM_FMT_INT16) begin : g_int16
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        ldm_gacc_lane_i16 #(
            .NBANK(NBANK),
            .BANKW(BANKW),
            .ADDRW(10)
        ) u_lane (
            .clk       (clk),
            .rst_n     (rst_n),
            .in_valid  (x_valid[2] && (x2_kind != K_END) && x2_mask[lane]),
            .in_readout(x2_kind == K_READOUT),
            .in_first  (x2_first),
            .in_mode   (x2_mode),
            .in_g      (grad_data[lane*32+:32]),
            .in_operand(x2_operand),
            .in_bank   (x2_bank),
            .in_addr   (x2_addr),
            .out_data  (lane_data[lane*32+:32]),
            .ram_sel   (lane_sel[lane])
        );
      end
    end else begin : g_f32
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        ldm_gacc_lane_f32 #(
            .NBANK(NBANK),
            .BANKW(BANKW),
            .ADDRW(10)
        ) u_lane (
            .clk       (clk),
            .rst_n     (rst_n),
            .in_valid  (x_valid[2] && (x2_kind != K_END) && x2_mask[lane]),
            .in_readout(x2_kind == K_READOUT),
            .in_first  (x2_first),
            .in_mode   (x2_mode),
            .in_g      (grad_data[lane*32+:32]),
            .in_operand(x2_operand),
            .in_bank   (x2_bank),
            .in_addr   (x2_addr),
            .out_data  (lane_data[lane*32+:32]),
            .ram_sel   (lane_sel[lane])
        );
      end
    end
  endgenerate

  // READ-OUT QUEUE
  wire    [     C_W-1:0] out_ctl = x_ctl[LAT];
  wire    [         1:0] out_kind = out_ctl[C_KIND+:2];
  wire    [   LANES-1:0] out_mask = out_ctl[C_MASK+:LANES];
  wire                   ro_push = x_valid[LAT] && (out_kind != K_CONTRIB);
  reg     [LANES*32-1:0] out_data;
  integer                out_lane;

  always @(*) begin
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin
      out_data[out_lane*32+:32] = out_mask[out_lane] ? lane_data[out_lane*32+:32] : 32'd0;
    end
  end

  wire [RO_W-1:0] ro_entry = {
    out_kind == K_END,
    out_ctl[C_FLUSH],
    out_ctl[C_GLAST],
    out_ctl[C_GFIRST],
    out_ctl[C_SLOT+:SLOTW],
    out_ctl[C_ROW+:16],
    out_data
  };
  wire [RO_W-1:0] ro_head;
  wire ro_take = ro_valid && ro_ready;

  // The credit keeps the queue from filling, so its ready is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ro_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ldm_fifo #(
      .WIDTH(RO_W),
      .DEPTH(RO_DEPTH)
  ) u_ro_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ro_push),
      .in_ready (ro_in_ready),
      .in_data  (ro_entry),
      .out_valid(ro_valid),
      .out_ready(ro_ready),
      .out_data (ro_head)
  );

  assign ro_data  = ro_head[0+:LANES*32];
  assign ro_row   = ro_head[LANES*32+:16];
  assign ro_slot  = ro_head[LANES*32+16+:SLOTW];
  assign ro_first = ro_head[LANES*32+24];
  assign ro_last  = ro_head[LANES*32+25];
  assign ro_flush = ro_head[LANES*32+26];
  assign ro_end   = ro_head[LANES*32+27];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ro_credit <= {ROCW{1'b0}};
    end else begin
      ro_credit <= ro_credit + {{(ROCW - 1) {1'b0}}, issue_ro} - {{(ROCW - 1) {1'b0}}, ro_take};
    end
  end

  // JOB STATE
  // An abort can stop the gradient stream after the last bag was applied but
  // before the packets of trailing bags without lookups arrived. The job then
  // reports the abort, so that the rest of its packets are flushed.
  reg  end_out;  // ro_end has been taken
  wire finish = active && end_out && fetch_idle && !gq_valid;
  wire stream_cut = !INT_LANE && bwd_active && !gs_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      bwd_active <= 1'b0;
      end_out    <= 1'b0;
      gacc_done  <= 1'b0;
      gacc_fail  <= 1'b0;
      gacc_item  <= 24'd0;
      gacc_addr  <= 32'd0;
    end else begin
      gacc_done <= finish;
      if (go) begin
        active     <= 1'b1;
        bwd_active <= bwd_go;
        end_out    <= 1'b0;
        gacc_fail  <= 1'b0;
        gacc_item  <= 24'd0;
        gacc_addr  <= 32'd0;
      end else begin
        if (ro_take && ro_end) end_out <= 1'b1;
        if (finish) begin
          active     <= 1'b0;
          bwd_active <= 1'b0;
          gacc_fail  <= fetch_fail || stream_cut;
          gacc_item  <= fetch_item;
          gacc_addr  <= fetch_addr;
        end
      end
    end
  end

  assign gacc_busy    = active || gacc_done;
  assign gacc_ram_sel = (|lane_sel) || fetch_sel;

endmodule
