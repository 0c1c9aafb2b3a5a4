// Assertions on the command processor's channels, job sequence and publication order.
module ldm_cmd_chk #(
    parameter integer BUS_W = 32,
    parameter integer NRC   = 10
) (
    input wire clk,
    input wire rst_n,

    input wire q_stopped,
    input wire st_busy,
    input wire st_live,
    input wire [3:0] st_op,
    input wire st_halted,
    input wire [15:0] st_cmd_cons,
    input wire irq_set_done,
    input wire irq_set_error,

    input wire rc_req_valid,
    input wire rc_req_ready,
    input wire [31:0] rc_req_addr,
    input wire [8:0] rc_req_bytes,
    input wire rc_rsp_valid,
    input wire rc_rsp_ready,

    input wire wc_req_valid,
    input wire wc_req_ready,
    input wire [31:0] wc_req_addr,
    input wire [8:0] wc_req_bytes,
    input wire [23:0] wc_req_item,
    input wire wc_req_more,
    input wire wc_req_barrier,
    input wire wc_dat_valid,
    input wire wc_dat_ready,
    input wire [BUS_W-1:0] wc_dat_data,
    input wire wc_dat_last,
    input wire wc_ack_valid,

    input wire job_go,
    input wire [3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    input wire job_abort,
    input wire job_stop,
    input wire [NRC-1:0] job_rd_active,
    input wire wr_err_clear,
    input wire wr_busy,
    input wire wr_err_valid,
    input wire [27:0] wr_err_tag,
    input wire [31:0] wr_err_addr,
    input wire opt_fail,
    input wire [7:0] opt_code,
    input wire [3:0] opt_client,

    input wire [3:0] cur_op,
    input wire dfb_seen,
    input wire topk_seen,
    input wire pkt_seen,
    input wire upq_seen,
    input wire dnl_seen,
    input wire dnl_done,
    input wire dnl_fail,
    input wire [2:0] state,

    input wire res_fail,
    input wire [7:0] res_code,
    input wire [23:0] res_item,
    input wire res_bus,
    input wire res_write,
    input wire [3:0] res_client,
    input wire [31:0] res_addr
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"


  // Properties run from the second clock edge after a reset has been seen.
  // The simulation starts from random state, and a gated clock may have had
  // no edge during the reset itself, so earlier samples mean nothing.
  reg reset_seen;
  reg past_valid;

  initial begin
    reset_seen = 1'b0;
    past_valid = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
    end else begin
      past_valid <= reset_seen;
    end
  end

  // CHECKER STATE
  reg job_open;  // from job_go until its status write is accepted
  reg status_open;  // status write accepted, acknowledgement not yet seen
  reg status_acked;  // acknowledged, the entry not yet completed

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      status_open  <= 1'b0;
      status_acked <= 1'b0;
    end else begin
      if (job_go) job_open <= 1'b1;
      else if (wc_req_valid && wc_req_ready) job_open <= 1'b0;
      if (wc_req_valid && wc_req_ready) status_open <= 1'b1;
      else if (wc_ack_valid) status_open <= 1'b0;
      if (wc_ack_valid) status_acked <= 1'b1;
      else if (irq_set_done || irq_set_error) status_acked <= 1'b0;
    end
  end

  localparam [NRC-1:0] SELECT_CLIENTS = (1 << LDM_RC_CUR) | (1 << LDM_RC_SNAP) | (1 << LDM_RC_RES);
  localparam [NRC-1:0] ROW_CLIENTS = (1 << LDM_RC_OROW);
  localparam [NRC-1:0] STATE_CLIENTS = (1 << LDM_RC_OSTATE);
  localparam [NRC-1:0] LIST_CLIENTS = (1 << LDM_RC_BAG) | (1 << LDM_RC_GRAD);
  localparam [NRC-1:0] MERGE_CLIENTS = (1 << LDM_RC_SNAP) | (1 << LDM_RC_DNL);
  localparam [2:0] J_RUN = 3'd2;

  // The state word client is active only under Adagrad
  wire job_adagrad = (job_tdesc[LDM_TD_SHAPE*32+LDM_TD_OPT_LSB+:LDM_TD_OPT_W] == LDM_OPT_ADAGRAD);
  wire [NRC-1:0] update_clients = ROW_CLIENTS | (job_adagrad ? STATE_CLIENTS : {NRC{1'b0}});
  wire [NRC-1:0] backward_clients = update_clients | LIST_CLIENTS;

  // READ CLIENT
  a_rc_req_hold :
  assert property (@(posedge clk) disable iff (!past_valid)
      rc_req_valid && !rc_req_ready |=> rc_req_valid && $stable(
      rc_req_addr
  ) && $stable(
      rc_req_bytes
  ));
  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!past_valid) rc_rsp_valid |-> rc_rsp_ready);
  a_rc_req_shape :
  assert property (@(posedge clk) disable iff (!past_valid)
      rc_req_valid |-> (rc_req_addr[1:0] == 2'd0) &&
      ((rc_req_bytes == 9'd64) || (rc_req_bytes == 9'd4)));

  // WRITE CLIENT
  a_wc_req_hold :
  assert property (@(posedge clk) disable iff (!past_valid)
      wc_req_valid && !wc_req_ready |=> wc_req_valid && $stable(
      wc_req_addr
  ) && $stable(
      wc_req_bytes
  ) && $stable(
      wc_req_item
  ) && $stable(
      wc_req_more
  ) && $stable(
      wc_req_barrier
  ));
  a_wc_dat_hold :
  assert property (@(posedge clk) disable iff (!past_valid)
      wc_dat_valid && !wc_dat_ready |=> wc_dat_valid && $stable(
      wc_dat_data
  ) && $stable(
      wc_dat_last
  ));
  a_status_shape :
  assert property (@(posedge clk) disable iff (!past_valid)
      wc_req_valid |-> wc_req_barrier && !wc_req_more &&
      (wc_req_bytes == 9'd16) && (wc_req_addr[5:0] == 6'd48));

  // PUBLICATION ORDER
  a_status_after_writes :
  assert property (@(posedge clk) disable iff (!past_valid) $rose(
      wc_req_valid
  ) |-> !wr_busy);
  a_status_after_producer :
  assert property (@(posedge clk) disable iff (!past_valid)
      wc_req_valid && (cur_op == LDM_OP_SELECT_PACK) && dfb_seen |-> topk_seen && pkt_seen &&
      upq_seen);
  a_status_after_merge :
  assert property (@(posedge clk) disable iff (!past_valid)
      wc_req_valid && (cur_op == LDM_OP_MERGE) && job_open |-> dnl_seen && dfb_seen);
  // A failing decoder stops the merge datapath, which may still wait for entries.
  a_merge_stop :
  assert property (@(posedge clk) disable iff (!past_valid)
      (state == J_RUN) && (cur_op == LDM_OP_MERGE) && dnl_done && dnl_fail |=> job_stop);
  a_ack_expected :
  assert property (@(posedge clk) disable iff (!past_valid) wc_ack_valid |-> status_open);
  a_irq_after_ack :
  assert property (@(posedge clk) disable iff (!past_valid)
      irq_set_done || irq_set_error |-> status_acked && st_busy);
  a_irq_exclusive :
  assert property (@(posedge clk) disable iff (!past_valid) !(irq_set_done && irq_set_error));
  a_cons_step :
  assert property (@(posedge clk) disable iff (!past_valid) st_cmd_cons != $past(
      st_cmd_cons
  ) |-> (st_cmd_cons == $past(
      st_cmd_cons
  ) + 16'd1) && $past(
      status_acked
  ));

  // JOB SEQUENCE
  a_go_pulse :
  assert property (@(posedge clk) disable iff (!past_valid) job_go |=> !job_go);
  a_one_job :
  assert property (@(posedge clk) disable iff (!past_valid) job_go |-> !job_open && !status_open);
  a_go_clears_capture :
  assert property (@(posedge clk) disable iff (!past_valid) job_go |-> wr_err_clear);
  a_context_stable :
  assert property (@(posedge clk) disable iff (!past_valid) job_open && !job_go |-> $stable(
      job_op
  ) && $stable(
      job_desc
  ));
  a_stop_in_job :
  assert property (@(posedge clk) disable iff (!past_valid) job_stop |-> job_open);
  a_abort_in_job :
  assert property (@(posedge clk) disable iff (!past_valid) job_abort |-> job_open || job_go);
  a_no_client0 :
  assert property (@(posedge clk) disable iff (!past_valid) !job_rd_active[0]);
  a_select_clients :
  assert property (@(posedge clk) disable iff (!past_valid)
      job_go && (job_op == LDM_OP_SELECT_PACK) |-> job_rd_active == SELECT_CLIENTS);
  a_backward_clients :
  assert property (@(posedge clk) disable iff (!past_valid)
      job_go && (job_op == LDM_OP_BACKWARD) |-> job_rd_active == backward_clients);
  a_merge_clients :
  assert property (@(posedge clk) disable iff (!past_valid)
      job_go && (job_op == LDM_OP_MERGE) |-> job_rd_active == MERGE_CLIENTS);
  a_update_clients :
  assert property (@(posedge clk) disable iff (!past_valid)
      job_go && (job_op == LDM_OP_UPDATE) |-> job_rd_active == update_clients);
  a_active_in_job :
  assert property (@(posedge clk) disable iff (!past_valid) (job_rd_active != 0) |-> job_open || job_go);

  // ROW WRITE ERROR REPORT
  // In BACKWARD and UPDATE the status block names the write engine's capture
  // of a row or state word whatever failed before it. The capture is cleared
  // in the cycle after wr_err_clear, and the status block write fails only
  // after its request, so the request cycles see the job's own report.
  wire training = (cur_op == LDM_OP_BACKWARD) || (cur_op == LDM_OP_UPDATE);
  wire [3:0] wr_err_client = wr_err_tag[27:24];
  wire row_capture = wr_err_valid && !wr_err_clear &&
      ((wr_err_client == LDM_WC_OROW[3:0]) || (wr_err_client == LDM_WC_OSTATE[3:0]));
  wire held_report = (state == J_RUN) && training && !job_go && opt_fail &&
      (opt_code == LDM_ST_WRITE_ERROR);

  a_row_write_report :
  assert property (@(posedge clk) disable iff (!past_valid)
      wc_req_valid && training && row_capture |-> res_fail && res_bus && res_write &&
      (res_code == LDM_ST_WRITE_ERROR) && (res_client == wr_err_client) &&
      (res_item == wr_err_tag[23:0]) && (res_addr == wr_err_addr));
  a_row_write_kept :
  assert property (@(posedge clk) disable iff (!past_valid)
      (state == J_RUN) && training && res_write |=> res_write &&
      (res_code == LDM_ST_WRITE_ERROR) && $stable(
      res_item
  ) && $stable(
      res_addr
  ) && $stable(
      res_client
  ));
  a_held_client :
  assert property (@(posedge clk) disable iff (!past_valid)
      held_report |-> (opt_client == LDM_WC_OROW[3:0]) || (opt_client == LDM_WC_OSTATE[3:0]));
  // The optimizer's write requests carry a row number, so a capture of its
  // row or state word client holds zero in the top item bits.
  a_row_capture_item :
  assert property (@(posedge clk) disable iff (!past_valid)
      wr_err_valid && ((wr_err_client == LDM_WC_OROW[3:0]) || (wr_err_client == LDM_WC_OSTATE[3:0])) |->
      wr_err_tag[23:16] == 8'd0);
  // The optimizer reports a held row only once every write-back ahead of it is
  // acknowledged without error.
  a_held_alone :
  assert property (@(posedge clk) disable iff (!past_valid) held_report |-> !row_capture);
  a_held_report :
  assert property (@(posedge clk) disable iff (!past_valid)
      held_report && !row_capture && !res_write |=> res_fail && res_bus && res_write &&
      (res_code == LDM_ST_WRITE_ERROR) && (res_client == $past(
      opt_client
  )));

  // QUIESCENCE AND HALT
  a_no_start_stopped :
  assert property (@(posedge clk) disable iff (!past_valid) $rose(st_busy) |-> !$past(q_stopped));
  a_no_go_stopped :
  assert property (@(posedge clk) disable iff (!past_valid) job_go |-> !q_stopped);
  a_halted_idle :
  assert property (@(posedge clk) disable iff (!past_valid) st_halted |-> !st_busy);

  // STATUS OPCODE
  a_opcode_idle :
  assert property (@(posedge clk) disable iff (!past_valid) !st_live |-> st_op == 4'd0);

endmodule

bind ldm_cmd ldm_cmd_chk #(
    .BUS_W(BUS_W),
    .NRC  (NRC)
) u_ldm_cmd_chk (.*);
