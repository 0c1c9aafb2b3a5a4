// Bound checker for the LB row parameters: result timing, known and canonical outputs.
module ldm_opt_param_f32_chk #(
    parameter integer ENT_W = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire             out_valid,
    input wire [ENT_W-1:0] out_ent,
    input wire [     31:0] out_mult,
    input wire [      6:0] out_shift,
    input wire [     31:0] out_state,
    input wire             root_valid,
    input wire [     31:0] root
);

  `include "ldm_fp32.vh"

  localparam integer LAT = LDM_OPT_PARAM_F32_LAT;

  reg [LAT-1:0] valid_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_history <= {LAT{1'b0}};
    else valid_history <= {valid_history[LAT-2:0], in_valid};
  end

  // TIMING
  a_result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[LAT-1]);

  // RESULT
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_ent, out_mult, out_shift, out_state}
  ));

  a_no_shift :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_shift == 7'd0);

  a_state_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (&out_state[30:23]) && (|out_state[22:0]) |-> out_state == LDM_FP32_QNAN);

  // The inverse square root is never negative.
  a_root_positive :
  assert property (@(posedge clk) disable iff (!rst_n) root_valid |-> !root[31]);

endmodule

bind ldm_opt_param_f32 ldm_opt_param_f32_chk #(.ENT_W(ENT_W)) u_ldm_opt_param_f32_chk (.*);
