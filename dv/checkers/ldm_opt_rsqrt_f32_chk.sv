// Bound checker for the binary32 inverse square root: timing, Newton result range and canonical NaN.
module ldm_opt_rsqrt_f32_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire        rs_valid,
    input wire [ 1:0] rs_kind,
    input wire [15:0] rs_y1,
    input wire        out_valid,
    input wire [31:0] out_r
);

  `include "ldm_fp32.vh"

  localparam integer LAT = LDM_OPT_RSQRT_F32_LAT;

  reg [LAT-1:0] valid_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_history <= {LAT{1'b0}};
    else valid_history <= {valid_history[LAT-2:0], in_valid};
  end

  // TIMING
  a_result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[LAT-1]);

  // NEWTON RESULT
  // The pack normalizes with one shift at most.
  a_y1_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid && rs_kind == 2'd0 |-> rs_y1[15:14] != 2'b00);

  // RESULT
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_r));

  a_result_positive :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !out_r[31]);

  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (&out_r[30:23]) && (|out_r[22:0]) |-> out_r == LDM_FP32_QNAN);

endmodule

bind ldm_opt_rsqrt_f32 ldm_opt_rsqrt_f32_chk u_ldm_opt_rsqrt_f32_chk (.*);
