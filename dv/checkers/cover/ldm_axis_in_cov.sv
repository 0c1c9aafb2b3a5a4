// Cover points of the gradient stream port: stalls and malformed packets.
module ldm_axis_in_cov (
    input wire clk,
    input wire rst_n,

    input wire       flush,
    input wire [5:0] in_beat,
    input wire       s_axis_tvalid,
    input wire       s_axis_tready,
    input wire       early_last,
    input wire       missing_last
);

  c_axis_in_ready_low_mid :
  cover property (@(posedge clk) disable iff (!rst_n)
                  !flush && s_axis_tvalid && !s_axis_tready && (in_beat != 6'd0));
  c_axis_in_tlast_early :
  cover property (@(posedge clk) disable iff (!rst_n) early_last);
  c_axis_in_tlast_missing :
  cover property (@(posedge clk) disable iff (!rst_n) missing_last);

endmodule

bind ldm_axis_in ldm_axis_in_cov u_ldm_axis_in_cov (.*);
