// Bound checker for the bfloat16 rounder: valid stage, held result and canonical NaN.
module ldm_bf16_round_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire        out_valid,
    input wire [15:0] out_value
);

  `include "ldm_fp32.vh"

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // VALID
  a_quiet_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid |-> !out_valid);

  a_output_follows_input :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) out_valid == $past(in_valid));

  // ISOLATION
  a_result_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      in_valid
  ) |-> $stable(
      out_value
  ));

  // RESULT
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_value));

  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (&out_value[14:7]) && (|out_value[6:0]) |-> out_value == LDM_BF16_QNAN);

endmodule

bind ldm_bf16_round ldm_bf16_round_chk u_ldm_bf16_round_chk (.*);
