// Bound checker for the pooled-vector stream port: AXI4-Stream rules, packet framing and cut packets.
module ldm_axis_out_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         vec_valid,
    input wire         vec_ready,
    input wire         vec_last,
    input wire [  7:0] vec_dim,
    input wire         vec_cut,
    input wire         vec_busy,
    input wire         vec_owed,
    input wire         m_axis_tvalid,
    input wire         m_axis_tready,
    input wire [127:0] m_axis_tdata,
    input wire [ 15:0] m_axis_tkeep,
    input wire         m_axis_tlast,
    input wire [ 16:0] m_axis_tuser,
    input wire         owe,
    input wire         in_open,
    input wire [  5:0] in_beat,
    input wire [  5:0] beats
);

  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  wire        beat_taken = m_axis_tvalid && m_axis_tready;

  // OUTPUT PACKET
  reg         out_open;
  reg  [15:0] out_bag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      out_bag  <= 16'd0;
    end else if (beat_taken) begin
      out_open <= !m_axis_tlast;
      out_bag  <= m_axis_tuser[15:0];
    end
  end

  integer element;
  reg     zero_where_dropped;

  always @(*) begin
    zero_where_dropped = 1'b1;
    for (element = 0; element < 16; element = element + 1) begin
      if (!m_axis_tkeep[element] && (m_axis_tdata[element*8+:8] != 8'd0)) begin
        zero_where_dropped = 1'b0;
      end
    end
  end

  // AXI4-STREAM RULES
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

  a_tdata_zero_where_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> zero_where_dropped);

  // FRAMING
  a_keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 16'hFFFF);

  a_keep_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> m_axis_tkeep == 16'h000F || m_axis_tkeep == 16'h00FF ||
      m_axis_tkeep == 16'h0FFF || m_axis_tkeep == 16'hFFFF);

  a_bag_within_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_open |-> m_axis_tuser[15:0] == out_bag);

  // PACKET LENGTH
  // Row sizes of the packets that have entered the port, oldest first, and
  // the beats of the oldest one that have left it.
  int packet_dims[$];
  int out_beat;
  bit dims_any;
  int head_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_dims.delete();
      out_beat = 0;
    end else begin
      if (beat_taken) begin
        if (m_axis_tlast) begin
          if (packet_dims.size() > 0) void'(packet_dims.pop_front());
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
      if (vec_valid && vec_ready && !in_open) packet_dims.push_back(int'(vec_dim));
    end
    dims_any   = packet_dims.size() > 0;
    head_beats = dims_any ? (packet_dims[0] + 3) >> 2 : 0;
  end

  a_packet_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> dims_any && m_axis_tlast == (out_beat + 1 == head_beats));

  a_invalid_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[16] |-> m_axis_tlast);

  a_core_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && vec_ready |-> vec_last == (in_beat == beats - 6'd1));

  // CUT PACKETS
  a_no_core_beat_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) owe |-> !vec_valid);

  a_cut_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) vec_cut |-> !vec_valid);

  a_owe_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) owe |-> in_open);

  a_owed_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) vec_owed |-> vec_busy);

  a_dim_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid |-> vec_dim >= 8'd8 && vec_dim <= 8'd128);

endmodule

bind ldm_axis_out ldm_axis_out_chk u_ldm_axis_out_chk (.*);
