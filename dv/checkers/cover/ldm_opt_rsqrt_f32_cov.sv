// Cover points of the binary32 inverse square root: both ends of the seed table.
module ldm_opt_rsqrt_f32_cov (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [ 1:0] kind,
    input wire [15:0] mq
);

  // A normalized mq lies in [2^14, 2^16), so the seed index runs from 16 to 63.
  localparam [1:0] KIND_FINITE = 2'd0;
  localparam [5:0] INDEX_FIRST = 6'd16;
  localparam [5:0] INDEX_LAST = 6'd63;

  wire finite = in_valid && (kind == KIND_FINITE);

  c_opt_rsqrt_table_first :
  cover property (@(posedge clk) disable iff (!rst_n) finite && (mq[15:10] == INDEX_FIRST));
  c_opt_rsqrt_table_last :
  cover property (@(posedge clk) disable iff (!rst_n) finite && (mq[15:10] == INDEX_LAST));

endmodule

bind ldm_opt_rsqrt_f32 ldm_opt_rsqrt_f32_cov u_ldm_opt_rsqrt_f32_cov (.*);
