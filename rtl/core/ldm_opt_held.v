// Optimizer held rows: failed write-backs that no job has reported yet, kept across jobs.
module ldm_opt_held #(
    parameter integer NHELD  = 8,
    parameter integer HELD_W = 3
) (
    input wire clk,
    input wire rst_n,

    // LOOKUP OF A READ-OUT
    input  wire [       7:0] look_slot,
    input  wire [      15:0] look_row,
    output wire              look_hit,
    output reg  [HELD_W-1:0] look_index,
    output wire              look_state,  // only the state word had failed

    // HELD ROW REPORTED
    input wire              clear_valid,
    input wire [HELD_W-1:0] clear_index,

    // WRITE-BACK THAT MET A BUS ERROR
    input wire        fail_valid,
    input wire [ 7:0] fail_slot,
    input wire [15:0] fail_row,
    input wire        fail_row_err, // the row request failed, else only the state word

    // WRITE ENGINE CAPTURE
    input wire        wr_err_valid,
    input wire [27:0] wr_err_tag,

    output reg [HELD_W:0] held_count
);

  `include "ldm_defs.vh"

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

  // INSERTION
  // The write engine captures a failing burst with its response and shows it
  // in the cycle that the request's acknowledgement rises, so the capture is
  // in place when the row leaves its entry. That row is the one the job
  // reports, which the recovery restores, so it is not held.
  wire [3:0] tag_client = wr_err_tag[LDM_TAGW-1:LDM_ITEMW];
  wire       reported = wr_err_valid &&
      ((tag_client == LDM_WC_OROW[3:0]) || (tag_client == LDM_WC_OSTATE[3:0])) &&
      (wr_err_tag[LDM_ITEMW-1:0] == {8'd0, fail_row});
  wire insert = fail_valid && !reported;

  // Free way for an insertion
  reg [HELD_W-1:0] free_index;

  always @* begin
    free_index = {HELD_W{1'b0}};
    for (k = NHELD - 1; k >= 0; k = k - 1) begin
      if (!held_valid[k]) free_index = k[HELD_W-1:0];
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
        held_state[free_index] <= !fail_row_err;
      end
      held_count <= held_count + {{HELD_W{1'b0}}, insert} - {{HELD_W{1'b0}}, clear_valid};
    end
  end

  always @(posedge clk) begin
    if (insert) begin
      held_slot[free_index] <= fail_slot;
      held_row[free_index]  <= fail_row;
    end
  end

endmodule
