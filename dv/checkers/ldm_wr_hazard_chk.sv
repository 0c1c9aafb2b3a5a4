// Bound checker for the write engine's hazard table, seen from its ports.
module ldm_wr_hazard_chk #(
    parameter int NWC       = 7,
    parameter int BUS_BYTES = 4,
    parameter int NHAZ      = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [    NWC-1:0] wr_req_valid,
    input logic [    NWC-1:0] wr_req_ready,
    input logic [ NWC*32-1:0] wr_req_addr,
    input logic [  NWC*9-1:0] wr_req_bytes,
    input logic               wr_stop,
    input logic [   NHAZ-1:0] haz_valid,
    input logic [NHAZ*32-1:0] haz_lo,
    input logic [NHAZ*32-1:0] haz_hi,
    input logic               mem_aw_valid,
    input logic               mem_aw_ready,
    input logic [        2:0] mem_aw_id,
    input logic [       31:0] mem_aw_addr,
    input logic [        3:0] mem_aw_len,
    input logic               mem_b_valid,
    input logic               mem_b_ready,
    input logic [        2:0] mem_b_id
);

  localparam int BOFF = $clog2(BUS_BYTES);
  localparam int NID = 8;

  // The unit's clock is gated, so checks start one edge after reset.
  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

  // TRACKED WRITES
  // Every accepted request is followed until its last burst is answered. Its
  // entry is the one that turns valid in the next cycle with its bounds, and
  // the bursts of that entry's ID carry its words. A request that was open
  // while wr_stop was high may be dropped, and a dropped request releases its
  // entry early because it writes nothing. The continuation of a dropped
  // request is dropped as well, so requests stay exempt until every tracked
  // write has ended after the stop.
  localparam int TRACK = 2 * NHAZ;

  logic            track_valid[TRACK];
  logic            track_fresh[TRACK];
  logic            track_stop [TRACK];
  logic [    31:0] track_lo   [TRACK];
  logic [    32:0] track_hi   [TRACK];  // one past the last byte, up to 2^32
  logic [NHAZ-1:0] track_entry[TRACK];
  logic [    31:0] track_beats[TRACK];
  logic [     7:0] track_out  [TRACK];
  logic [NHAZ-1:0] haz_valid_q;
  logic            stop_window;
  logic            track_overflow;
  logic            entry_missing;
  logic            open_uncovered;

  // An entry's high bound is its last byte.
  function automatic logic covered(input logic [31:0] lo, input logic [32:0] hi);
    covered = 1'b0;
    for (int e = 0; e < NHAZ; e++) begin
      if (haz_valid[e] && haz_lo[32*e+:32] <= lo && hi <= 33'(haz_hi[32*e+:32]) + 33'd1) covered = 1'b1;
    end
  endfunction

  function automatic logic [NHAZ-1:0] new_entry(input logic [31:0] lo, input logic [32:0] hi);
    for (int e = 0; e < NHAZ; e++) begin
      new_entry[e] = haz_valid[e] && !haz_valid_q[e] && haz_lo[32*e+:32] == lo &&
          33'(haz_hi[32*e+:32]) + 33'd1 == hi;
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_valid_q    <= '0;
      stop_window    <= 1'b0;
      track_overflow <= 1'b0;
      entry_missing  <= 1'b0;
      for (int t = 0; t < TRACK; t++) track_valid[t] <= 1'b0;
    end else begin
      automatic logic any_valid = 1'b0;
      haz_valid_q    <= haz_valid;
      entry_missing  <= 1'b0;
      for (int t = 0; t < TRACK; t++) begin
        if (track_valid[t]) begin
          automatic logic [31:0] beats = track_beats[t];
          automatic logic [7:0] out = track_out[t];
          any_valid = 1'b1;
          if (track_fresh[t]) begin
            track_entry[t] <= new_entry(track_lo[t], track_hi[t]);
            track_fresh[t] <= 1'b0;
            if ($countones(new_entry(track_lo[t], track_hi[t])) != 1 && !track_stop[t])
              entry_missing <= 1'b1;
          end else begin
            if (mem_aw_valid && mem_aw_ready && track_entry[t][mem_aw_id]) begin
              beats = beats - 32'(mem_aw_len) - 32'd1;
              out   = out + 8'd1;
            end
            if (mem_b_valid && mem_b_ready && track_entry[t][mem_b_id]) out = out - 8'd1;
            track_beats[t] <= beats;
            track_out[t]   <= out;
            if (track_stop[t] ? (haz_valid & track_entry[t]) == '0 : (beats == 0 && out == 0))
              track_valid[t] <= 1'b0;
          end
          if (wr_stop) track_stop[t] <= 1'b1;
        end
      end
      if (wr_stop) stop_window <= 1'b1;
      else if (!any_valid) stop_window <= 1'b0;
      for (int c = 0; c < NWC; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          automatic logic placed = 1'b0;
          automatic logic [31:0] lo = wr_req_addr[32*c+:32];
          automatic logic [32:0] hi = 33'(lo) + 33'(wr_req_bytes[9*c+:9]);
          for (int t = 0; t < TRACK; t++) begin
            if (!placed && !track_valid[t]) begin
              placed = 1'b1;
              track_valid[t] <= 1'b1;
              track_fresh[t] <= 1'b1;
              track_stop[t]  <= wr_stop || stop_window;
              track_lo[t]    <= lo;
              track_hi[t]    <= hi;
              track_beats[t] <= 32'(((hi + 33'(BUS_BYTES - 1)) >> BOFF) - 33'(lo >> BOFF));
              track_out[t]   <= '0;
            end
          end
          if (!placed) track_overflow <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    open_uncovered = 1'b0;
    for (int t = 0; t < TRACK; t++) begin
      if (track_valid[t] && !track_fresh[t] && !track_stop[t] && !wr_stop &&
          (track_beats[t] != 0 || track_out[t] != 0) && !covered(track_lo[t], track_hi[t]))
        open_uncovered = 1'b1;
    end
  end

  // BURSTS ON THE BUS
  logic [3:0] id_out[NID];
  logic       out_uncovered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NID; i++) id_out[i] <= '0;
    end else begin
      for (int i = 0; i < NID; i++) begin
        id_out[i] <= id_out[i] + 4'(mem_aw_valid && mem_aw_ready && mem_aw_id == 3'(i)) -
            4'(mem_b_valid && mem_b_ready && mem_b_id == 3'(i));
      end
    end
  end

  always_comb begin
    out_uncovered = 1'b0;
    for (int i = 0; i < NID; i++) begin
      if (id_out[i] != 4'd0 && (i >= NHAZ || !haz_valid[i])) out_uncovered = 1'b1;
    end
  end

  // A burst may end at 2^32, so its end and the end of the entry's last bus
  // word are formed in 33 bits.
  wire [32:0] aw_end = 33'(mem_aw_addr) + ((33'(mem_aw_len) + 33'd1) << BOFF);
  wire [31:0] aw_entry_lo = haz_lo[32*mem_aw_id+:32];
  wire [31:0] aw_entry_hi = haz_hi[32*mem_aw_id+:32];
  wire [32:0] aw_entry_end = {1'b0, aw_entry_hi[31:BOFF], {BOFF{1'b0}}} + 33'(BUS_BYTES);

  // PROPERTIES
  write_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) !open_uncovered);
  entry_of_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) !entry_missing);
  track_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) !track_overflow);
  burst_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) !out_uncovered);
  aw_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      mem_aw_valid |-> 32'(mem_aw_id) < NHAZ && haz_valid[mem_aw_id] &&
      {aw_entry_lo[31:BOFF], {BOFF{1'b0}}} <= mem_aw_addr && aw_end <= aw_entry_end);

  for (genvar e = 0; e < NHAZ; e++) begin : g_entry
    bounds_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !checking)
        haz_valid[e] && $past(haz_valid[e]) |-> $stable(haz_lo[32*e+:32]) && $stable(haz_hi[32*e+:32]));
  end

endmodule

bind ldm_wr ldm_wr_hazard_chk #(
    .NWC      (NWC),
    .BUS_BYTES(BUS_BYTES),
    .NHAZ     (NHAZ)
) u_ldm_wr_hazard_chk (
    .*
);
