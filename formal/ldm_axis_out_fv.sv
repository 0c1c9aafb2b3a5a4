// Formal environment and packet properties of the pooled-vector stream port, bound into ldm_axis_out.
module ldm_axis_out_fv (
    input logic clk,
    input logic rst_n,

    input logic         vec_valid,
    input logic         vec_ready,
    input logic [127:0] vec_data,
    input logic         vec_last,
    input logic [ 15:0] vec_bag,
    input logic [  7:0] vec_dim,
    input logic         vec_cut,

    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [127:0] m_axis_tdata,
    input logic [ 15:0] m_axis_tkeep,
    input logic         m_axis_tlast,
    input logic [ 16:0] m_axis_tuser,

    input logic         owe,
    input logic         in_open,
    input logic [  5:0] in_beat,
    input logic [  7:0] in_dim,
    input logic         skid_valid,
    input logic [161:0] skid
);

  localparam int DIMS = 4;  // packets between the port's input and TLAST

  // RESET
  logic start = 1'b1;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    start    <= 1'b0;
    checking <= !start;
  end

  always_comb begin
    if (start) assume (!rst_n);
    else assume (rst_n);
  end

  // CORE SIDE
  // The core sends a packet of ceil(dim / 4) beats with its row size of 8 to
  // 128 elements, sends nothing while a cut packet is owed and cuts only
  // between beats. It may drop a beat that was not taken.
  logic         core_open;
  logic [  5:0] core_beat;
  logic [  7:0] core_dim;
  wire          core_take = vec_valid && vec_ready;
  wire  [  7:0] beat_dim = core_open ? core_dim : vec_dim;
  wire  [  5:0] core_beats = 6'((beat_dim + 8'd3) >> 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_open <= 1'b0;
      core_beat <= '0;
      core_dim  <= '0;
    end else begin
      if (core_take) begin
        core_open <= !vec_last;
        core_beat <= vec_last ? 6'd0 : core_beat + 6'd1;
        if (!core_open) core_dim <= vec_dim;
      end
      if (vec_cut) begin
        core_open <= 1'b0;
        core_beat <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n && vec_valid) begin
      assume (beat_dim >= 8'd8 && beat_dim <= 8'd128);
      assume (vec_last == (core_beat + 6'd1 == core_beats));
      assume (!owe && !vec_cut);
    end
  end

  // PACKET SHADOW
  // The row size of every packet that has entered the port, oldest first, and
  // the beats of the oldest one that have left it.
  logic [7:0] dims      [DIMS];
  logic [2:0] dim_count;
  logic [5:0] out_beat;
  wire        src_start = core_take && !core_open;
  wire        out_take = m_axis_tvalid && m_axis_tready;
  wire  [7:0] head_dim = dims[0];
  wire  [5:0] head_beats = 6'((head_dim + 8'd3) >> 2);
  wire        pop = out_take && m_axis_tlast;
  wire  [2:0] write_at = (pop && dim_count != 3'd0) ? dim_count - 3'd1 : dim_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dim_count <= '0;
      out_beat  <= '0;
      for (int i = 0; i < DIMS; i++) dims[i] <= '0;
    end else begin
      if (pop) begin
        for (int i = 0; i < DIMS - 1; i++) dims[i] <= dims[i+1];
      end
      if (src_start) dims[write_at] <= vec_dim;
      dim_count <= dim_count + 3'(src_start) - 3'(pop);
      if (out_take) out_beat <= m_axis_tlast ? 6'd0 : out_beat + 6'd1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (checking) begin
      ap_shadow_room : assert (dim_count <= 3'(DIMS) && (!src_start || !pop || dim_count != 0));
      if (m_axis_tvalid) begin
        ap_beat_has_packet : assert (dim_count != 3'd0);
        ap_packet_beats : assert (m_axis_tlast == (out_beat + 6'd1 == head_beats));
        ap_beats_in_packet : assert (out_beat < head_beats);
      end
    end
  end

  logic         tvalid_q;
  logic         tready_q;
  logic [161:0] beat_q;

  always_ff @(posedge clk) begin
    tvalid_q <= m_axis_tvalid;
    tready_q <= m_axis_tready;
    beat_q   <= {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};
  end

  always_comb begin
    if (checking && tvalid_q && !tready_q) begin
      ap_tvalid_hold : assert (m_axis_tvalid &&
          {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser} == beat_q);
    end
  end

`ifdef FV_COVER
  // The environment allows a cut packet that the port completes, and a
  // packet that waits in the skid register behind the last beat of another.
  always_comb begin
    if (checking) begin
      cp_cut_done : cover (out_take && m_axis_tlast && m_axis_tuser[16]);
      cp_back_to_back : cover (m_axis_tvalid && m_axis_tlast && !m_axis_tready && skid_valid);
    end
  end
`endif

  // INDUCTION INVARIANTS
  // The output register holds the oldest beat and the skid register the next
  // one. The open packet is the newest in the shadow, and its beats that
  // have entered are those in flight plus, if it is the oldest, those taken.
  function automatic logic [5:0] beats_of(input logic [7:0] dim);
    beats_of = 6'((dim + 8'd3) >> 2);
  endfunction

  wire out_full = m_axis_tvalid;
  wire out_last = m_axis_tvalid && m_axis_tlast;
  wire skid_last = skid_valid && skid[17];
  wire [1:0] in_flight = 2'(out_full) + 2'(skid_valid);

  for (genvar i = 0; i < DIMS; i++) begin : g_inv_dim
    always_comb begin
      if (!start && 3'(i) < dim_count) ap_inv_dim : assert (dims[i] >= 8'd8 && dims[i] <= 8'd128);
    end
  end

  always_comb begin
    if (!start) begin
      ap_inv_skid : assert (!skid_valid || m_axis_tvalid);
      ap_inv_owe : assert (!owe || (in_open && !core_open));
      if (!in_open) ap_inv_beat_closed : assert (in_beat == 6'd0);
      if (!core_open) ap_inv_core_closed : assert (core_beat == 6'd0);
      if (!owe) begin
        ap_inv_core : assert (core_open == in_open);
        if (in_open) ap_inv_core_beat : assert (core_beat == in_beat && core_dim == in_dim);
      end
      if (in_open) begin
        ap_inv_open : assert (in_beat != 6'd0 && in_beat < beats_of(in_dim) &&
            in_dim >= 8'd8 && in_dim <= 8'd128);
        ap_inv_open_count : assert (dim_count == 3'd1 || dim_count == 3'd2);
        if (dim_count == 3'd1) begin
          ap_inv_open_head : assert (!out_last && !skid_last && in_dim == dims[0] &&
              in_beat == out_beat + 6'(in_flight));
        end else begin
          ap_inv_open_second : assert (out_last && skid_valid && !skid_last && in_beat == 6'd1 &&
              in_dim == dims[1] && out_beat + 6'd1 == beats_of(dims[0]));
        end
      end else begin
        ap_inv_closed_count : assert (dim_count == 3'(out_last) + 3'(skid_last));
        if (!m_axis_tvalid) ap_inv_idle : assert (out_beat == 6'd0);
        if (out_last) ap_inv_closed_single : assert (!skid_valid);
        if (m_axis_tvalid && !m_axis_tlast) begin
          ap_inv_closed_pair : assert (skid_last && out_beat + 6'd2 == beats_of(dims[0]));
        end
      end
      if (m_axis_tvalid) begin
        ap_inv_out_beat : assert (out_beat < beats_of(dims[0]) && dim_count != 3'd0);
        ap_inv_out_last : assert (m_axis_tlast == (out_beat + 6'd1 == beats_of(dims[0])));
      end
      if (skid_valid && !m_axis_tlast) begin
        ap_inv_skid_last : assert (skid[17] == (out_beat + 6'd2 == beats_of(dims[0])));
      end
    end
  end

endmodule

bind ldm_axis_out ldm_axis_out_fv u_axis_out_fv (.*);
