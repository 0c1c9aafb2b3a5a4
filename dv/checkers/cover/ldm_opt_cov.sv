// Cover points of the optimizer: held rows, withheld reports and the write-back window.
module ldm_opt_cov #(
    parameter integer WINDOW = 8,
    parameter integer HELD_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire       go,
    input wire [3:0] job_op,
    input wire       opt_done,

    input wire orow_wreq_valid,
    input wire orow_wreq_ready,
    input wire orow_wreq_more,
    input wire orow_wack_valid,
    input wire orow_wack_err,
    input wire orow_wack_drop,
    input wire ostate_wack_valid,
    input wire ostate_wack_err,
    input wire ostate_wack_drop,

    input wire            alloc,
    input wire            held_hit,
    input wire            held_clear,
    input wire [HELD_W:0] held_count
);

  `include "ldm_defs.vh"

  wire row_start = orow_wreq_valid && orow_wreq_ready;
  wire held_reach = alloc && held_hit;
  wire bus_fail = (orow_wack_valid && orow_wack_err && !orow_wack_drop) ||
      (ostate_wack_valid && ostate_wack_err && !ostate_wack_drop);

  // JOB STATE
  reg update_job;
  reg backward_job;
  reg reach_seen;
  reg clear_seen;
  reg fail_seen;
  reg [HELD_W:0] held_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_job   <= 1'b0;
      backward_job <= 1'b0;
      reach_seen   <= 1'b0;
      clear_seen   <= 1'b0;
      fail_seen    <= 1'b0;
      held_count_q <= {(HELD_W + 1) {1'b0}};
    end else begin
      held_count_q <= held_count;
      if (go) begin
        update_job   <= job_op == LDM_OP_UPDATE;
        backward_job <= job_op == LDM_OP_BACKWARD;
        reach_seen   <= 1'b0;
        clear_seen   <= 1'b0;
        fail_seen    <= 1'b0;
      end else begin
        if (held_reach) reach_seen <= 1'b1;
        if (held_clear) clear_seen <= 1'b1;
        if (bus_fail) fail_seen <= 1'b1;
      end
    end
  end

  // UNITS IN FLIGHT
  // A unit is in flight from its row request until its row and its state
  // word are both acknowledged, counted as the optimizer's checker does.
  reg [7:0] rows_fired;
  reg [7:0] row_acks;
  reg [7:0] states_fired;
  reg [7:0] state_acks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_fired   <= 8'd0;
      row_acks     <= 8'd0;
      states_fired <= 8'd0;
      state_acks   <= 8'd0;
    end else begin
      if (row_start) rows_fired <= rows_fired + 8'd1;
      if (row_start && orow_wreq_more) states_fired <= states_fired + 8'd1;
      if (orow_wack_valid) row_acks <= row_acks + 8'd1;
      if (ostate_wack_valid) state_acks <= state_acks + 8'd1;
    end
  end

  wire [7:0] rows_open = rows_fired - row_acks;
  wire [7:0] states_open = states_fired - state_acks;
  wire [7:0] units_open = (states_open > rows_open) ? states_open : rows_open;
  wire [7:0] window_now = WINDOW[7:0] - {{(7 - HELD_W) {1'b0}}, held_count};

  // HELD ROWS
  c_opt_held_insert :
  cover property (@(posedge clk) disable iff (!rst_n) held_count > held_count_q);
  c_opt_held_report_update :
  cover property (@(posedge clk) disable iff (!rst_n) held_clear && update_job);
  c_opt_held_evict_backward :
  cover property (@(posedge clk) disable iff (!rst_n) held_reach && backward_job);
  // A held row was reached, but a write-back of the same job failed on the
  // bus, so the job ends with that failure and the row stays held.
  c_opt_held_withheld :
  cover property (@(posedge clk) disable iff (!rst_n) opt_done && (reach_seen || held_reach) &&
                  !clear_seen && (fail_seen || bus_fail));

  // WRITE-BACK WINDOW
  c_opt_window_full :
  cover property (@(posedge clk) disable iff (!rst_n) update_job && (units_open >= window_now));
  c_opt_row_start_held :
  cover property (@(posedge clk) disable iff (!rst_n) row_start && (held_count != {(HELD_W + 1) {1'b0}}));

endmodule

bind ldm_opt ldm_opt_cov #(
    .WINDOW(WINDOW),
    .HELD_W(HELD_W)
) u_ldm_opt_cov (.*);
