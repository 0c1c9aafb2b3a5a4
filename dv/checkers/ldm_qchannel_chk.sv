// Bound checker for the Q-channel against the command processor's job state.
module ldm_qchannel_chk (
    input logic clk,
    input logic rst_n,
    input logic qreq_n,
    input logic qaccept_n,
    input logic qdeny,
    input logic qactive,
    input logic q_stopped,
    input logic st_busy,
    input logic cmd_busy,
    input logic job_go,
    input logic st_pending,
    input logic st_halted,
    input logic st_flush,
    input logic irq_pending,
    input logic dd_slots_busy,
    input logic gather_busy,
    input logic wr_busy,
    input logic bus_busy,
    input logic dnl_busy
);

  // Checks start one edge after reset, because the state is random before it.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

  wire engine_busy = st_busy | cmd_busy | st_pending | gather_busy | wr_busy | bus_busy |
      dd_slots_busy | st_halted | st_flush | irq_pending | dnl_busy;

  // PROPERTIES
  answer_once :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) qaccept_n || !qdeny);
  stop_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) q_stopped == !qaccept_n);
  stopped_no_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      !qaccept_n |-> !st_busy && !cmd_busy && !job_go);
  accept_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      !qaccept_n && $past(qaccept_n) |-> $past(!engine_busy));
  flush_active :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) st_flush |=> qactive);
  flush_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) !qaccept_n |-> !st_flush);
  accept_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      !qaccept_n && $past(qaccept_n) |-> $past(!qreq_n, 3));

endmodule

bind ldm_core ldm_qchannel_chk u_ldm_qchannel_chk (.*);
