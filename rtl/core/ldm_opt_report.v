// Optimizer job state: stop, first failure and the report to the command processor.
module ldm_opt_report (
    input wire clk,
    input wire rst_n,

    input  wire        go,
    input  wire        job_stop,
    input  wire [31:0] cfg_state,
    input  wire        finish,
    input  wire        free_good,
    input  wire        free_cut,   // a row whose read failed left its entry
    input  wire        read_cut,   // a row whose read failed reached the decision
    output reg         active,
    output wire        halt,
    output wire        wb_halt,

    // FAILURE SOURCES
    input wire        row_rsp_bad,
    input wire [15:0] rsp_row_row,
    input wire [31:0] rsp_row_addr,
    input wire        state_rsp_bad,
    input wire [15:0] rsp_state_row,
    input wire        row_ack_valid,
    input wire        row_ack_err,
    input wire [15:0] row_ack_row,
    input wire [31:0] row_ack_addr,
    input wire        state_ack_valid,
    input wire        state_ack_err,
    input wire [15:0] state_ack_row,

    // REPORT
    output reg        opt_done,
    output reg        opt_fail,
    output reg [ 7:0] opt_code,
    output reg [23:0] opt_item,
    output reg [31:0] opt_addr,
    output reg [ 3:0] opt_client,
    output reg [15:0] opt_count    // rows written back without error
);

  `include "ldm_defs.vh"

  // STOP AND FAILURE
  // After a stop, rows already decided are written back and no further row is
  // decided. A read error stops new reads at once and the failing row ends the
  // decisions. Its report waits until that row leaves its entry, when every row
  // ahead of it has been acknowledged, because the stop that the command
  // processor raises for it makes the write engine drop write-backs not yet
  // issued.
  reg fail_q;
  reg stopped_q;
  reg write_fail_q;
  reg cut_q;

  assign halt    = stopped_q || job_stop || fail_q;
  assign wb_halt = stopped_q || job_stop || write_fail_q || cut_q;

  // FAILURE CAPTURE
  // The first bus error of the job is reported with its row and request address.
  reg err_now;
  reg [7:0] err_code;
  reg [23:0] err_item;
  reg [31:0] err_addr;
  reg [3:0] err_client;

  // State error address
  // A read error of the state row outranks a write ack error, so its row is
  // chosen first. The upper address bits are picked by the carry of the 16-bit
  // row sum to keep the adder off the end of the ack FIFO read.
  wire [15:0] err_state_row = state_rsp_bad ? rsp_state_row : state_ack_row;
  wire [16:0] err_state_sum = {1'b0, cfg_state[17:2]} + {1'b0, err_state_row};
  wire [13:0] cfg_state_next = cfg_state[31:18] + 14'd1;
  wire [31:0] err_state_addr = {
    err_state_sum[16] ? cfg_state_next : cfg_state[31:18], err_state_sum[15:0], cfg_state[1:0]
  };

  always @* begin
    err_now    = 1'b0;
    err_code   = LDM_ST_READ_ERROR;
    err_item   = 24'd0;
    err_addr   = 32'd0;
    err_client = 4'd0;
    if (state_ack_valid && state_ack_err) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_WRITE_ERROR;
      err_item   = {8'd0, state_ack_row};
      err_addr   = err_state_addr;
      err_client = LDM_WC_OSTATE[3:0];
    end
    if (row_ack_valid && row_ack_err) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_WRITE_ERROR;
      err_item   = {8'd0, row_ack_row};
      err_addr   = row_ack_addr;
      err_client = LDM_WC_OROW[3:0];
    end
    if (state_rsp_bad) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_READ_ERROR;
      err_item   = {8'd0, rsp_state_row};
      err_addr   = err_state_addr;
      err_client = LDM_RC_OSTATE[3:0];
    end
    if (row_rsp_bad) begin
      err_now    = 1'b1;
      err_code   = LDM_ST_READ_ERROR;
      err_item   = {8'd0, rsp_row_row};
      err_addr   = rsp_row_addr;
      err_client = LDM_RC_OROW[3:0];
    end
  end

  // JOB STATE AND REPORT
  wire finished = active && finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_fail_q <= 1'b0;
      cut_q        <= 1'b0;
    end else if (go) begin
      write_fail_q <= 1'b0;
      cut_q        <= 1'b0;
    end else begin
      if ((row_ack_valid && row_ack_err) || (state_ack_valid && state_ack_err))
        write_fail_q <= 1'b1;
      if (read_cut) cut_q <= 1'b1;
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
      opt_count  <= 16'd0;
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
      opt_count  <= 16'd0;
    end else begin
      opt_done <= finished;
      if (finished) active <= 1'b0;
      if (active && job_stop) stopped_q <= 1'b1;
      if (free_good) opt_count <= opt_count + 16'd1;
      if (err_now && !fail_q) begin
        fail_q     <= 1'b1;
        opt_fail   <= err_code == LDM_ST_WRITE_ERROR;
        opt_code   <= err_code;
        opt_item   <= err_item;
        opt_addr   <= err_addr;
        opt_client <= err_client;
      end
      if (free_cut) opt_fail <= 1'b1;
    end
  end

endmodule
