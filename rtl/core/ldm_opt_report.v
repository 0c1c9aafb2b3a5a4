// Optimizer job state: stop, first failure and the report to the command processor.
module ldm_opt_report #(
    parameter integer HELD_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire go,
    input wire go_update,  // the job that go starts is an UPDATE
    input wire job_stop,
    input wire job_abort,
    input wire [31:0] cfg_state,
    input wire finish,
    input wire free_cut,  // a row whose read failed or that is held left its entry
    input wire read_cut,  // such a row reached the decision
    input wire cut_row_err,  // that row's own read failed, not only its state word
    input wire cut_held,
    input wire cut_held_state,  // only the held row's state word had failed
    input wire [HELD_W-1:0] cut_held_index,
    input wire [15:0] cut_row,
    input wire [31:0] cut_addr,
    input wire held_reach,  // a held row takes an entry
    output wire held_clear,  // the held row is reported and leaves the table
    output reg [HELD_W-1:0] held_clear_index,
    output reg active,
    output wire halt,
    output wire wb_halt,
    output wire row_stop,  // no further row write-back starts

    // FAILURE SOURCES
    input wire row_rsp_bad,
    input wire state_rsp_bad,
    input wire row_ack_valid,
    input wire row_ack_err,
    input wire row_ack_drop,
    input wire state_ack_valid,
    input wire state_ack_err,
    input wire state_ack_drop,

    // REPORT
    output reg        opt_done,
    output reg        opt_fail,
    output reg [ 7:0] opt_code,
    output reg [23:0] opt_item,
    output reg [31:0] opt_addr,
    output reg [ 3:0] opt_client
);

  `include "ldm_defs.vh"

  // STOP AND FAILURE
  // After a stop, a write error or an UPDATE abort no further row is decided
  // and no further row write-back starts, and a row whose write-back has
  // started completes. A stop and an UPDATE abort also end the reads. The
  // stop of the write-backs takes an error acknowledged in this cycle as
  // well, because the next row may leave in that cycle. A read error stops
  // new reads at once and the failing row ends the decisions, while the rows
  // ahead of it are still written back. Its report waits until that row
  // leaves its entry, when every row ahead of it has been acknowledged,
  // because the stop that the command processor raises for it makes the
  // write engine drop write-backs not yet issued.
  reg  fail_q;
  reg  stopped_q;
  reg  write_fail_q;
  reg  cut_q;
  reg  update_q;

  wire write_bad;
  wire abort_stop = update_q && job_abort;

  assign halt      = stopped_q || job_stop || fail_q || abort_stop;
  assign wb_halt   = stopped_q || job_stop || write_fail_q || cut_q || abort_stop;
  assign row_stop  = stopped_q || job_stop || write_fail_q || write_bad || abort_stop;

  // FAILURE CAPTURE
  // A read error is taken when the decision reaches its row rather than when
  // its response arrives, because row and state word responses return on
  // separate clients and a later row can fail first. The decision visits rows
  // in entry order, so the first cut is the row where the write-backs stop. A
  // held row cuts in the same way and stops the reads from its allocation on.
  // A write error only halts the unit. Its report is the write engine's capture
  // of the failing burst, which reaches the command processor first. A request
  // that the write engine dropped follows a stop and is no write error.
  wire row_write_bad = row_ack_valid && row_ack_err && !row_ack_drop;
  wire state_write_bad = state_ack_valid && state_ack_err && !state_ack_drop;
  assign write_bad = row_write_bad || state_write_bad;
  wire read_bad = row_rsp_bad || state_rsp_bad;

  // State error address
  // The upper address bits are picked by the carry of the 16-bit row sum.
  wire [16:0] err_state_sum = {1'b0, cfg_state[17:2]} + {1'b0, cut_row};
  wire [13:0] cfg_state_next = cfg_state[31:18] + 14'd1;
  wire [31:0] err_state_addr = {
    err_state_sum[16] ? cfg_state_next : cfg_state[31:18], err_state_sum[15:0], cfg_state[1:0]
  };

  wire cut_row_addr = cut_held ? !cut_held_state : cut_row_err;
  wire [31:0] read_addr = cut_row_addr ? cut_addr : err_state_addr;
  reg [3:0] read_client;

  always @* begin
    if (cut_held) read_client = cut_held_state ? LDM_WC_OSTATE[3:0] : LDM_WC_OROW[3:0];
    else read_client = cut_row_err ? LDM_RC_OROW[3:0] : LDM_RC_OSTATE[3:0];
  end

  // A held row is reported only when no write-back of the job has failed,
  // and the first cut alone is ever reported.
  reg  cut_held_q;
  reg  cut_left_q;  // the first cut has left its entry
  wire raise = free_cut && !cut_left_q && !abort_stop && !(cut_held_q && write_fail_q);

  assign held_clear = raise && cut_held_q;

  // JOB STATE AND REPORT
  wire finished = active && finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_fail_q     <= 1'b0;
      cut_q            <= 1'b0;
      cut_held_q       <= 1'b0;
      cut_left_q       <= 1'b0;
      update_q         <= 1'b0;
      held_clear_index <= {HELD_W{1'b0}};
    end else if (go) begin
      write_fail_q <= 1'b0;
      cut_q        <= 1'b0;
      cut_held_q   <= 1'b0;
      cut_left_q   <= 1'b0;
      update_q     <= go_update;
    end else begin
      if (write_bad) write_fail_q <= 1'b1;
      if (read_cut) cut_q <= 1'b1;
      if (read_cut && !cut_q) begin
        cut_held_q       <= cut_held;
        held_clear_index <= cut_held_index;
      end
      if (free_cut) cut_left_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      fail_q     <= 1'b0;
      stopped_q  <= 1'b0;
      opt_done   <= 1'b0;
      opt_fail   <= 1'b0;
      opt_code   <= LDM_ST_OK;
      opt_item   <= 24'd0;
      opt_addr   <= 32'd0;
      opt_client <= 4'd0;
    end else if (go) begin
      active     <= 1'b1;
      fail_q     <= 1'b0;
      stopped_q  <= 1'b0;
      opt_done   <= 1'b0;
      opt_fail   <= 1'b0;
      opt_code   <= LDM_ST_OK;
      opt_item   <= 24'd0;
      opt_addr   <= 32'd0;
      opt_client <= 4'd0;
    end else begin
      opt_done <= finished;
      if (finished) active <= 1'b0;
      if (active && job_stop) stopped_q <= 1'b1;
      if (read_bad || write_bad || held_reach) fail_q <= 1'b1;
      if (read_cut && !cut_q) begin
        opt_code   <= cut_held ? LDM_ST_WRITE_ERROR : LDM_ST_READ_ERROR;
        opt_item   <= {8'd0, cut_row};
        opt_addr   <= read_addr;
        opt_client <= read_client;
      end
      // An UPDATE abort may have dropped rows ahead of the failing one, so the
      // job then ends as aborted and the cut row is not reported.
      if (raise) opt_fail <= 1'b1;
    end
  end

endmodule
