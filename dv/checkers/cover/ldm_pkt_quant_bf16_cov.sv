// Cover points of the LB quantizer: INT8 scale exponents at both limits.
module ldm_pkt_quant_bf16_cov (
    input wire clk,
    input wire rst_n,

    input wire       in_valid,
    input wire       in_raw,
    input wire [5:0] in_exp
);

  localparam [5:0] SCALE_EXP_MIN = 6'b101000;  // -24
  localparam [5:0] SCALE_EXP_MAX = 6'd15;

  c_pkt_scale_exp_min :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_raw && (in_exp == SCALE_EXP_MIN));
  c_pkt_scale_exp_max :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_raw && (in_exp == SCALE_EXP_MAX));

endmodule

bind ldm_pkt_quant_bf16 ldm_pkt_quant_bf16_cov u_ldm_pkt_quant_bf16_cov (.*);
