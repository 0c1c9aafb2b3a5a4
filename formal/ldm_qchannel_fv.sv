// Formal composition of the command processor and the Q-channel of the power controller.
module ldm_qchannel_fv #(
    parameter integer BUS_W = 32  // 64 sets the LB gradient stream flag free to rise
) (
    input logic clk,
    input logic rst_n,
    input logic qreq_n,
    // A port, because left undriven the clear of the flush flag was folded away
    input logic cfg_flush_end
);

  `include "ldm_defs.vh"

  // Busy inputs from the other units, free in every cycle
  logic gather_busy;
  logic wr_busy;
  logic bus_busy;
  logic slots_busy;
  logic dnl_busy;
  logic irq_pending;
  logic cfg_doorbell;
  logic cfg_abort;
  logic cfg_resume;

  // COMMAND PROCESSOR AND POWER CONTROLLER
  logic cmd_busy;
  logic st_busy;
  logic st_halted;
  logic st_pending;
  logic st_flush;
  logic job_go;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  logic q_stopped;

  // Every other input of both units is left open, so it is free.
  ldm_cmd #(
      .BUS_W(BUS_W),
      .NRC  (LDM_NRC)
  ) u_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_abort    (cfg_abort),
      .cfg_resume   (cfg_resume),
      .cfg_flush_end(cfg_flush_end),
      .q_stopped    (q_stopped),
      .st_busy      (st_busy),
      .st_halted    (st_halted),
      .st_flush     (st_flush),
      .st_pending   (st_pending),
      .job_go       (job_go),
      .cmd_busy     (cmd_busy)
  );

  ldm_pwr u_pwr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_busy   (cmd_busy),
      .cmd_wake   (cfg_doorbell | cfg_abort | cfg_resume | cfg_flush_end | st_pending),
      .job_active (st_busy),
      .gather_busy(gather_busy),
      .wr_busy    (wr_busy),
      .bus_busy   (bus_busy),
      .st_halted  (st_halted),
      .st_flush   (st_flush),
      .st_pending (st_pending),
      .irq_pending(irq_pending),
      .slots_busy (slots_busy),
      .dnl_busy   (dnl_busy),
      .qreq_n     (qreq_n),
      .qaccept_n  (qaccept_n),
      .qdeny      (qdeny),
      .qactive    (qactive),
      .q_stopped  (q_stopped)
  );

  // RESET
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb begin
    if (start) assume (!rst_n && qreq_n);
    else assume (rst_n);
  end

  // ENGINE BUSY
  // The engine's busy terms of the specification, taken from the ports.
  wire engine_busy = st_busy | cmd_busy | st_pending | gather_busy | wr_busy | bus_busy |
      slots_busy | st_halted | st_flush | irq_pending | dnl_busy;

  logic busy_q;
  logic flush_q;
  logic accept_q;
  logic qreq_n_q;
  logic qreq_n_qq;
  logic qreq_n_qqq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      flush_q   <= 1'b0;
      accept_q  <= 1'b0;
      qreq_n_q  <= 1'b1;
      qreq_n_qq <= 1'b1;
      qreq_n_qqq <= 1'b1;
    end else begin
      busy_q    <= engine_busy;
      flush_q   <= st_flush;
      accept_q  <= !qaccept_n;
      qreq_n_q  <= qreq_n;
      qreq_n_qq <= qreq_n_q;
      qreq_n_qqq <= qreq_n_qq;
    end
  end

  // INDUCTION INVARIANTS
  // The Q-channel outputs follow its state, the environment's copies of the
  // request follow the synchronizer, and the fence poller and its reads run
  // only inside a FENCE job.
  localparam logic [2:0] JOB_FENCE = 3'd3;
  localparam logic [2:0] FETCH_POLL = 3'd5;
  localparam logic [1:0] FENCE_READ = 2'd1;
  localparam logic [1:0] Q_STOPPED = 2'd1;
  localparam logic [1:0] Q_DENIED = 2'd2;
  localparam logic [1:0] Q_INVALID = 2'd3;

  always_comb begin
    if (!start && u_cmd.state != JOB_FENCE) begin
      ap_inv_fence_idle : assert (!u_cmd.u_fence.waiting && !u_cmd.poll_start &&
          !u_cmd.fence_start && u_cmd.u_fetch.state != FETCH_POLL);
    end
    if (!start) begin
      ap_inv_q_state : assert (u_pwr.q_state != Q_INVALID &&
          qaccept_n == (u_pwr.q_state != Q_STOPPED) && qdeny == (u_pwr.q_state == Q_DENIED));
      ap_inv_q_sync : assert (u_pwr.u_qreq_sync.stage == {qreq_n_qq, qreq_n_q} &&
          busy_q == qactive);
    end
    if (!start && u_cmd.u_fetch.state == FETCH_POLL) begin
      ap_inv_poll_read : assert (u_cmd.u_fence.state == FENCE_READ && !u_cmd.poll_start);
    end
  end

  // PROPERTIES
  // An accept is decided one cycle before it shows, on the synchronized
  // request, which is three cycles behind the port.
  always_comb begin
    if (!start) begin
      ap_answer_once : assert (qaccept_n || !qdeny);
      ap_stop_flag : assert (q_stopped == !qaccept_n);
      if (!qaccept_n && !accept_q) ap_accept_idle : assert (!busy_q && !qreq_n_qqq);
      if (!qaccept_n) begin
        ap_stopped_no_job : assert (!st_busy && !cmd_busy);
        ap_stopped_no_go : assert (!job_go);
        ap_stopped_no_flush : assert (!st_flush);
      end
      if (flush_q) ap_flush_active : assert (qactive);
    end
  end

  // REACHABILITY
  // A job runs, the engine is denied and is stopped, also after a job.
  logic job_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_seen <= 1'b0;
    else if (st_busy) job_seen <= 1'b1;
  end

  always_comb begin
    if (!start) begin
      cp_job : cover (st_busy);
      cp_deny : cover (qdeny);
      cp_stopped_after_job : cover (job_seen && !qaccept_n);
    end
  end

  // With the LB bus a failed BACKWARD sets the flush, a request meets it and
  // the engine stops once software has ended it.
  generate
    if (BUS_W != 32) begin : g_flush_reach
      logic flush_seen;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) flush_seen <= 1'b0;
        else if (st_flush) flush_seen <= 1'b1;
      end

      always_comb begin
        if (!start) begin
          cp_flush_deny : cover (st_flush && qdeny);
          cp_stopped_after_flush : cover (flush_seen && !qaccept_n);
        end
      end
    end
  endgenerate

endmodule
