// Bound checker for the AES-128 pipeline: handshakes, key loads, block order and flush.
module ldm_aes_chk #(
    parameter integer BLOCK_CYCLES = 2,
    parameter integer TAG_W        = 8,
    parameter integer STAGES       = 10 / BLOCK_CYCLES
) (
    input wire              clk,
    input wire              rst_n,
    input wire              key_load,
    input wire              key_ready,
    input wire              in_valid,
    input wire              in_ready,
    input wire [ TAG_W-1:0] in_tag,
    input wire              out_valid,
    input wire              out_ready,
    input wire [     127:0] out_block,
    input wire [ TAG_W-1:0] out_tag,
    input wire              flush,
    input wire              busy,
    input wire              key_busy,
    input wire [STAGES-1:0] stage_valid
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

  wire             accept = in_valid && in_ready;
  wire             deliver = out_valid && out_ready;

  // BLOCKS IN FLIGHT
  // Tags of the accepted blocks in acceptance order. A flush empties the
  // queue, so a block accepted before it finds no entry if it ever leaves.
  bit  [TAG_W-1:0] blocks                           [$];
  int              blocks_count;
  bit  [TAG_W-1:0] blocks_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks.delete();
    end else if (flush) begin
      blocks.delete();
    end else begin
      if (deliver && blocks.size() > 0) void'(blocks.pop_front());
      if (accept) blocks.push_back(in_tag);
    end
    blocks_count = blocks.size();
    blocks_head  = (blocks_count > 0) ? blocks[0] : '0;
  end

  // Cycles since the last accepted block, saturating
  int since_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept <= BLOCK_CYCLES;
    end else if (accept) begin
      since_accept <= 1;
    end else if (since_accept < BLOCK_CYCLES) begin
      since_accept <= since_accept + 1;
    end
  end

  // KNOWN VALUES
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {key_ready, in_ready, out_valid, busy}
  ));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_block, out_tag}
  ));

  // KEY
  a_key_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      key_load |-> blocks_count == 0);

  a_key_load_drops_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) key_load |=> !key_ready);

  a_input_waits_for_key :
  assert property (@(posedge clk) disable iff (!rst_n) !key_ready |-> !in_ready);

  a_no_input_with_key_load :
  assert property (@(posedge clk) disable iff (!rst_n) key_load |-> !in_ready);

  // HANDSHAKES
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_block
  ) && $stable(
      out_tag
  ));

  a_block_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      accept |-> since_accept >= BLOCK_CYCLES);

  // ORDER AND COUNT
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) blocks_count == $countones(
      stage_valid
  ));

  a_no_stale_output :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      out_valid |-> blocks_count > 0);

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      out_valid && blocks_count > 0 |-> out_tag == blocks_head);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      busy == (key_busy || blocks_count > 0));

  // FLUSH
  a_flush_drops_all :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      flush |=> !out_valid && stage_valid == '0);

  a_no_input_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !in_ready);

endmodule

bind ldm_aes ldm_aes_chk #(
    .BLOCK_CYCLES(BLOCK_CYCLES),
    .TAG_W       (TAG_W)
) u_ldm_aes_chk (.*);
