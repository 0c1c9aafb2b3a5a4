// Bound checker for the LB quantizer: scale range, FP16 scale bits, value range and timing.
module ldm_pkt_quant_bf16_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] kmax,
    input wire [ 5:0] scale_exp,
    input wire [15:0] scale_bits,
    input wire        in_valid,
    input wire        in_raw,
    input wire        resid_valid,
    input wire [15:0] out_value
);

  `include "ldm_fp32.vh"

  localparam integer LAT = 1 + LDM_FP32_ADD_LAT;

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // INPUT HISTORY
  reg [LAT-1:0] hist_valid;
  reg [LAT-1:0] hist_raw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= {LAT{1'b0}};
    end else begin
      hist_valid <= {hist_valid[LAT-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    hist_raw <= {hist_raw[LAT-2:0], in_raw};
  end

  wire out_valid = hist_valid[LAT-1];
  wire out_int8 = out_valid && !hist_raw[LAT-1];

  // SCALE
  // The exponent lies in -24 .. 15, and the FP16 pattern is 2^x: a normal
  // with a zero fraction, or a subnormal with one fraction bit set.
  wire signed [5:0] exponent = scale_exp;
  wire scale_normal = (scale_bits[14:10] != 5'd0) && (scale_bits[9:0] == 10'd0);
  wire scale_subnormal = (scale_bits[14:10] == 5'd0) && ($countones(scale_bits[9:0]) == 1);

  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(kmax) |-> (exponent >= -6'sd24) && (exponent <= 6'sd15));

  a_scale_power_of_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(kmax) |-> !scale_bits[15] && (scale_normal || scale_subnormal));

  // VALUES
  a_residual_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) resid_valid == out_valid);

  a_int8_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_int8 |-> (out_value[15:7] == {9{out_value[7]}}) && (out_value[7:0] != 8'h80));

endmodule

bind ldm_pkt_quant_bf16 ldm_pkt_quant_bf16_chk u_ldm_pkt_quant_bf16_chk (.*);
