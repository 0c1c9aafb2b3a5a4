// Formal environment and properties of the slot pipeline, bound into ldm_gacc and its lanes.
module ldm_gacc_fv #(
    parameter int LANES      = 2,
    parameter int LAT        = 7,
    parameter int GGW        = 6,
    parameter int READ_STAGE = 4,  // issue to slot read
    parameter int ADD_STAGES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic       job_go,
    input logic [3:0] job_op,
    input logic [7:0] desc_dim,
    input logic [7:0] cfg_dim,
    input logic       active,
    input logic       gacc_busy,

    input logic        so_valid,
    input logic        so_ready,
    input logic        so_kind,
    input logic [ 7:0] so_slot,
    input logic [15:0] so_row,
    input logic        so_first,
    input logic        so_flush,
    input logic [15:0] so_weight,
    input logic [ 5:0] so_count,
    input logic        so_last,
    input logic        so_end,

    input logic        ro_valid,
    input logic        ro_ready,
    input logic [15:0] ro_row,
    input logic [ 7:0] ro_slot,
    input logic        ro_first,
    input logic        ro_last,
    input logic        ro_flush,
    input logic        ro_end,

    input logic [     LAT:1] x_valid,
    input logic [LANES+28:0] ctl_r0,        // slot read stage and the four after it
    input logic [LANES+28:0] ctl_r1,
    input logic [LANES+28:0] ctl_r2,
    input logic [LANES+28:0] ctl_r3,
    input logic [LANES+28:0] ctl_r4,
    input logic [LANES+28:0] out_ctl,
    input logic              ro_push,
    input logic              ro_in_ready,
    input logic [   GGW-1:0] cfg_groups_m1
);

  // CONTROL VECTOR FIELDS
  localparam int C_ROW = 0;
  localparam int C_SLOT = 16;
  localparam int C_GFIRST = 24 + LANES;
  localparam int C_GLAST = C_GFIRST + 1;
  localparam int C_FLUSH = C_GLAST + 1;
  localparam int C_KIND = C_FLUSH + 1;
  localparam logic [1:0] K_READOUT = 2'd1;
  localparam logic [1:0] K_END = 2'd2;

  // RESET
  logic start = 1'b1;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    start    <= 1'b0;
    checking <= !start;
  end

  always_comb begin
    if (start)
      assume (!rst_n);
      else assume (rst_n);
  end

  // JOBS
  // A job starts only on an idle unit, with a legal row size.
  always_comb begin
    if (job_go) begin
      assume (!gacc_busy);
      assume (desc_dim >= 8'd8 && desc_dim <= 8'd128);
    end
  end

  // SLOT OPERATIONS
  // The deduplicator sends operations only inside a job and up to its end
  // entry, and only slots of the window the row size allows.
  logic so_wait_q;
  logic [50:0] so_payload_q;
  logic end_sent;
  wire [50:0] so_payload = {
    so_kind, so_slot, so_row, so_first, so_flush, so_weight, so_count, so_last, so_end
  };
  wire so_take = so_valid && so_ready;
  wire [7:0] window = (cfg_dim <= 8'd32) ? 8'd255 : (cfg_dim <= 8'd64) ? 8'd127 : 8'd63;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      so_wait_q <= 1'b0;
      end_sent  <= 1'b0;
    end else begin
      so_wait_q <= so_valid && !so_ready;
      if (job_go) end_sent <= 1'b0;
      else if (so_take && so_end) end_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) so_payload_q <= so_payload;

  always_comb begin
    if (so_valid) begin
      assume (active && !job_go && !end_sent);
      assume (so_end || so_slot <= window);
    end
    if (so_wait_q) assume (so_valid && so_payload == so_payload_q);
  end

`ifdef FV_INTERLOCK
  // JOB INVARIANTS
  // The lock is cleared at a job start, so between jobs the interlock rests
  // on the drained pipeline. These tie the job state, the pipeline and both
  // queues together, for any number of jobs (mirrored in ldm_gacc_chk).
  localparam int LANEW = $clog2(LANES);

  wire [6:0] dim_m1 = cfg_dim[6:0] - 7'd1;
  wire [2:0] dim_shift = ((cfg_dim <= 8'd8) ? 3'd3 : (cfg_dim <= 8'd16) ? 3'd4 :
      (cfg_dim <= 8'd32) ? 3'd5 : (cfg_dim <= 8'd64) ? 3'd6 : 3'd7) - 3'(LANEW);
  wire end_issued = ldm_gacc.end_issued;
  wire end_out = ldm_gacc.end_out;
  wire drained = x_valid == '0 && ldm_gacc.lock_valid == '0;
  wire [4:0] ro_count = ldm_gacc.u_ro_queue.count;

  always_comb begin
    if (checking) begin
      if (!active) begin
        ap_inv_idle : assert (drained && ro_count == '0);
      end else begin
        ap_inv_cfg_dim : assert (cfg_dim >= 8'd8 && cfg_dim <= 8'd128);
        ap_inv_cfg_shift : assert (ldm_gacc.cfg_shift == dim_shift);
        ap_inv_cfg_groups : assert (cfg_groups_m1 == dim_m1[LANEW+:GGW]);
        ap_inv_group : assert (ldm_gacc.grp <= cfg_groups_m1);
        if (end_out) ap_inv_drained : assert (end_issued && drained && ro_count == '0);
      end
    end
  end

  // The operation queue's flags and head agree with its pointers and count
  // (mirrored in ldm_fifo_chk).
  localparam int SO_DEPTH = 4;

  wire [2:0] queue_count = ldm_gacc.u_op_queue.count;
  wire [1:0] queue_rd_ptr = ldm_gacc.u_op_queue.rd_ptr;

  always_comb begin
    if (checking) begin
      ap_inv_op_queue : assert (queue_count <= 3'(SO_DEPTH) &&
          ldm_gacc.u_op_queue.out_valid == (queue_count != 3'd0) &&
          ldm_gacc.u_op_queue.in_ready == (queue_count != 3'(SO_DEPTH)) &&
          ldm_gacc.u_op_queue.wr_ptr == queue_rd_ptr + queue_count[1:0]);
      if (queue_count != 3'd0) begin
        ap_inv_op_head : assert (ldm_gacc.u_op_queue.out_data ==
            ldm_gacc.u_op_queue.storage[queue_rd_ptr]);
      end
    end
  end

  // The read-out queue holds the end entry only as its last entry, after the
  // pipeline has drained, and its head's end flag is that of the entry at
  // the read pointer.
  localparam int RO_DEPTH = 16;
  localparam int RO_END = LANES * 32 + 27;

  wire [3:0] ro_rd_ptr = ldm_gacc.u_ro_queue.rd_ptr;
  wire [3:0] ro_wr_ptr = ldm_gacc.u_ro_queue.wr_ptr;
  logic [RO_DEPTH-1:0] ro_held_end;

  always_comb begin
    for (int place = 0; place < RO_DEPTH; place++) begin
      logic [3:0] distance;
      distance = 4'(place) - ro_rd_ptr;
      ro_held_end[place] = {1'b0, distance} < ro_count &&
          ldm_gacc.u_ro_queue.storage[place][RO_END];
    end
  end

  always_comb begin
    if (checking) begin
      ap_inv_ro_queue : assert (ro_count <= 5'(RO_DEPTH) &&
          ldm_gacc.u_ro_queue.out_valid == (ro_count != 5'd0) &&
          ldm_gacc.u_ro_queue.in_ready == (ro_count != 5'(RO_DEPTH)) &&
          ro_wr_ptr == ro_rd_ptr + ro_count[3:0]);
      if (ro_count != 5'd0) begin
        ap_inv_ro_head : assert (ro_end == ldm_gacc.u_ro_queue.storage[ro_rd_ptr][RO_END]);
      end
      if (ro_held_end != '0) begin
        ap_inv_ro_end : assert (ro_held_end == RO_DEPTH'(1) << (ro_wr_ptr - 4'd1) && active &&
            end_issued && !end_out && x_valid == '0);
      end
    end
  end
`endif

`ifdef FV_INTERLOCK
  // SLOT INTERLOCK
  // Two groups of different operations on one slot never sit together
  // between the slot read and the last adder stage, which are READ_STAGE and
  // READ_STAGE + 1 + ADD_STAGES (4 to 7 in LQ, 5 to 9 in LB). Two groups
  // belong to different operations when a first group lies between.
  localparam int NWIN = ADD_STAGES + 2;

  logic [LANES+28:0] ctl[0:4];
  logic [4:0] live;
  logic [4:0] fresh;
  logic clash;

  assign ctl[0] = ctl_r0;
  assign ctl[1] = ctl_r1;
  assign ctl[2] = ctl_r2;
  assign ctl[3] = ctl_r3;
  assign ctl[4] = ctl_r4;

  always_comb begin
    for (int k = 0; k < 5; k++) begin
      live[k]  = (k < NWIN) && x_valid[READ_STAGE+k] && ctl[k][C_KIND+:2] != K_END;
      fresh[k] = (k < NWIN) && x_valid[READ_STAGE+k] && ctl[k][C_GFIRST];
    end
    clash = 1'b0;
    for (int young = 0; young < 5; young++) begin
      for (int old = young + 1; old < 5; old++) begin
        logic between;
        between = 1'b0;
        for (int k = young; k < old; k++) between = between || fresh[k];
        if (live[young] && live[old] && ctl[young][C_SLOT+:8] == ctl[old][C_SLOT+:8] && between)
          clash = 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      ap_slot_interlock : assert (!clash);
    end
  end
`endif

`ifdef FV_REACH
  // LATER JOBS
  // A job after the first one issues an operation, and the lock holds the
  // first group of an operation behind one on the same slot.
  logic [1:0] jobs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) jobs <= '0;
    else if (ldm_gacc.go && jobs != 2'd3) jobs <= jobs + 2'd1;
  end

  wire slot_issue = ldm_gacc.issue_slot && ldm_gacc.group_first;
  wire slot_held = active && ldm_gacc.op_valid && !ldm_gacc.op_end && ldm_gacc.group_first &&
      ldm_gacc.slot_locked;

  always_comb begin
    if (checking) begin
      cp_later_job : cover (jobs >= 2'd2 && slot_issue);
      cp_later_hold : cover (jobs >= 2'd2 && slot_held);
    end
  end
`endif

`ifdef FV_ORDER
  // OPERATION ORDER
  // An operation chosen at acceptance leaves the pipeline after every
  // operation taken before it, with its own kind, slot and row. A chosen
  // read-out leaves on the read-out channel after every earlier read-out row
  // has ended, as one row of the job's group count.
  logic        pick;  // left undriven, so any acceptance may be chosen
  logic        marked;
  logic        mark_done;
  logic        mark_ro_done;
  logic [ 4:0] ops_open;
  logic [ 4:0] ros_open;
  logic [ 4:0] ahead;
  logic [ 4:0] ro_ahead;
  logic        mark_kind;
  logic [ 7:0] mark_slot;
  logic [15:0] mark_row;
  logic        mark_flush;
  logic [ 7:0] ro_groups;
  logic        ro_inside;

  wire         out_done = x_valid[LAT] && out_ctl[C_GLAST] && out_ctl[C_KIND+:2] != K_END;
  wire         op_in = so_take && !so_end;
  wire         ro_in = op_in && so_kind;
  wire         ro_row_end = ro_valid && ro_ready && ro_last && !ro_end;
  wire         ro_take = ro_valid && ro_ready && !ro_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked       <= 1'b0;
      mark_done    <= 1'b0;
      mark_ro_done <= 1'b0;
      ops_open     <= '0;
      ros_open     <= '0;
      ahead        <= '0;
      ro_ahead     <= '0;
      mark_kind    <= 1'b0;
      mark_slot    <= '0;
      mark_row     <= '0;
      mark_flush   <= 1'b0;
      ro_groups    <= '0;
      ro_inside    <= 1'b0;
    end else begin
      ops_open <= ops_open + 5'(op_in) - 5'(out_done);
      ros_open <= ros_open + 5'(ro_in) - 5'(ro_row_end);
      if (marked && !mark_done && out_done) begin
        if (ahead != 0) ahead <= ahead - 5'd1;
        else mark_done <= 1'b1;
      end
      if (marked && mark_kind && !mark_ro_done) begin
        if (ro_ahead != 0) begin
          if (ro_row_end) ro_ahead <= ro_ahead - 5'd1;
        end else if (ro_take) begin
          ro_inside <= !ro_last;
          ro_groups <= ro_groups + 8'd1;
          if (ro_last) mark_ro_done <= 1'b1;
        end
      end
      if (!marked && op_in && pick) begin
        marked     <= 1'b1;
        ahead      <= ops_open - 5'(out_done);
        ro_ahead   <= ros_open - 5'(ro_row_end);
        mark_kind  <= so_kind;
        mark_slot  <= so_slot;
        mark_row   <= so_row;
        mark_flush <= so_flush;
      end
    end
  end

  wire mark_out = marked && !mark_done && ahead == 0 && out_done;
  wire mark_ro = marked && mark_kind && !mark_ro_done && ro_ahead == 0 && ro_take;

  always_comb begin
    if (checking) begin
      if (out_done) ap_leave_taken : assert (ops_open != 0);
      if (ro_row_end) ap_readout_taken : assert (ros_open != 0);
      if (mark_out) begin
        ap_leave_in_order :
        assert (out_ctl[C_KIND] == mark_kind &&
            out_ctl[C_SLOT+:8] == mark_slot && out_ctl[C_ROW+:16] == mark_row);
      end
      if (mark_ro) begin
        ap_readout_in_order :
        assert (ro_slot == mark_slot && ro_row == mark_row &&
            ro_flush == mark_flush && ro_first == !ro_inside);
        ap_readout_length : assert (ro_last == (ro_groups == 8'(cfg_groups_m1)));
      end
      if (ro_push) ap_ro_queue_room : assert (ro_in_ready);
    end
  end
`endif

endmodule

// Word-level interlock of one lane.
module ldm_gacc_lane_fv #(
    parameter int BANKW = 2,
    parameter int ADDRW = 10
) (
    input logic             rst_n,
    input logic             read_s2,
    input logic [BANKW-1:0] bank_s2,
    input logic [ADDRW-1:0] addr_s2,
    input logic             valid_s3,
    input logic             readout_s3,
    input logic [BANKW-1:0] bank_s3,
    input logic [ADDRW-1:0] addr_s3,
    input logic             valid_s4,
    input logic             readout_s4,
    input logic [BANKW-1:0] bank_s4,
    input logic [ADDRW-1:0] addr_s4,
    input logic             valid_s5,
    input logic             readout_s5,
    input logic [BANKW-1:0] bank_s5,
    input logic [ADDRW-1:0] addr_s5,
    input logic             write_s6,
    input logic [BANKW-1:0] bank_s6,
    input logic [ADDRW-1:0] addr_s6
);

  // A read of a word never meets a write of it that is still on its way,
  // including the write of the same cycle, which the macro returns as unknown.
  wire hit3 = valid_s3 && !readout_s3 && bank_s3 == bank_s2 && addr_s3 == addr_s2;
  wire hit4 = valid_s4 && !readout_s4 && bank_s4 == bank_s2 && addr_s4 == addr_s2;
  wire hit5 = valid_s5 && !readout_s5 && bank_s5 == bank_s2 && addr_s5 == addr_s2;
  wire hit6 = write_s6 && bank_s6 == bank_s2 && addr_s6 == addr_s2;

`ifdef FV_INTERLOCK
  always_comb begin
    if (rst_n && read_s2) ap_read_after_write : assert (!hit3 && !hit4 && !hit5 && !hit6);
  end
`endif

endmodule

// Word-level interlock of one LB lane, which reads at stage 3 and writes at stage 8.
module ldm_gacc_lane_f32_fv #(
    parameter int BANKW = 1,
    parameter int ADDRW = 10
) (
    input logic             rst_n,
    input logic             read,
    input logic [      8:1] valid,
    input logic [      8:1] readout,
    input logic             write,
    input logic [BANKW-1:0] bank3,
    input logic [ADDRW-1:0] addr3,
    input logic [BANKW-1:0] bank4,
    input logic [ADDRW-1:0] addr4,
    input logic [BANKW-1:0] bank5,
    input logic [ADDRW-1:0] addr5,
    input logic [BANKW-1:0] bank6,
    input logic [ADDRW-1:0] addr6,
    input logic [BANKW-1:0] bank7,
    input logic [ADDRW-1:0] addr7,
    input logic [BANKW-1:0] bank8,
    input logic [ADDRW-1:0] addr8
);

  wire hit4 = valid[4] && !readout[4] && bank4 == bank3 && addr4 == addr3;
  wire hit5 = valid[5] && !readout[5] && bank5 == bank3 && addr5 == addr3;
  wire hit6 = valid[6] && !readout[6] && bank6 == bank3 && addr6 == addr3;
  wire hit7 = valid[7] && !readout[7] && bank7 == bank3 && addr7 == addr3;
  wire hit8 = write && bank8 == bank3 && addr8 == addr3;

`ifdef FV_INTERLOCK
  always_comb begin
    if (rst_n && read) ap_read_after_write_f32 : assert (!hit4 && !hit5 && !hit6 && !hit7 && !hit8);
  end
`endif

endmodule

bind ldm_gacc ldm_gacc_fv #(
    .LANES     (LANES),
    .LAT       (LAT),
    .GGW       (GGW),
    .READ_STAGE(READ_STAGE),
    .ADD_STAGES(ADD_STAGES)
) u_gacc_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_go       (job_go),
    .job_op       (job_op),
    .desc_dim     (desc_dim),
    .cfg_dim      (cfg_dim),
    .active       (active),
    .gacc_busy    (gacc_busy),
    .so_valid     (so_valid),
    .so_ready     (so_ready),
    .so_kind      (so_kind),
    .so_slot      (so_slot),
    .so_row       (so_row),
    .so_first     (so_first),
    .so_flush     (so_flush),
    .so_weight    (so_weight),
    .so_count     (so_count),
    .so_last      (so_last),
    .so_end       (so_end),
    .ro_valid     (ro_valid),
    .ro_ready     (ro_ready),
    .ro_row       (ro_row),
    .ro_slot      (ro_slot),
    .ro_first     (ro_first),
    .ro_last      (ro_last),
    .ro_flush     (ro_flush),
    .ro_end       (ro_end),
    .x_valid      (x_valid),
    .ctl_r0       (x_ctl[READ_STAGE]),
    .ctl_r1       (x_ctl[READ_STAGE+1]),
    .ctl_r2       (x_ctl[READ_STAGE+2]),
    .ctl_r3       (x_ctl[READ_STAGE+3]),
    .ctl_r4       (x_ctl[READ_STAGE+4]),
    .out_ctl      (out_ctl),
    .ro_push      (ro_push),
    .ro_in_ready  (ro_in_ready),
    .cfg_groups_m1(cfg_groups_m1)
);

bind ldm_gacc_lane_i16 ldm_gacc_lane_fv #(
    .BANKW(BANKW),
    .ADDRW(ADDRW)
) u_lane_fv (
    .rst_n     (rst_n),
    .read_s2   (read_s2),
    .bank_s2   (bank_s2),
    .addr_s2   (addr_s2),
    .valid_s3  (valid_s3),
    .readout_s3(readout_s3),
    .bank_s3   (bank_s3),
    .addr_s3   (addr_s3),
    .valid_s4  (valid_s4),
    .readout_s4(readout_s4),
    .bank_s4   (bank_s4),
    .addr_s4   (addr_s4),
    .valid_s5  (valid_s5),
    .readout_s5(readout_s5),
    .bank_s5   (bank_s5),
    .addr_s5   (addr_s5),
    .write_s6  (write_s6),
    .bank_s6   (bank_s6),
    .addr_s6   (addr_s6)
);

bind ldm_gacc_lane_f32 ldm_gacc_lane_f32_fv #(
    .BANKW(BANKW),
    .ADDRW(ADDRW)
) u_lane_f32_fv (
    .rst_n  (rst_n),
    .read   (read),
    .valid  (valid),
    .readout(readout),
    .write  (write),
    .bank3  (bank[3]),
    .addr3  (addr[3]),
    .bank4  (bank[4]),
    .addr4  (addr[4]),
    .bank5  (bank[5]),
    .addr5  (addr[5]),
    .bank6  (bank[6]),
    .addr6  (addr[6]),
    .bank7  (bank[7]),
    .addr7  (addr[7]),
    .bank8  (bank[8]),
    .addr8  (addr[8])
);
