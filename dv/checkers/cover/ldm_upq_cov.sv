// Cover points of the upload queue: a full ring holding back the packetizer.
module ldm_upq_cov (
    input wire clk,
    input wire rst_n,

    input wire upq_full,
    input wire upq_grant_valid,
    input wire pkt_grant_ready
);

  // Set while the packetizer has waited on a full ring and not been granted since
  reg  waited;
  wire full_wait = upq_full && pkt_grant_ready && !upq_grant_valid;
  wire grant_fire = upq_grant_valid && pkt_grant_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited <= 1'b0;
    else if (full_wait) waited <= 1'b1;
    else if (grant_fire) waited <= 1'b0;
  end

  c_upq_full_wait :
  cover property (@(posedge clk) disable iff (!rst_n) full_wait);
  c_upq_full_resume :
  cover property (@(posedge clk) disable iff (!rst_n) waited && grant_fire);

endmodule

bind ldm_upq ldm_upq_cov u_ldm_upq_cov (.*);
