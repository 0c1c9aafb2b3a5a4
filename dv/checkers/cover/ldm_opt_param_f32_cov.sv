// Cover points of the LB row parameters: Adagrad on a zero accumulator.
module ldm_opt_param_f32_cov (
    input wire clk,
    input wire rst_n,

    input wire        cfg_adagrad,
    input wire        in1_valid,
    input wire [31:0] in1_state
);

  c_opt_adagrad_zero_state :
  cover property (@(posedge clk) disable iff (!rst_n) in1_valid && cfg_adagrad && (in1_state[30:0] == 31'd0));

endmodule

bind ldm_opt_param_f32 ldm_opt_param_f32_cov u_ldm_opt_param_f32_cov (.*);
