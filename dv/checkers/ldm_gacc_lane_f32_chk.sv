// Bound checker for one LB accumulator lane: each binary32 unit and delay line works only for its own operations.
module ldm_gacc_lane_f32_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       in_valid,
    input wire       in_readout,
    input wire [1:0] in_mode,
    input wire       multiply,
    input wire       pass,
    input wire       add_in,
    input wire       bypass_in,
    input wire       sum_valid,
    input wire       product_valid,
    input wire [5:1] pass_valid,
    input wire [3:1] bypass_valid,
    input wire [8:1] valid,
    input wire [8:1] readout,
    input wire [8:1] first,
    input wire       write,
    input wire       read
);

  localparam [1:0] MODE_PASS = 2'd0;

  // The unit's clock is gated and stops during reset, so the first edge after
  // reset compares against stale samples and is skipped.
  reg armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
    end
  end

  // OPERAND ISOLATION
  a_multiply_only_for_product :
  assert property (@(posedge clk) disable iff (!armed)
                   multiply == (in_valid && !in_readout && (in_mode != MODE_PASS)));

  a_pass_only_for_sum :
  assert property (@(posedge clk) disable iff (!armed)
                   pass == (in_valid && !in_readout && (in_mode == MODE_PASS)));

  a_add_only_for_later_contribution :
  assert property (@(posedge clk) disable iff (!armed)
                   add_in == (valid[5] && !readout[5] && !first[5]));

  // EXACTLY ONE SOURCE PER STAGE
  a_contribution_source :
  assert property (@(posedge clk) disable iff (!armed)
                   valid[5] && !readout[5] |-> (product_valid != pass_valid[5]));

  a_no_stray_source :
  assert property (@(posedge clk) disable iff (!armed)
                   !(valid[5] && !readout[5]) |-> !product_valid && !pass_valid[5]);

  a_result_source :
  assert property (@(posedge clk) disable iff (!armed) valid[8] |-> (sum_valid != bypass_valid[3]));

  a_result_idle :
  assert property (@(posedge clk) disable iff (!armed)
                   !valid[8] |-> !sum_valid && !bypass_valid[3]);

  // SLOT ACCESS
  a_first_reads_nothing :
  assert property (@(posedge clk) disable iff (!armed)
                   read |-> valid[3] && (readout[3] || !first[3]));

  a_readout_writes_nothing :
  assert property (@(posedge clk) disable iff (!armed) write |-> !readout[8]);

  a_bypass_kind :
  assert property (@(posedge clk) disable iff (!armed)
                   bypass_in |-> valid[5] && (readout[5] || first[5]));

endmodule

bind ldm_gacc_lane_f32 ldm_gacc_lane_f32_chk u_ldm_gacc_lane_f32_chk (.*);
