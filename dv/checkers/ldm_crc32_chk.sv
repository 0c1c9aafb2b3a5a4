// Bound checker for the CRC-32 unit: byte count, known controls and a held remainder.
module ldm_crc32_chk #(
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8,
    parameter integer COUNT_W   = $clog2(BUS_BYTES) + 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire               start,
    input wire               word_valid,
    input wire [  BUS_W-1:0] word_data,
    input wire [COUNT_W-1:0] word_bytes,
    input wire [       31:0] crc_state
);

  // The unit's clock may be gated and stop during reset, so samples taken
  // before reset are stale until one edge has passed after it.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // WORD
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, word_valid}));

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> !$isunknown({word_bytes, word_data}));

  a_byte_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> (word_bytes != 0) && (32'(word_bytes) <= BUS_BYTES));

  // REMAINDER
  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      start && !word_valid |=> crc_state == 32'hFFFF_FFFF);

  a_remainder_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !$past(start) && !$past(word_valid) |-> $stable(crc_state));

endmodule

bind ldm_crc32 ldm_crc32_chk #(
    .BUS_BYTES(BUS_BYTES),
    .BUS_W    (BUS_W),
    .COUNT_W  (COUNT_W)
) u_ldm_crc32_chk (.*);
