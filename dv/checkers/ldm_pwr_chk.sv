// Assertions on the Q-channel handshake and the clock gate enables.
module ldm_pwr_chk #(
    parameter integer NGATE = 13
) (
    input wire clk,
    input wire rst_n,
    input wire rg_sel,
    input wire regs_busy,
    input wire cmd_busy,
    input wire cmd_wake,
    input wire job_active,
    input wire idx_busy,
    input wire pool_busy,
    input wire gather_busy,
    input wire wr_busy,
    input wire dfb_busy,
    input wire topk_busy,
    input wire pkt_busy,
    input wire upq_busy,
    input wire gacc_busy,
    input wire opt_busy,
    input wire bus_busy,
    input wire qaccept_n,
    input wire qdeny,
    input wire qactive,
    input wire q_stopped,
    input wire qreq_n_sync,
    input wire busy,
    input wire [NGATE-1:0] gate_en
);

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

  // Q-CHANNEL
  a_accept_deny_exclusive :
  assert property (@(posedge clk) disable iff (!past_valid) !(!qaccept_n && qdeny));
  a_deny_after_request :
  assert property (@(posedge clk) disable iff (!past_valid) $rose(
      qdeny
  ) |-> $past(
      !qreq_n_sync && busy && qaccept_n
  ));
  a_deny_held :
  assert property (@(posedge clk) disable iff (!past_valid) qdeny && !qreq_n_sync |=> qdeny);
  a_deny_released :
  assert property (@(posedge clk) disable iff (!past_valid) $fell(qdeny) |-> $past(qreq_n_sync));
  a_accept_after_request :
  assert property (@(posedge clk) disable iff (!past_valid) $fell(
      qaccept_n
  ) |-> $past(
      !qreq_n_sync && !busy && !qdeny
  ));
  a_accept_held :
  assert property (@(posedge clk) disable iff (!past_valid) !qaccept_n && !qreq_n_sync |=> !qaccept_n);
  a_accept_released :
  assert property (@(posedge clk) disable iff (!past_valid) $rose(
      qaccept_n
  ) |-> $past(
      qreq_n_sync
  ));
  a_stopped_state :
  assert property (@(posedge clk) disable iff (!past_valid) q_stopped == !qaccept_n);
  a_active_registered :
  assert property (@(posedge clk) disable iff (!past_valid) qactive == $past(busy));
  // Sampled on the falling edge, after the asynchronous reset has settled.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_outputs :
  assert property (@(negedge clk) !rst_n && reset_seen |-> qaccept_n && !qdeny && !qactive);
  /* verilator lint_on SYNCASYNCNET */

  // GATE ENABLES
  a_regs_gate :
  assert property (@(posedge clk) disable iff (!past_valid) rg_sel || regs_busy |-> gate_en[0]);
  a_cmd_gate :
  assert property (@(posedge clk) disable iff (!past_valid) cmd_busy || cmd_wake |-> gate_en[1]);
  a_idx_gate :
  assert property (@(posedge clk) disable iff (!past_valid) idx_busy || job_active |-> gate_en[2]);
  a_pool_gate :
  assert property (@(posedge clk) disable iff (!past_valid) pool_busy || job_active |-> gate_en[3]);
  a_gather_gate :
  assert property (@(posedge clk) disable iff (!past_valid) gather_busy || job_active || cmd_busy |-> gate_en[4]);
  a_wr_gate :
  assert property (@(posedge clk) disable iff (!past_valid) wr_busy || job_active |-> gate_en[5]);
  a_bus_gate :
  assert property (@(posedge clk) disable iff (!past_valid)
      bus_busy || gather_busy || wr_busy |-> gate_en[6]);
  a_dfb_gate :
  assert property (@(posedge clk) disable iff (!past_valid) dfb_busy || job_active |-> gate_en[7]);
  a_topk_gate :
  assert property (@(posedge clk) disable iff (!past_valid) topk_busy || job_active |-> gate_en[8]);
  a_pkt_gate :
  assert property (@(posedge clk) disable iff (!past_valid) pkt_busy || job_active |-> gate_en[9]);
  a_upq_gate :
  assert property (@(posedge clk) disable iff (!past_valid) upq_busy || job_active |-> gate_en[10]);
  a_gacc_gate :
  assert property (@(posedge clk) disable iff (!past_valid) gacc_busy || job_active |-> gate_en[11]);
  a_opt_gate :
  assert property (@(posedge clk) disable iff (!past_valid) opt_busy || job_active |-> gate_en[12]);

endmodule

bind ldm_pwr ldm_pwr_chk #(.NGATE(NGATE)) u_ldm_pwr_chk (.*);
