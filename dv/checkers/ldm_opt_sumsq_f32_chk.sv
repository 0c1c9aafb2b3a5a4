// Bound checker for the LB sum of squares: row framing, reduction spacing and result timing.
module ldm_opt_sumsq_f32_chk #(
    parameter integer LANES = 4,
    parameter integer ENT_W = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             in_first,
    input wire             in_last,
    input wire [LANES-1:0] in_mask,
    input wire             snap_valid,
    input wire             out_valid,
    input wire [ENT_W-1:0] out_ent,
    input wire [     37:0] out_sumsq
);

  `include "ldm_fp32.vh"

  localparam integer LAT = LDM_OPT_SUMSQ_F32_LAT;

  // ROW STATE AND EXPECTED RESULTS
  reg in_row;
  reg [LAT-1:0] done_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_row       <= 1'b0;
      done_history <= {LAT{1'b0}};
    end else begin
      if (in_valid) in_row <= !in_last;
      done_history <= {done_history[LAT-2:0], in_valid && in_last};
    end
  end

  // GEOMETRY
  a_four_lanes :
  assert property (@(posedge clk) LANES == 4);

  // ROW FRAMING
  // The shared reduction adders need rows of two beats or more.
  a_first_starts_row :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_first == !in_row);

  a_two_beats_or_more :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !in_last);

  a_mask_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_last |-> &in_mask);

  a_mask_from_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_mask[0] && ((in_mask & (in_mask + 1'b1)) == {LANES{1'b0}}));

  a_snapshots_apart :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |=> !snap_valid);

  // RESULT
  a_result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == done_history[LAT-1]);

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_ent, out_sumsq}
  ));

  // A sum of squares is never negative, and the canonical NaN is positive.
  a_result_positive :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_sumsq[37:31] == 7'd0);

  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (&out_sumsq[30:23]) && (|out_sumsq[22:0]) |-> out_sumsq[31:0] == LDM_FP32_QNAN);

endmodule

bind ldm_opt_sumsq_f32 ldm_opt_sumsq_f32_chk #(
    .LANES(LANES),
    .ENT_W(ENT_W)
) u_ldm_opt_sumsq_f32_chk (.*);
