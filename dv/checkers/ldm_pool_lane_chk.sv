// Bound checker for one LQ pooling lane: the accumulator write follows an enabled element.
module ldm_pool_lane_chk (
    input wire clk,
    input wire rst_n,
    input wire en_s2,
    input wire wen_s3
);

  // The lane's clock is gated and stops during reset, so its first edge after
  // reset is checked on its own and later edges against the previous one.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // WRITE ENABLE PIPELINE
  a_no_write_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !past_valid |-> !wen_s3);

  a_write_follows_element :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wen_s3 == $past(en_s2));

endmodule

bind ldm_pool_lane_i16 ldm_pool_lane_chk u_ldm_pool_lane_chk (.*);
