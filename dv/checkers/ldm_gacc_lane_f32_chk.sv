// Bound checker for one LB accumulator lane: each binary32 unit and delay line works only for its own operations.
module ldm_gacc_lane_f32_chk #(
    parameter integer BANKW = 1,
    parameter integer ADDRW = 10
) (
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
    input wire       read,

    input wire [BANKW-1:0] bank3,
    input wire [ADDRW-1:0] addr3,
    input wire [BANKW-1:0] bank4,
    input wire [ADDRW-1:0] addr4,
    input wire [BANKW-1:0] bank5,
    input wire [ADDRW-1:0] addr5,
    input wire [BANKW-1:0] bank6,
    input wire [ADDRW-1:0] addr6,
    input wire [BANKW-1:0] bank7,
    input wire [ADDRW-1:0] addr7,
    input wire [BANKW-1:0] bank8,
    input wire [ADDRW-1:0] addr8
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

  // READ AFTER WRITE
  // A slot word is never read while a write of it is on its way, including
  // the write of the same cycle. Mirror of the formal ap_read_after_write_f32.
  wire hit4 = valid[4] && !readout[4] && (bank4 == bank3) && (addr4 == addr3);
  wire hit5 = valid[5] && !readout[5] && (bank5 == bank3) && (addr5 == addr3);
  wire hit6 = valid[6] && !readout[6] && (bank6 == bank3) && (addr6 == addr3);
  wire hit7 = valid[7] && !readout[7] && (bank7 == bank3) && (addr7 == addr3);
  wire hit8 = write && (bank8 == bank3) && (addr8 == addr3);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!armed)
                   read |-> !hit4 && !hit5 && !hit6 && !hit7 && !hit8);

  a_bypass_kind :
  assert property (@(posedge clk) disable iff (!armed)
                   bypass_in |-> valid[5] && (readout[5] || first[5]));

endmodule

bind ldm_gacc_lane_f32 ldm_gacc_lane_f32_chk #(
    .BANKW(BANKW),
    .ADDRW(ADDRW)
) u_ldm_gacc_lane_f32_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_readout   (in_readout),
    .in_mode      (in_mode),
    .multiply     (multiply),
    .pass         (pass),
    .add_in       (add_in),
    .bypass_in    (bypass_in),
    .sum_valid    (sum_valid),
    .product_valid(product_valid),
    .pass_valid   (pass_valid),
    .bypass_valid (bypass_valid),
    .valid        (valid),
    .readout      (readout),
    .first        (first),
    .write        (write),
    .read         (read),
    .bank3        (bank[3]),
    .addr3        (addr[3]),
    .bank4        (bank[4]),
    .addr4        (addr[4]),
    .bank5        (bank[5]),
    .addr5        (addr[5]),
    .bank6        (bank[6]),
    .addr6        (addr[6]),
    .bank7        (bank[7]),
    .addr7        (addr[7]),
    .bank8        (bank[8]),
    .addr8        (addr[8])
);
