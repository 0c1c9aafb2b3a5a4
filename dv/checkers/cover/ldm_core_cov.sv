// Cover points of the job mix, the bus error clients, dropped writes, the write barriers and MERGE failures.
module ldm_core_cov (
    input wire clk,
    input wire rst_n,

    input wire         job_go,
    input wire [  3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    input wire         job_abort,
    input wire [  3:0] st_op,

    input wire [9:0] rd_rsp_valid,
    input wire [9:0] rd_rsp_err,

    input wire [8:0] wr_req_valid,
    input wire [8:0] wr_req_ready,
    input wire [8:0] wr_req_barrier,
    input wire [8:0] wr_ack_valid,
    input wire [8:0] wr_ack_err,
    input wire [8:0] wr_ack_drop,
    input wire [7:0] haz_valid,

    input wire       ent_start,
    input wire       dnl_done,
    input wire       dnl_fail,
    input wire [7:0] dnl_code,
    input wire [7:0] dnl_reason,
    input wire       dfb_done,
    input wire       dfb_fail,
    input wire [7:0] dfb_code
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  // JOB FIELDS
  wire [1:0] pool = job_desc[LDM_JD_CTRL*32+LDM_CTRL_POOL_LSB+:LDM_CTRL_POOL_W];
  wire       raw = job_desc[LDM_JD_CTRL*32+LDM_CTRL_FMT];
  wire       fence_wait = job_desc[LDM_JD_CTRL*32+LDM_CTRL_WAIT];
  wire [7:0] dim = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
  wire [1:0] optimizer = job_tdesc[LDM_TD_SHAPE*32+LDM_TD_OPT_LSB+:LDM_TD_OPT_W];

  wire       go_gather = job_go && (job_op == LDM_OP_GATHER);
  wire       go_backward = job_go && (job_op == LDM_OP_BACKWARD);
  wire       go_update = job_go && (job_op == LDM_OP_UPDATE);
  wire       go_select = job_go && (job_op == LDM_OP_SELECT_PACK);
  wire       go_fence = job_go && (job_op == LDM_OP_FENCE);
  wire       go_merge = job_go && (job_op == LDM_OP_MERGE);
  wire       sgd = (optimizer == LDM_OPT_SGD);
  wire       adagrad = (optimizer == LDM_OPT_ADAGRAD);

  // JOB TYPES, POOLING AND OPTIMIZER
  c_job_gather_sum :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (pool == LDM_POOL_SUM));
  c_job_gather_mean :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (pool == LDM_POOL_MEAN));
  c_job_gather_weighted :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (pool == LDM_POOL_WEIGHTED));
  c_job_backward_sum_sgd :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (pool == LDM_POOL_SUM) && sgd);
  c_job_backward_mean_sgd :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (pool == LDM_POOL_MEAN) && sgd);
  c_job_backward_weighted_sgd :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (pool == LDM_POOL_WEIGHTED) && sgd);
  c_job_backward_sum_adagrad :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (pool == LDM_POOL_SUM) && adagrad);
  c_job_backward_mean_adagrad :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (pool == LDM_POOL_MEAN) && adagrad);
  c_job_backward_weighted_adagrad :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (pool == LDM_POOL_WEIGHTED) && adagrad);
  c_job_update_sgd :
  cover property (@(posedge clk) disable iff (!rst_n) go_update && sgd);
  c_job_update_adagrad :
  cover property (@(posedge clk) disable iff (!rst_n) go_update && adagrad);
  c_job_select_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) go_select && !raw);
  c_job_select_raw :
  cover property (@(posedge clk) disable iff (!rst_n) go_select && raw);
  c_job_fence_wait :
  cover property (@(posedge clk) disable iff (!rst_n) go_fence && fence_wait);
  c_merge_job :
  cover property (@(posedge clk) disable iff (!rst_n) go_merge);

  // ROW DIMENSIONS
  c_dim_gather_8 :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (dim == 8'd8));
  c_dim_gather_16 :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (dim == 8'd16));
  c_dim_gather_32 :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (dim == 8'd32));
  c_dim_gather_64 :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (dim == 8'd64));
  c_dim_gather_128 :
  cover property (@(posedge clk) disable iff (!rst_n) go_gather && (dim == 8'd128));
  c_dim_backward_8 :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (dim == 8'd8));
  c_dim_backward_16 :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (dim == 8'd16));
  c_dim_backward_32 :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (dim == 8'd32));
  c_dim_backward_64 :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (dim == 8'd64));
  c_dim_backward_128 :
  cover property (@(posedge clk) disable iff (!rst_n) go_backward && (dim == 8'd128));
  c_dim_update_8 :
  cover property (@(posedge clk) disable iff (!rst_n) go_update && (dim == 8'd8));
  c_dim_update_16 :
  cover property (@(posedge clk) disable iff (!rst_n) go_update && (dim == 8'd16));
  c_dim_update_32 :
  cover property (@(posedge clk) disable iff (!rst_n) go_update && (dim == 8'd32));
  c_dim_update_64 :
  cover property (@(posedge clk) disable iff (!rst_n) go_update && (dim == 8'd64));
  c_dim_update_128 :
  cover property (@(posedge clk) disable iff (!rst_n) go_update && (dim == 8'd128));
  c_dim_select_8 :
  cover property (@(posedge clk) disable iff (!rst_n) go_select && (dim == 8'd8));
  c_dim_select_16 :
  cover property (@(posedge clk) disable iff (!rst_n) go_select && (dim == 8'd16));
  c_dim_select_32 :
  cover property (@(posedge clk) disable iff (!rst_n) go_select && (dim == 8'd32));
  c_dim_select_64 :
  cover property (@(posedge clk) disable iff (!rst_n) go_select && (dim == 8'd64));
  c_dim_select_128 :
  cover property (@(posedge clk) disable iff (!rst_n) go_select && (dim == 8'd128));

  // ABORT IN EACH JOB
  c_abort_gather :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && (st_op == LDM_OP_GATHER));
  c_abort_backward :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && (st_op == LDM_OP_BACKWARD));
  c_abort_update :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && (st_op == LDM_OP_UPDATE));
  c_abort_select :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && (st_op == LDM_OP_SELECT_PACK));
  c_abort_fence :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && (st_op == LDM_OP_FENCE));
  c_merge_abort :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort && (st_op == LDM_OP_MERGE));

  // BUS ERRORS BY READ CLIENT
  wire [9:0] rd_fail = rd_rsp_valid & rd_rsp_err;

  c_rd_err_cmd :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_CMD]);
  c_rd_err_bag :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_BAG]);
  c_rd_err_row :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_ROW]);
  c_rd_err_grad :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_GRAD]);
  c_rd_err_orow :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_OROW]);
  c_rd_err_ostate :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_OSTATE]);
  c_rd_err_cur :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_CUR]);
  c_rd_err_snap :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_SNAP]);
  c_rd_err_res :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_RES]);
  c_rd_err_dnl :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fail[LDM_RC_DNL]);

  // BUS ERRORS BY WRITE CLIENT
  wire [8:0] wr_fail = wr_ack_valid & wr_ack_err;

  c_wr_err_status :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_CMD]);
  c_wr_err_pool :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_POOL]);
  c_wr_err_orow :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_OROW]);
  c_wr_err_ostate :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_OSTATE]);
  c_wr_err_res :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_RES]);
  c_wr_err_pkt :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_PKT]);
  c_wr_err_upq :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_UPQ]);
  c_wr_err_mtab :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_MTAB]);
  c_wr_err_msnap :
  cover property (@(posedge clk) disable iff (!rst_n) wr_fail[LDM_WC_MSNAP]);

  // OPTIMIZER WRITES DROPPED AFTER THE STOP
  wire [8:0] wr_dropped = wr_ack_valid & wr_ack_drop;

  c_wr_drop_orow :
  cover property (@(posedge clk) disable iff (!rst_n) wr_dropped[LDM_WC_OROW]);
  c_wr_drop_ostate :
  cover property (@(posedge clk) disable iff (!rst_n) wr_dropped[LDM_WC_OSTATE]);

  // WRITE BARRIERS
  // A barrier taken while other writes are still in the hazard table must wait for them.
  wire [8:0] barrier_take = wr_req_valid & wr_req_ready & wr_req_barrier;

  c_wr_barrier_status :
  cover property (@(posedge clk) disable iff (!rst_n) barrier_take[LDM_WC_CMD]);
  c_wr_barrier_status_wait :
  cover property (@(posedge clk) disable iff (!rst_n) barrier_take[LDM_WC_CMD] && (|haz_valid));
  c_wr_barrier_publish :
  cover property (@(posedge clk) disable iff (!rst_n) barrier_take[LDM_WC_UPQ]);
  c_wr_barrier_publish_wait :
  cover property (@(posedge clk) disable iff (!rst_n) barrier_take[LDM_WC_UPQ] && (|haz_valid));

  // MERGE FAILURES
  // The merge pass starts with ent_start, so a failure before it belongs to
  // the check pass. An abort counts in neither.
  reg merge_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_pass <= 1'b0;
    else if (job_go) merge_pass <= 1'b0;
    else if (ent_start) merge_pass <= 1'b1;
  end

  wire in_merge = (st_op == LDM_OP_MERGE);
  wire dnl_failed = in_merge && dnl_done && dnl_fail && (dnl_code != LDM_ST_ABORTED);
  wire dfb_failed = in_merge && dfb_done && dfb_fail && (dfb_code != LDM_ST_ABORTED);
  wire bad_packet = in_merge && dnl_done && dnl_fail && (dnl_code == LDM_ST_BAD_PACKET);

  c_merge_fail_check :
  cover property (@(posedge clk) disable iff (!rst_n) dnl_failed && !merge_pass);
  c_merge_fail_merge :
  cover property (@(posedge clk) disable iff (!rst_n) (dnl_failed || dfb_failed) && merge_pass);

  // BAD_PACKET REASONS
  c_merge_bp_magic :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_MAGIC));
  c_merge_bp_version :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_VERSION));
  c_merge_bp_table :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_TABLE));
  c_merge_bp_format :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_FORMAT));
  c_merge_bp_round :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_ROUND));
  c_merge_bp_region :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_REGION));
  c_merge_bp_seq :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_SEQ));
  c_merge_bp_entries :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_ENTRIES));
  c_merge_bp_length :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_LENGTH));
  c_merge_bp_scale :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_SCALE));
  c_merge_bp_crc :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_CRC));
  c_merge_bp_delta :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_DELTA));
  c_merge_bp_payload :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_PAYLOAD));
  c_merge_bp_order :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_ORDER));
  c_merge_bp_range :
  cover property (@(posedge clk) disable iff (!rst_n) bad_packet && (dnl_reason == LDM_BP_RANGE));

endmodule

bind ldm_core ldm_core_cov u_ldm_core_cov (.*);
