// Cover points of the pooled-vector stream port: a receiver that holds TREADY low.
module ldm_axis_out_cov (
    input wire clk,
    input wire rst_n,

    input wire m_axis_tvalid,
    input wire m_axis_tready
);

  // A stall of 64 cycles is longer than any pooled packet of a 128-element row.
  localparam integer STALL_W = 7;
  localparam [STALL_W-1:0] STALL_LONG = 7'd64;

  reg [STALL_W-1:0] stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall <= {STALL_W{1'b0}};
    else if (!m_axis_tvalid || m_axis_tready) stall <= {STALL_W{1'b0}};
    else if (stall != STALL_LONG) stall <= stall + 1'b1;
  end

  c_axis_out_ready_low_long :
  cover property (@(posedge clk) disable iff (!rst_n) stall == STALL_LONG);

endmodule

bind ldm_axis_out ldm_axis_out_cov u_ldm_axis_out_cov (.*);
