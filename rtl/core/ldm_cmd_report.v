// Failure capture of the command processor: picks the report that fails the running job.
module ldm_cmd_report (
    // RUNNING JOB
    input wire [3:0] cur_op,
    input wire       job_go,
    input wire       wr_err_clear,

    // UNIT REPORTS
    input wire        idx_done,
    input wire        idx_fail,
    input wire [ 7:0] idx_code,
    input wire [23:0] idx_item,
    input wire [31:0] idx_addr,
    input wire        pool_done,
    input wire        pool_fail,
    input wire [ 7:0] pool_code,
    input wire [23:0] pool_item,
    input wire [31:0] pool_addr,
    input wire        dd_done,
    input wire        dd_fail,
    input wire [ 7:0] dd_code,
    input wire [23:0] dd_item,
    input wire        gr_fail,
    input wire        gr_stream,
    input wire        opt_fail,
    input wire [ 7:0] opt_code,
    input wire [23:0] opt_item,
    input wire [31:0] opt_addr,
    input wire [ 3:0] opt_client,
    input wire        dnl_done,
    input wire        dnl_fail,
    input wire [ 7:0] dnl_code,
    input wire [23:0] dnl_item,
    input wire [31:0] dnl_addr,
    input wire [ 3:0] dnl_client,
    input wire        dfb_done,
    input wire        dfb_fail,
    input wire [ 7:0] dfb_code,
    input wire [23:0] dfb_item,
    input wire [31:0] dfb_addr,
    input wire [ 3:0] dfb_client,
    input wire        topk_done,
    input wire        topk_fail,
    input wire [ 7:0] topk_code,
    input wire [23:0] topk_item,

    // WRITE ENGINE ERROR CAPTURE
    input wire        wr_err_valid,
    input wire [27:0] wr_err_tag,
    input wire [31:0] wr_err_addr,

    // CAPTURE
    output reg         cap_valid,
    output reg  [ 7:0] cap_code,
    output reg  [23:0] cap_item,
    output reg         cap_bus,
    output reg         cap_write,
    output reg  [ 3:0] cap_client,
    output reg  [31:0] cap_addr,
    output reg         cap_gradient,   // item and address follow with the accumulator's report
    output reg         cap_packet,     // status word 14 takes the decoder's reason code
    output reg         cap_row_write,  // a row or state word write error of BACKWARD or UPDATE
    output wire        stop_event
);

  `include "ldm_defs.vh"

  // REPORT TIMING
  // GATHER, SELECT_PACK and MERGE units report at their done. In BACKWARD and UPDATE
  // the fetcher and the optimizer hold their failure from the cycle it is
  // reported, so the job stops at once. The optimizer reports a read error or a
  // held row only once the rows ahead of the failing one are written back. Those
  // levels still show the previous job's failure in the job_go cycle.
  wire backward = (cur_op == LDM_OP_BACKWARD);
  wire training = backward || (cur_op == LDM_OP_UPDATE);

  wire idx_failed = idx_fail && (backward ? !job_go : idx_done);
  wire pool_failed = pool_done && pool_fail;
  wire dd_failed = dd_done && dd_fail;
  wire gr_failed = gr_fail && backward;
  wire opt_failed = opt_fail && training && !job_go;
  wire dnl_failed = dnl_done && dnl_fail;
  wire dfb_failed = dfb_done && dfb_fail;
  wire topk_failed = topk_done && topk_fail;
  wire wr_failed = wr_err_valid && !wr_err_clear;

  wire idx_bus = (idx_code == LDM_ST_READ_ERROR);
  wire pool_bus = (pool_code == LDM_ST_READ_ERROR) || (pool_code == LDM_ST_WRITE_ERROR);
  wire opt_held = (opt_code == LDM_ST_WRITE_ERROR);
  wire opt_bus = (opt_code == LDM_ST_READ_ERROR) || opt_held;
  wire dnl_bus = (dnl_code == LDM_ST_READ_ERROR);
  wire dfb_bus = (dfb_code == LDM_ST_READ_ERROR);

  // ROW WRITE ERRORS
  // A victim or row write-back issued before another failure can still fail
  // after it, so in BACKWARD and UPDATE its capture, or a held row that the
  // optimizer reaches, goes ahead of every other report.
  wire [LDM_CLIW-1:0] wr_err_client = wr_err_tag[LDM_TAGW-1:LDM_ITEMW];
  wire wr_row_client = (wr_err_client == LDM_WC_OROW[LDM_CLIW-1:0]) ||
      (wr_err_client == LDM_WC_OSTATE[LDM_CLIW-1:0]);
  wire wr_row_failed = wr_failed && training && wr_row_client;
  wire opt_held_failed = opt_failed && opt_held;

  wire bus_event = (idx_failed && idx_bus) || (pool_failed && pool_bus) || gr_failed ||
      (opt_failed && opt_bus) || (dnl_failed && dnl_bus) || (dfb_failed && dfb_bus) ||
      wr_failed;

  // A MERGE stops on every failure of the decoder, so that the merge datapath
  // does not wait for entries that will never come.
  assign stop_event = bus_event || dnl_failed;

  // REPORT SELECT
  // A row write error comes first, the write engine's capture ahead of a held
  // row. Then the units in job order, then the write engine's other captures.
  always @(*) begin
    cap_valid     = 1'b0;
    cap_code      = LDM_ST_OK;
    cap_item      = 24'd0;
    cap_bus       = 1'b0;
    cap_write     = 1'b0;
    cap_client    = 4'd0;
    cap_addr      = 32'd0;
    cap_gradient  = 1'b0;
    cap_packet    = 1'b0;
    cap_row_write = 1'b0;
    if (wr_row_failed) begin
      cap_valid     = 1'b1;
      cap_code      = LDM_ST_WRITE_ERROR;
      cap_item      = wr_err_tag[LDM_ITEMW-1:0];
      cap_bus       = 1'b1;
      cap_write     = 1'b1;
      cap_client    = wr_err_client;
      cap_addr      = wr_err_addr;
      cap_row_write = 1'b1;
    end else if (opt_held_failed) begin
      cap_valid     = 1'b1;
      cap_code      = LDM_ST_WRITE_ERROR;
      cap_item      = opt_item;
      cap_bus       = 1'b1;
      cap_write     = 1'b1;
      cap_client    = opt_client;
      cap_addr      = opt_addr;
      cap_row_write = 1'b1;
    end else if (idx_failed) begin
      cap_valid = 1'b1;
      cap_code  = idx_code;
      cap_item  = idx_item;
      if (idx_bus) begin
        cap_bus    = 1'b1;
        cap_client = LDM_RC_BAG[3:0];
        cap_addr   = idx_addr;
      end
    end else if (pool_failed) begin
      cap_valid = 1'b1;
      cap_code  = pool_code;
      cap_item  = pool_item;
      if (pool_code == LDM_ST_WRITE_ERROR) begin
        cap_bus    = 1'b1;
        cap_write  = 1'b1;
        cap_item   = wr_err_tag[LDM_ITEMW-1:0];
        cap_client = wr_err_tag[LDM_TAGW-1:LDM_ITEMW];
        cap_addr   = wr_err_addr;
      end else if (pool_code == LDM_ST_READ_ERROR) begin
        cap_bus    = 1'b1;
        cap_client = LDM_RC_ROW[3:0];
        cap_addr   = pool_addr;
      end
    end else if (gr_failed) begin
      cap_valid    = 1'b1;
      cap_code     = gr_stream ? LDM_ST_STREAM_ERROR : LDM_ST_READ_ERROR;
      cap_bus      = !gr_stream;
      cap_client   = gr_stream ? 4'd0 : LDM_RC_GRAD[3:0];
      cap_gradient = 1'b1;
    end else if (opt_failed) begin
      cap_valid = 1'b1;
      cap_code  = opt_code;
      cap_item  = opt_item;
      if (opt_bus) begin
        cap_bus    = 1'b1;
        cap_client = opt_client;
        cap_addr   = opt_addr;
      end
    end else if (dd_failed) begin
      cap_valid = 1'b1;
      cap_code  = dd_code;
      cap_item  = dd_item;
    end else if (dnl_failed) begin
      cap_valid  = 1'b1;
      cap_code   = dnl_code;
      cap_item   = dnl_item;
      cap_packet = (dnl_code == LDM_ST_BAD_PACKET);
      if (dnl_bus) begin
        cap_bus    = 1'b1;
        cap_client = dnl_client;
        cap_addr   = dnl_addr;
      end
    end else if (dfb_failed) begin
      cap_valid = 1'b1;
      cap_code  = dfb_code;
      cap_item  = dfb_item;
      if (dfb_bus) begin
        cap_bus    = 1'b1;
        cap_client = dfb_client;
        cap_addr   = dfb_addr;
      end
    end else if (topk_failed) begin
      cap_valid = 1'b1;
      cap_code  = topk_code;
      cap_item  = topk_item;
    end else if (wr_failed) begin
      cap_valid  = 1'b1;
      cap_code   = LDM_ST_WRITE_ERROR;
      cap_item   = wr_err_tag[LDM_ITEMW-1:0];
      cap_bus    = 1'b1;
      cap_write  = 1'b1;
      cap_client = wr_err_client;
      cap_addr   = wr_err_addr;
    end
  end

endmodule
