// Optimizer held rows: failed write-backs that no job has reported yet, kept across jobs.
module ldm_opt_held #(
    parameter integer NHELD  = 8,
    parameter integer HELD_W = 3,
    parameter integer NPEND  = 8   // failed write-backs of one job, at most the window
) (
    input wire clk,
    input wire rst_n,

    input wire go,
    input wire cfg_adagrad,

    // LOOKUP OF A READ-OUT
    input  wire [       7:0] look_slot,
    input  wire [      15:0] look_row,
    output wire              look_hit,
    output reg  [HELD_W-1:0] look_index,
    output wire              look_state,  // only the state word had failed

    // HELD ROW REPORTED
    input wire              clear_valid,
    input wire [HELD_W-1:0] clear_index,

    // WRITE-BACKS OF THE JOB ACKNOWLEDGED WITH AN ERROR
    input wire        fail_valid,
    input wire [ 7:0] fail_slot,
    input wire [15:0] fail_row,
    input wire        fail_row_err,   // the row request failed, else only the state word
    input wire        fail_state_err,

    // WRITE ENGINE CAPTURE
    input wire        wr_err_valid,
    input wire [27:0] wr_err_tag,
    input wire [15:0] wr_err_count,

    // JOB END
    input  wire            drain,      // every entry of the job has left
    output wire            settled,
    output reg  [HELD_W:0] held_count
);

  `include "ldm_defs.vh"

  localparam integer PEND_W = $clog2(NPEND + 1);
  localparam integer PIDX_W = $clog2(NPEND);
  localparam integer ERRS_W = PEND_W + 1;
  localparam [PEND_W-1:0] PEND_ONE = 1;

  integer             k;

  // TABLE
  reg     [NHELD-1:0] held_valid;
  reg     [NHELD-1:0] held_state;
  reg     [      7:0] held_slot  [0:NHELD-1];
  reg     [     15:0] held_row   [0:NHELD-1];

  // LOOKUP
  // Slot and row are both compared, so an entry matches only the row that
  // failed in that slot.
  reg     [NHELD-1:0] look_match;

  always @* begin
    look_index = {HELD_W{1'b0}};
    for (k = 0; k < NHELD; k = k + 1) begin
      look_match[k] = held_valid[k] && (held_slot[k] == look_slot) && (held_row[k] == look_row);
      if (look_match[k]) look_index = k[HELD_W-1:0];
    end
  end

  assign look_hit   = |look_match;
  assign look_state = held_state[look_index];

  // FAILED WRITE-BACKS OF THE JOB
  // The write engine drops every request that it selects after the stop, and
  // acknowledges it as failed although memory is untouched. The optimizer's
  // requests are selected in the order they are made, so the dropped ones are
  // the last of the job, and the engine's count of requests that met a bus
  // error tells how many they are once every acknowledgement is in.
  reg [7:0] pend_slot[0:NPEND-1];
  reg [15:0] pend_row[0:NPEND-1];
  reg [NPEND-1:0] pend_row_err;
  reg [PEND_W-1:0] pend_count;
  reg [ERRS_W-1:0] pend_errs;  // failed requests of the listed write-backs
  reg [PEND_W-1:0] drain_ptr;

  wire [ERRS_W-1:0] bus_errs = (wr_err_count > {{(16 - ERRS_W) {1'b0}}, pend_errs}) ?
      pend_errs : wr_err_count[ERRS_W-1:0];
  wire [ERRS_W-1:0] drop_reqs = pend_errs - bus_errs;
  wire [ERRS_W-1:0] drop_units = cfg_adagrad ? (drop_reqs >> 1) : drop_reqs;
  wire [PEND_W-1:0] keep = ({1'b0, pend_count} > drop_units) ?
      pend_count - drop_units[PEND_W-1:0] : {PEND_W{1'b0}};

  assign settled = (drain_ptr == keep);

  // The write engine's first capture of the job is the reported row, which
  // the recovery restores, so it is not held.
  wire [3:0] tag_client = wr_err_tag[LDM_TAGW-1:LDM_ITEMW];
  wire [PIDX_W-1:0] drain_index = drain_ptr[PIDX_W-1:0];
  wire [PIDX_W-1:0] pend_index = pend_count[PIDX_W-1:0];
  wire              reported = wr_err_valid &&
      ((tag_client == LDM_WC_OROW[3:0]) || (tag_client == LDM_WC_OSTATE[3:0])) &&
      (wr_err_tag[LDM_ITEMW-1:0] == {8'd0, pend_row[drain_index]});
  wire drain_step = drain && !settled;
  wire insert = drain_step && !reported;

  // Free way for an insertion
  reg [HELD_W-1:0] free_index;

  always @* begin
    free_index = {HELD_W{1'b0}};
    for (k = NHELD - 1; k >= 0; k = k - 1) begin
      if (!held_valid[k]) free_index = k[HELD_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_count   <= {PEND_W{1'b0}};
      pend_errs    <= {ERRS_W{1'b0}};
      pend_row_err <= {NPEND{1'b0}};
      drain_ptr    <= {PEND_W{1'b0}};
    end else if (go) begin
      pend_count <= {PEND_W{1'b0}};
      pend_errs  <= {ERRS_W{1'b0}};
      drain_ptr  <= {PEND_W{1'b0}};
    end else begin
      if (fail_valid && (pend_count != NPEND[PEND_W-1:0])) begin
        pend_row_err[pend_index] <= fail_row_err;
        pend_count <= pend_count + PEND_ONE;
        pend_errs <= pend_errs + {{(ERRS_W - 1) {1'b0}}, fail_row_err} +
            {{(ERRS_W - 1) {1'b0}}, fail_state_err};
      end
      if (drain_step) drain_ptr <= drain_ptr + PEND_ONE;
    end
  end

  always @(posedge clk) begin
    if (fail_valid && (pend_count != NPEND[PEND_W-1:0])) begin
      pend_slot[pend_index] <= fail_slot;
      pend_row[pend_index]  <= fail_row;
    end
  end

  // TABLE UPDATE
  // Only reset clears the table. A held row leaves it when the job that
  // reaches it reports it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= {NHELD{1'b0}};
      held_state <= {NHELD{1'b0}};
      held_count <= {(HELD_W + 1) {1'b0}};
    end else begin
      if (clear_valid) held_valid[clear_index] <= 1'b0;
      if (insert) begin
        held_valid[free_index] <= 1'b1;
        held_state[free_index] <= !pend_row_err[drain_index];
      end
      held_count <= held_count + {{HELD_W{1'b0}}, insert} - {{HELD_W{1'b0}}, clear_valid};
    end
  end

  always @(posedge clk) begin
    if (insert) begin
      held_slot[free_index] <= pend_slot[drain_index];
      held_row[free_index]  <= pend_row[drain_index];
    end
  end

endmodule
