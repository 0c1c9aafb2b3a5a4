// AXI4-Stream master for pooled vectors, four binary32 elements per beat.
module ldm_axis_out (
    input wire clk,
    input wire rst_n,

    // BEATS FROM THE CORE
    input  wire         vec_valid,
    output wire         vec_ready,
    input  wire [127:0] vec_data,
    input  wire         vec_last,
    input  wire [ 15:0] vec_bag,
    input  wire [  7:0] vec_dim,
    input  wire         vec_cut,    // the job ended, complete an open packet
    output wire         vec_busy,
    output wire         vec_owed,   // a cut packet is not yet delivered

    // AXI4-STREAM MASTER
    output reg          m_axis_tvalid,
    input  wire         m_axis_tready,
    output reg  [127:0] m_axis_tdata,
    output reg  [ 15:0] m_axis_tkeep,
    output reg          m_axis_tlast,
    output reg  [ 16:0] m_axis_tuser
);

  localparam integer ELEMS = 4;
  localparam integer BEAT_W = 6;
  localparam integer ENTRY_W = 128 + 16 + 1 + 17;  // data, keep, last, user
  localparam integer USER_INVALID = 16;

  // OPEN PACKET
  // in_beat counts the beats of the open packet that have entered the port.
  reg               in_open;
  reg  [BEAT_W-1:0] in_beat;
  reg  [      15:0] in_bag;
  reg  [       7:0] in_dim;
  reg               owe;
  reg               skid_valid;

  wire [       7:0] dim = in_open ? in_dim : vec_dim;
  wire [      15:0] bag = in_open ? in_bag : vec_bag;
  wire [BEAT_W-1:0] beats = dim[BEAT_W+1:2] + {{(BEAT_W - 1) {1'b0}}, |dim[1:0]};

  // BEAT SOURCE
  // After a cut, the port makes the missing beats of the open packet itself.
  wire              room = !skid_valid;
  wire              src_valid = owe || vec_valid;
  wire              src_last = owe ? (in_beat == beats - 1'b1) : vec_last;
  wire              src_take = src_valid && room;

  assign vec_ready = room && !owe;

  reg [15:0] keep;
  reg [127:0] data_kept;
  integer element;

  always @(*) begin
    for (element = 0; element < ELEMS; element = element + 1) begin
      keep[element*4+:4] = ({1'b0, in_beat, 2'b00} + element[8:0]) < {1'b0, dim} ? 4'hF : 4'h0;
      data_kept[element*32+:32] = (owe || !keep[element*4]) ? 32'd0 : vec_data[element*32+:32];
    end
  end

  wire [ENTRY_W-1:0] src_entry = {data_kept, keep, src_last, owe && src_last, bag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open <= 1'b0;
      in_beat <= {BEAT_W{1'b0}};
      in_bag  <= 16'd0;
      in_dim  <= 8'd0;
      owe     <= 1'b0;
    end else begin
      if (src_take) begin
        in_open <= !src_last;
        in_beat <= src_last ? {BEAT_W{1'b0}} : in_beat + 1'b1;
        if (!in_open) begin
          in_bag <= vec_bag;
          in_dim <= vec_dim;
        end
      end
      if (src_take && owe && src_last) owe <= 1'b0;
      else if (vec_cut && in_open) owe <= 1'b1;
    end
  end

  // OUTPUT AND SKID REGISTERS
  // The skid register keeps vec_ready a flop, so the receiver's TREADY
  // reaches no logic in the core.
  reg  [ENTRY_W-1:0] skid;
  wire               out_free = !m_axis_tvalid || m_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      skid_valid    <= 1'b0;
    end else if (out_free) begin
      m_axis_tvalid <= skid_valid || src_take;
      skid_valid    <= 1'b0;
    end else if (src_take) begin
      skid_valid <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tdata <= 128'd0;
      m_axis_tkeep <= 16'd0;
      m_axis_tlast <= 1'b0;
      m_axis_tuser <= 17'd0;
    end else if (out_free && (skid_valid || src_take)) begin
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser} <= skid_valid ? skid : src_entry;
    end
  end

  always @(posedge clk) begin
    if (src_take && !out_free) skid <= src_entry;
  end

  assign vec_busy = m_axis_tvalid || skid_valid || owe;
  assign vec_owed = owe || (m_axis_tvalid && m_axis_tuser[USER_INVALID]) ||
      (skid_valid && skid[USER_INVALID]);

endmodule
