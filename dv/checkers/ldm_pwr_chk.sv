// Assertions on the Q-channel handshake and the clock gate enables.
module ldm_pwr_chk #(
    parameter integer NGATE = 14
) (
    input wire clk,
    input wire rst_n,
    input wire rg_sel,
    input wire regs_busy,
    input wire cmd_busy,
    input wire cmd_wake,
    input wire job_active,
    input wire job_live,
    input wire [3:0] live_op,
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
    input wire dnl_busy,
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
  // A job that a doorbell asks for while stopped waits until QREQn rises.
  a_stopped_quiet :
  assert property (@(posedge clk) disable iff (!past_valid)
      q_stopped |-> !(job_active || cmd_busy || gather_busy || wr_busy || bus_busy || dnl_busy));
  a_active_registered :
  assert property (@(posedge clk) disable iff (!past_valid) qactive == $past(busy));
  // Sampled on the falling edge, after the asynchronous reset has settled.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_outputs :
  assert property (@(negedge clk) !rst_n && reset_seen |-> qaccept_n && !qdeny && !qactive);
  /* verilator lint_on SYNCASYNCNET */

  // GATE ORDER
  localparam integer G_REGS = 0;
  localparam integer G_CMD = 1;
  localparam integer G_IDX = 2;
  localparam integer G_POOL = 3;
  localparam integer G_GATHER = 4;
  localparam integer G_WR = 5;
  localparam integer G_BUS = 6;
  localparam integer G_DFB = 7;
  localparam integer G_TOPK = 8;
  localparam integer G_PKT = 9;
  localparam integer G_UPQ = 10;
  localparam integer G_GACC = 11;
  localparam integer G_OPT = 12;
  localparam integer G_DNL = 13;

  // UNITS OF EACH JOB
  `include "ldm_defs.vh"

  function automatic [NGATE-1:0] job_units(input [3:0] op);
    begin
      job_units = {NGATE{1'b0}};
      case (op)
        LDM_OP_GATHER: begin
          job_units[G_IDX]  = 1'b1;
          job_units[G_POOL] = 1'b1;
        end
        LDM_OP_BACKWARD, LDM_OP_UPDATE: begin
          job_units[G_IDX]  = 1'b1;
          job_units[G_GACC] = 1'b1;
          job_units[G_OPT]  = 1'b1;
        end
        LDM_OP_SELECT_PACK: begin
          job_units[G_DFB]  = 1'b1;
          job_units[G_TOPK] = 1'b1;
          job_units[G_PKT]  = 1'b1;
          job_units[G_UPQ]  = 1'b1;
        end
        LDM_OP_MERGE: begin
          job_units[G_DFB] = 1'b1;
          job_units[G_DNL] = 1'b1;
        end
        default: job_units = {NGATE{1'b0}};
      endcase
    end
  endfunction

  // Gates that follow their own wake-up terms in every job
  reg [NGATE-1:0] shared_gates;
  reg [NGATE-1:0] unit_busy;

  always @* begin
    shared_gates           = {NGATE{1'b0}};
    shared_gates[G_REGS]   = 1'b1;
    shared_gates[G_CMD]    = 1'b1;
    shared_gates[G_GATHER] = 1'b1;
    shared_gates[G_WR]     = 1'b1;
    shared_gates[G_BUS]    = 1'b1;
  end

  always @* begin
    unit_busy         = {NGATE{1'b0}};
    unit_busy[G_IDX]  = idx_busy;
    unit_busy[G_POOL] = pool_busy;
    unit_busy[G_DFB]  = dfb_busy;
    unit_busy[G_TOPK] = topk_busy;
    unit_busy[G_PKT]  = pkt_busy;
    unit_busy[G_UPQ]  = upq_busy;
    unit_busy[G_GACC] = gacc_busy;
    unit_busy[G_OPT]  = opt_busy;
    unit_busy[G_DNL]  = dnl_busy;
  end

  wire [NGATE-1:0] used_units = job_live ? job_units(live_op) : {NGATE{1'b0}};
  wire [NGATE-1:0] unused_units = job_live ? ~job_units(live_op) & ~shared_gates : {NGATE{1'b0}};

  // GATE ENABLES
  a_regs_gate :
  assert property (@(posedge clk) disable iff (!past_valid) rg_sel || regs_busy |-> gate_en[G_REGS]);
  a_cmd_gate :
  assert property (@(posedge clk) disable iff (!past_valid) cmd_busy || cmd_wake |-> gate_en[G_CMD]);
  a_gather_gate :
  assert property (@(posedge clk) disable iff (!past_valid)
      gather_busy || job_active || cmd_busy |-> gate_en[G_GATHER]);
  a_wr_gate :
  assert property (@(posedge clk) disable iff (!past_valid) wr_busy || job_active |-> gate_en[G_WR]);
  a_bus_gate :
  assert property (@(posedge clk) disable iff (!past_valid)
      bus_busy || gather_busy || wr_busy |-> gate_en[G_BUS]);

  // A job unit runs while it is busy and while a job that uses it runs.
  a_job_gate_open :
  assert property (@(posedge clk) disable iff (!past_valid)
      ((unit_busy | used_units) & ~gate_en) == {NGATE{1'b0}});

  // A unit that the running job does not use is clocked only while it is busy,
  // and only the pooling unit can be. Its busy includes the LB pooled-vector
  // port, which finishes a packet cut by a failed GATHER during later jobs.
  a_unused_gate_closed :
  assert property (@(posedge clk) disable iff (!past_valid)
      (unused_units & gate_en & ~unit_busy) == {NGATE{1'b0}});
  a_unused_unit_idle :
  assert property (@(posedge clk) disable iff (!past_valid)
      (unused_units & unit_busy & ~(NGATE'(1) << G_POOL)) == {NGATE{1'b0}});

  // The decoder's busy holds the domain on like a running job.
  a_busy_decoder :
  assert property (@(posedge clk) disable iff (!past_valid) dnl_busy |-> busy);

  // Outside a job a job unit runs only while it is busy.
  a_idle_gate_closed :
  assert property (@(posedge clk) disable iff (!past_valid)
      !job_live |-> (gate_en & ~shared_gates & ~unit_busy) == {NGATE{1'b0}});

endmodule

bind ldm_pwr ldm_pwr_chk #(.NGATE(NGATE)) u_ldm_pwr_chk (.*);
