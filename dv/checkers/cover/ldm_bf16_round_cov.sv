// Cover points of the bfloat16 rounder: ties and a carry into the exponent.
module ldm_bf16_round_cov (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [31:0] in_value,
    input wire        is_nan,
    input wire        round_up
);

  wire tie = (in_value[15:0] == 16'h8000);

  c_bf16_tie :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !is_nan && tie);
  c_bf16_carry_exponent :
  cover property (@(posedge clk) disable iff (!rst_n)
                  in_valid && !is_nan && round_up && (&in_value[22:16]) && !(&in_value[30:23]));

endmodule

bind ldm_bf16_round ldm_bf16_round_cov u_ldm_bf16_round_cov (.*);
