// Bound checker for the accumulator: slot interlock, channel handshakes and work conservation.
module ldm_gacc_chk #(
    parameter integer LANES = 2,
    parameter integer ADD_STAGES = 1,
    parameter integer READ_STAGE = 4,  // issue to slot read
    parameter integer LAT = 8,  // issue to write and read-out word
    parameter integer GBUF = 4,  // bags in the gradient buffer
    parameter integer GSW = 2
) (
    input wire clk,
    input wire rst_n,

    input wire       job_go,
    input wire [3:0] job_op,

    input wire        grad_req_valid,
    input wire        grad_req_ready,
    input wire [31:0] grad_req_addr,
    input wire [ 8:0] grad_req_bytes,

    input wire        gq_valid,
    input wire        gq_ready,
    input wire [15:0] gq_bag,
    input wire        gr_valid,

    input wire        so_valid,
    input wire        so_ready,
    input wire        so_kind,
    input wire [15:0] so_bag,
    input wire        so_last,
    input wire        so_end,

    input wire                ro_valid,
    input wire                ro_ready,
    input wire [        15:0] ro_row,
    input wire [         7:0] ro_slot,
    input wire [LANES*32-1:0] ro_data,
    input wire                ro_first,
    input wire                ro_last,
    input wire                ro_flush,
    input wire                ro_end,

    input wire            issue,
    input wire            issue_contrib,
    input wire            op_end,
    input wire            op_readout,
    input wire [     7:0] op_slot,
    input wire            group_first,
    input wire            group_last,
    input wire [GBUF-1:0] buf_filled,
    input wire [ GSW-1:0] use_ptr,
    input wire            ro_push,
    input wire [     1:0] out_kind,
    input wire            ro_in_ready,
    input wire            end_issued,
    input wire            fetch_drain,
    input wire            job_failed,
    input wire            gs_busy,
    input wire            bwd_active,

    input wire gacc_done,

    // JOB GEOMETRY
    input wire                                active,
    input wire                                end_out,
    input wire [                         7:0] cfg_dim,
    input wire [                         2:0] cfg_shift,
    input wire [$clog2(128 / LANES)-1:0] cfg_groups_m1,
    input wire [$clog2(128 / LANES)-1:0] grp,
    input wire [              ADD_STAGES+1:1] lock_valid,
    input wire [                       LAT:1] x_valid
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

  // Stages up to the adder's last one
  localparam integer LAST_ADD = READ_STAGE + 1 + ADD_STAGES;

  wire job_start = job_go && ((job_op == 4'd2) || (job_op == 4'd3));
  wire so_take = so_valid && so_ready;
  wire ro_take = ro_valid && ro_ready;

  // HANDSHAKES
  a_ro_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ro_valid && !ro_ready |=> ro_valid && $stable(
      {ro_row, ro_slot, ro_data, ro_first, ro_last, ro_flush, ro_end}
  ));
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   grad_req_valid && !grad_req_ready |=> grad_req_valid && $stable(
      {grad_req_addr, grad_req_bytes}
  ));
  a_req_size :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   grad_req_valid |-> (grad_req_bytes != 9'd0) && (grad_req_bytes <= 9'd256) &&
                   (grad_req_bytes[1:0] == 2'b00) && (grad_req_addr[1:0] == 2'b00));

  // SLOT INTERLOCK
  // A shadow of the issue pipeline. Two groups of different operations on
  // one slot never sit together between the slot read and the adder output.
  reg [LAT:0] sh_valid;
  reg [7:0] sh_slot[0:LAT];
  reg [15:0] sh_op[0:LAT];
  reg [LAT:0] sh_contrib_last;
  reg [15:0] op_number;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_valid        <= {(LAT + 1) {1'b0}};
      sh_contrib_last <= {(LAT + 1) {1'b0}};
      op_number       <= 16'd0;
    end else begin
      if (issue && !op_end && group_first) op_number <= op_number + 16'd1;
      sh_valid[1] <= issue && !op_end;
      sh_contrib_last[1] <= issue_contrib && group_last;
      sh_slot[1] <= op_slot;
      sh_op[1] <= op_number + {15'd0, group_first};
      for (stage = 2; stage <= LAT; stage = stage + 1) begin
        sh_valid[stage]        <= sh_valid[stage-1];
        sh_contrib_last[stage] <= sh_contrib_last[stage-1];
        sh_slot[stage]         <= sh_slot[stage-1];
        sh_op[stage]           <= sh_op[stage-1];
      end
    end
  end

  reg clash;
  integer early;
  integer late;

  always @(*) begin
    clash = 1'b0;
    for (early = READ_STAGE; early <= LAST_ADD; early = early + 1) begin
      for (late = early + 1; late <= LAST_ADD; late = late + 1) begin
        if (sh_valid[early] && sh_valid[late] && (sh_slot[early] == sh_slot[late]) &&
            (sh_op[early] != sh_op[late])) begin
          clash = 1'b1;
        end
      end
    end
  end

  a_slot_interlock :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !clash);
  a_gradient_present :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   issue_contrib |-> buf_filled[use_ptr]);
  a_ro_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ro_push |-> ro_in_ready);

  // JOB GEOMETRY
  // A running job keeps the slot size and group count of its row size. The
  // pipeline and the read-out queue are empty once the end entry has been
  // read out and between jobs. The slot proofs use these and the end entry's
  // place below as induction invariants.
  localparam integer LANEW = $clog2(LANES);
  localparam integer GGW = $clog2(128 / LANES);

  wire [6:0] dim_m1 = cfg_dim[6:0] - 7'd1;
  wire [2:0] dim_shift = ((cfg_dim <= 8'd8) ? 3'd3 : (cfg_dim <= 8'd16) ? 3'd4 :
      (cfg_dim <= 8'd32) ? 3'd5 : (cfg_dim <= 8'd64) ? 3'd6 : 3'd7) - LANEW[2:0];

  a_job_geometry :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      active |-> cfg_dim >= 8'd8 && cfg_dim <= 8'd128 && cfg_shift == dim_shift &&
      cfg_groups_m1 == dim_m1[LANEW+:GGW] && grp <= cfg_groups_m1);
  a_drained_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      active && end_out |-> end_issued && x_valid == '0 && lock_valid == '0 && !ro_valid);
  a_idle_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !active |-> x_valid == '0 && lock_valid == '0 && !ro_valid);

  // The end entry is the last one in the read-out queue, and nothing is
  // in the pipeline behind it.
  reg end_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_queued <= 1'b0;
    end else if (ro_push && (out_kind == 2'd2)) begin
      end_queued <= 1'b1;
    end else if (ro_take && ro_end) begin
      end_queued <= 1'b0;
    end
  end

  a_end_queued_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      end_queued |-> active && end_issued && !end_out && x_valid == '0);
  a_end_head_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      ro_valid && ro_end |-> end_queued);

  // WORK CONSERVATION
  // Every contribution taken is written once, every read-out taken leaves
  // as one row on the read-out channel.
  reg [15:0] adds_in;
  reg [15:0] adds_out;
  reg [15:0] reads_in;
  reg [15:0] reads_out;
  reg [ 1:0] ends_in;
  reg [ 1:0] ends_out;
  reg        job_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adds_in   <= 16'd0;
      adds_out  <= 16'd0;
      reads_in  <= 16'd0;
      reads_out <= 16'd0;
      ends_in   <= 2'd0;
      ends_out  <= 2'd0;
      job_open  <= 1'b0;
    end else if (job_start) begin
      adds_in   <= 16'd0;
      adds_out  <= 16'd0;
      reads_in  <= 16'd0;
      reads_out <= 16'd0;
      ends_in   <= 2'd0;
      ends_out  <= 2'd0;
      job_open  <= 1'b1;
    end else begin
      if (so_take && !so_end && !so_kind) adds_in <= adds_in + 16'd1;
      if (so_take && !so_end && so_kind) reads_in <= reads_in + 16'd1;
      if (sh_valid[LAT] && sh_contrib_last[LAT]) adds_out <= adds_out + 16'd1;
      if (ro_take && !ro_end && ro_last) reads_out <= reads_out + 16'd1;
      if (so_take && so_end && (ends_in != 2'd3)) ends_in <= ends_in + 2'd1;
      if (ro_take && ro_end && (ends_out != 2'd3)) ends_out <= ends_out + 2'd1;
      if (gacc_done) job_open <= 1'b0;
    end
  end

  a_done_balanced :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   gacc_done |-> job_open && (adds_in == adds_out) && (reads_in == reads_out) &&
                   (ends_in == 2'd1) && (ends_out == 2'd1));
  a_no_work_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_take |-> job_open && (ends_in == 2'd0));
  a_ro_end_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   ro_take |-> (ends_out == 2'd0) && (!ro_end || (ends_in == 2'd1)));
  a_go_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) job_start |-> !job_open);
  a_end_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   issue && op_end |-> !end_issued);

  // BAG ORDER
  // Contributions use the gradients in the order they were requested.
  // Requests taken while the fetch drains are dropped and owe no arrival.
  reg [15:0] req_bag[0:63];
  reg [5:0] req_count;
  reg [5:0] use_count;
  reg [3:0] arrivals_owed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_count <= 6'd0;
      use_count <= 6'd0;
      arrivals_owed <= 4'd0;
    end else if (job_start) begin
      req_count <= 6'd0;
      use_count <= 6'd0;
      arrivals_owed <= 4'd0;
    end else begin
      if (gq_valid && gq_ready && !fetch_drain) begin
        req_bag[req_count] <= gq_bag;
        req_count <= req_count + 6'd1;
      end
      if (so_take && !so_end && !so_kind && so_last) use_count <= use_count + 6'd1;
      arrivals_owed <= arrivals_owed + {3'd0, gq_valid && gq_ready && !fetch_drain} -
          {3'd0, gr_valid};
    end
  end

  a_bag_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   so_take && !so_end && !so_kind |->
                   (use_count != req_count) && (so_bag == req_bag[use_count]));
  // A failed or ended job takes every queued request, so the deduplicator
  // is never left holding one.
  a_drain_takes :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   bwd_active && fetch_drain |=> gq_ready);
  a_arrival_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   gr_valid |-> (arrivals_owed != 4'd0));

  // Once a failed job has issued its end marker, no bag can wait for the
  // stream, so the port must let go within the slice's drain time.
  a_failed_stream_released :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   bwd_active && job_failed && end_issued |-> ##[0:3] !gs_busy);

endmodule

bind ldm_gacc ldm_gacc_chk #(
    .LANES     (LANES),
    .ADD_STAGES(ADD_STAGES),
    .READ_STAGE(READ_STAGE),
    .LAT       (LAT),
    .GBUF      (GBUF),
    .GSW       (GSW)
) u_ldm_gacc_chk (.*);
