// Cover points of the packetizer: value formats, payload limits and long deltas at a packet boundary.
module ldm_pkt_cov (
    input wire clk,
    input wire rst_n,

    input wire        cfg_raw,
    input wire [10:0] cfg_payload,
    input wire        close,
    input wire        take_entry,
    input wire        fits,
    input wire        filling,
    input wire [ 2:0] head_cost_step
);

  wire [2:0] value_bytes = cfg_raw ? 3'd2 : 3'd1;
  wire       boundary = take_entry && filling && !fits;

  c_pkt_int8 :
  cover property (@(posedge clk) disable iff (!rst_n) close && !cfg_raw);
  c_pkt_raw :
  cover property (@(posedge clk) disable iff (!rst_n) close && cfg_raw);
  c_pkt_payload_64_full :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && (cfg_payload == 11'd64));
  c_pkt_payload_1024_full :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && (cfg_payload == 11'd1024));
  c_pkt_leb3_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && (head_cost_step == value_bytes + 3'd3));

endmodule

bind ldm_pkt ldm_pkt_cov u_ldm_pkt_cov (.*);
