// Bound checker for one LB update lane: valid and last alignment, known and canonical results.
module ldm_opt_lane_bf16_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire        in_last,
    input wire        out_valid,
    input wire        out_last,
    input wire [15:0] out_weight
);

  `include "ldm_fp32.vh"

  localparam integer LAT = LDM_OPT_LANE_BF16_LAT;

  // EXPECTED VALID AND LAST
  reg [LAT-1:0] valid_history;
  reg [LAT-1:0] last_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= {LAT{1'b0}};
      last_history  <= {LAT{1'b0}};
    end else begin
      valid_history <= {valid_history[LAT-2:0], in_valid};
      last_history  <= {last_history[LAT-2:0], in_valid && in_last};
    end
  end

  // ALIGNMENT
  a_valid_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_history[LAT-1]);

  a_last_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_last == last_history[LAT-1]);

  // RESULT
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_last, out_weight}
  ));

  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (&out_weight[14:7]) && (|out_weight[6:0]) |-> out_weight == LDM_BF16_QNAN);

endmodule

bind ldm_opt_lane_bf16 ldm_opt_lane_bf16_chk u_ldm_opt_lane_bf16_chk (.*);
