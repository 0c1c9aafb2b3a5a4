// Unit testbench top of the AES-128 keystream unit, driven from C++.
module tb_aes #(
    parameter integer BLOCK_CYCLES = 2,
    parameter integer TAG_W        = 8
) (
    input clk,
    input rst_n,

    input          key_load,
    input  [127:0] key,
    output         key_ready,

    input              in_valid,
    output             in_ready,
    input  [    127:0] in_block,
    input  [TAG_W-1:0] in_tag,

    output             out_valid,
    input              out_ready,
    output [    127:0] out_block,
    output [TAG_W-1:0] out_tag,

    input  flush,
    output busy
);

  ldm_aes #(
      .BLOCK_CYCLES(BLOCK_CYCLES),
      .TAG_W       (TAG_W)
  ) u_aes (
      .clk      (clk),
      .rst_n    (rst_n),
      .key_load (key_load),
      .key      (key),
      .key_ready(key_ready),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_block (in_block),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_block(out_block),
      .out_tag  (out_tag),
      .flush    (flush),
      .busy     (busy)
  );

  // KNOWN OUTPUTS
  control_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({key_ready, in_ready, out_valid, busy}));

  out_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !$isunknown({out_block, out_tag}));

  // CHANNEL RULES
  out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=>
          out_valid && $stable(out_block) && $stable(out_tag));

  in_closed_without_key :
  assert property (@(posedge clk) disable iff (!rst_n) !key_ready |-> !in_ready);

  // KEY EXPANSION
  key_load_starts :
  assert property (@(posedge clk) disable iff (!rst_n) key_load |=> !key_ready && busy);

endmodule
