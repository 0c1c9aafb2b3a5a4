// Formal environment and hazard-table properties of the write engine, bound into ldm_wr.
module ldm_wr_fv #(
    parameter int NWC       = 2,
    parameter int BUS_BYTES = 4,
    parameter int NHAZ      = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [   NWC-1:0] wr_req_valid,
    input logic [   NWC-1:0] wr_req_ready,
    input logic [NWC*32-1:0] wr_req_addr,
    input logic [ NWC*9-1:0] wr_req_bytes,
    input logic [NWC*24-1:0] wr_req_item,
    input logic [   NWC-1:0] wr_req_more,
    input logic [   NWC-1:0] wr_req_barrier,
    input logic [   NWC-1:0] wr_ack_valid,
    input logic              wr_stop,

    input logic [   NHAZ-1:0] haz_valid,
    input logic [NHAZ*32-1:0] haz_lo,
    input logic [NHAZ*32-1:0] haz_hi,
    input logic [   NHAZ-1:0] haz_next,
    input logic [       31:0] haz_next_lo,
    input logic [       31:0] haz_next_hi,

    input logic        mem_aw_valid,
    input logic        mem_aw_ready,
    input logic [ 2:0] mem_aw_id,
    input logic [31:0] mem_aw_addr,
    input logic [ 3:0] mem_aw_len,
    input logic        mem_b_valid,
    input logic        mem_b_ready,
    input logic [ 2:0] mem_b_id,
    input logic        wr_err_clear,
    input logic [31:0] answer_addr
);

  localparam int BOFF = $clog2(BUS_BYTES);
  localparam int CLIW = (NWC > 1) ? $clog2(NWC) : 1;
  localparam int ADDR_LIMIT = 1 << 12;  // size of the lowest and the highest address window
  localparam logic [32:0] ADDR_TOP = 33'h1_0000_0000;
  localparam int MAX_BYTES = 64;  // one 16-beat burst at most
  localparam int NID = 8;

  // RESET
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb begin
    if (start) assume (!rst_n);
    else assume (rst_n);
  end

  // CLIENT REQUESTS
  // A request holds its fields until it is accepted, is at most 64 bytes long
  // and lies in the lowest or the highest 4 KB, so it can end at 2^32. The
  // limits keep the bounded runs fast.
  logic [   NWC-1:0] req_wait_q;
  logic [NWC*32-1:0] req_addr_q;
  logic [ NWC*9-1:0] req_bytes_q;
  logic [   NWC-1:0] req_more_q;
  logic [   NWC-1:0] req_barrier_q;

  always_ff @(posedge clk) begin
    req_wait_q    <= wr_req_valid & ~wr_req_ready;
    req_addr_q    <= wr_req_addr;
    req_bytes_q   <= wr_req_bytes;
    req_more_q    <= wr_req_more;
    req_barrier_q <= wr_req_barrier;
  end

  for (genvar c = 0; c < NWC; c++) begin : g_req_env
    wire [31:0] addr = wr_req_addr[32*c+:32];
    wire [ 8:0] bytes = wr_req_bytes[9*c+:9];

    always_comb begin
      if (rst_n && wr_req_valid[c]) begin
        assume (bytes != 9'd0 && bytes <= 9'(MAX_BYTES));
        assume ({1'b0, addr} + 33'(bytes) <= 33'(ADDR_LIMIT) ||
            ({1'b0, addr} >= ADDR_TOP - 33'(ADDR_LIMIT) && {1'b0, addr} + 33'(bytes) <= ADDR_TOP));
      end
      if (!start && req_wait_q[c]) begin
        assume (wr_req_valid[c]);
        assume (addr == req_addr_q[32*c+:32] && bytes == req_bytes_q[9*c+:9]);
        assume (wr_req_more[c] == req_more_q[c] && wr_req_barrier[c] == req_barrier_q[c]);
      end
    end
  end

  // STOP
  // A write that is dropped under wr_stop never reaches memory, and its
  // entry is released before its acknowledgement. The writes task keeps the
  // stop low, and the bursts task leaves it free.
`ifdef FV_COVER_WRITE
  always_comb if (!start) assume (!wr_stop);
`endif

  // MEMORY MODEL
  // A write response comes only for an ID with a burst whose address was
  // accepted and has not been answered. Responses may come before the burst's
  // data, which allows more than the bus does.
  logic [3:0] id_out[NID];
  wire aw_take = mem_aw_valid && mem_aw_ready;
  wire b_take = mem_b_valid && mem_b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NID; i++) id_out[i] <= '0;
    end else begin
      for (int i = 0; i < NID; i++) begin
        id_out[i] <= id_out[i] + 4'(aw_take && mem_aw_id == 3'(i)) - 4'(b_take && mem_b_id == 3'(i));
      end
    end
  end

  always_comb if (mem_b_valid) assume (id_out[mem_b_id] != 4'd0);

  // TRACKED WRITE
  // One accepted request, chosen by an undriven input, is followed from its
  // acceptance until its last burst has been answered. Its entry is the one
  // that turns valid in the next cycle with the request's bounds, and the
  // bursts of that entry's ID then carry its words.
  logic          pick;  // left undriven, so any acceptance may be chosen
  logic          marked;
  logic          mark_fresh;
  logic          mark_done;
  logic [NHAZ-1:0] mark_entry;  // one-hot
  logic [  31:0] mark_lo;
  logic [  31:0] mark_hi;  // last byte
  logic [   5:0] beats_left;
  logic [   3:0] mark_out;
  logic [  31:0] accept_addr;
  logic [   8:0] accept_bytes;
  logic [NHAZ-1:0] haz_valid_q;
  wire  [ NWC-1:0] accept = wr_req_valid & wr_req_ready;
  wire  [  32:0] accept_end = 33'(accept_addr) + 33'(accept_bytes) + 33'(BUS_BYTES - 1);
  wire  [  32:0] accept_beats = (accept_end >> BOFF) - 33'(accept_addr >> BOFF);
  wire  [NHAZ-1:0] entry_new = haz_valid & ~haz_valid_q;
  logic [NHAZ-1:0] entry_match;
  logic aw_mark;
  logic b_mark;
  logic [  31:0] mark_aw_q[2];  // addresses of the tracked write's unanswered bursts
  logic [   1:0] mark_aw_count;

  always_comb begin
    accept_addr  = '0;
    accept_bytes = '0;
    for (int c = 0; c < NWC; c++) begin
      if (accept[c]) begin
        accept_addr  = wr_req_addr[32*c+:32];
        accept_bytes = wr_req_bytes[9*c+:9];
      end
    end
    for (int e = 0; e < NHAZ; e++) begin
      entry_match[e] = entry_new[e] && haz_lo[32*e+:32] == mark_lo && haz_hi[32*e+:32] == mark_hi;
    end
    aw_mark = !mark_done && aw_take && (mark_entry & (NHAZ'(1) << mem_aw_id)) != '0;
    b_mark  = !mark_done && b_take && (mark_entry & (NHAZ'(1) << mem_b_id)) != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_valid_q <= '0;
      marked      <= 1'b0;
      mark_fresh  <= 1'b0;
      mark_done   <= 1'b0;
      mark_entry  <= '0;
      mark_lo     <= '0;
      mark_hi     <= '0;
      beats_left  <= '0;
      mark_out    <= '0;
    end else begin
      haz_valid_q <= haz_valid;
      mark_fresh  <= 1'b0;
      if (marked && !mark_fresh && beats_left == 6'd0 && mark_out == 4'd0) mark_done <= 1'b1;
      if (mark_fresh) mark_entry <= entry_match;
      if (aw_mark) beats_left <= beats_left - 6'(mem_aw_len) - 6'd1;
      mark_out <= mark_out + 4'(aw_mark) - 4'(b_mark);
      if (!marked && accept != '0 && pick) begin
        marked     <= 1'b1;
        mark_fresh <= 1'b1;
        mark_lo    <= accept_addr;
        mark_hi    <= accept_addr + 32'(accept_bytes) - 32'd1;
        beats_left <= 6'(accept_beats);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_aw_count <= '0;
    end else begin
      mark_aw_count <= mark_aw_count + 2'(aw_mark) - 2'(b_mark);
      if (b_mark) mark_aw_q[0] <= mark_aw_q[1];
      if (aw_mark) mark_aw_q[mark_aw_count-2'(b_mark)] <= mem_aw_addr;
    end
  end

  // PROPERTIES
  logic checking;

  always_ff @(posedge clk) checking <= !start;

`ifdef FV_COVER_BUS
  // ANNOUNCED ENTRIES
  // The write accepted in a cycle is shown with its entry and bounds, and
  // exactly the shown entry turns valid at the next edge, with those bounds.
  logic [NHAZ-1:0] next_q;
  logic [    31:0] next_lo_q;
  logic [    31:0] next_hi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_q <= '0;
    else next_q <= haz_next;
  end

  always_ff @(posedge clk) begin
    next_lo_q <= haz_next_lo;
    next_hi_q <= haz_next_hi;
  end

  always_comb begin
    if (checking) begin
      ap_next_one : assert ((haz_next & (haz_next - 1'b1)) == '0);
      ap_next_accept : assert ((haz_next != '0) == (accept != '0));
      if (accept != '0) begin
        ap_next_bounds :
        assert (haz_next_lo == accept_addr && haz_next_hi == accept_addr + 32'(accept_bytes) - 32'd1);
      end
    end
  end

  for (genvar e = 0; e < NHAZ; e++) begin : g_next
    always_comb begin
      if (checking) begin
        if (haz_valid[e] && !haz_valid_q[e]) ap_rise_announced : assert (next_q[e]);
        if (next_q[e]) begin
          ap_next_turns_valid :
          assert (haz_valid[e] && !haz_valid_q[e] &&
              haz_lo[32*e+:32] == next_lo_q && haz_hi[32*e+:32] == next_hi_q);
        end
      end
    end
  end
`endif

`ifdef FV_COVER_WRITE
  // Accepted write covered until its last response
  logic covered;
  wire  open = marked && !mark_fresh && !mark_done && (beats_left != 6'd0 || mark_out != 4'd0);

  always_comb begin
    covered = 1'b0;
    for (int e = 0; e < NHAZ; e++) begin
      if (haz_valid[e] && haz_lo[32*e+:32] <= mark_lo && mark_hi <= haz_hi[32*e+:32])
        covered = 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      ap_one_accept : assert ($countones(accept) <= 1);
      if (mark_fresh) ap_entry_of_write : assert ($countones(entry_match) == 1);
      if (marked && !mark_fresh && !mark_done) begin
        ap_beats_of_write : assert (beats_left <= 6'd17 && mark_out <= 4'd2);
      end
      if (open) ap_write_covered : assert (covered);
      if (b_mark) begin
        ap_answer_count : assert (mark_aw_count != 2'd0);
        ap_answer_first_byte :
        assert (answer_addr == ((mark_aw_q[0] < mark_lo) ? mark_lo : mark_aw_q[0]));
      end
    end
  end
`endif

`ifdef FV_COVER_BUS
  // Bursts on the bus covered by the entry of their ID
  logic [NHAZ*32-1:0] haz_lo_q;
  logic [NHAZ*32-1:0] haz_hi_q;

  always_ff @(posedge clk) begin
    haz_lo_q <= haz_lo;
    haz_hi_q <= haz_hi;
  end

  // A burst may end at 2^32, so burst ends are formed in 33 bits.
  wire [32:0] aw_end = 33'(mem_aw_addr) + ((33'(mem_aw_len) + 33'd1) << BOFF);

  for (genvar e = 0; e < NHAZ; e++) begin : g_entry
    wire [31:0] lo = haz_lo[32*e+:32];
    wire [31:0] hi = haz_hi[32*e+:32];
    wire [31:0] lo_word = {lo[31:BOFF], {BOFF{1'b0}}};
    wire [32:0] hi_end = {1'b0, hi[31:BOFF], {BOFF{1'b0}}} + 33'(BUS_BYTES);  // end of the last bus word

    always_comb begin
      if (checking) begin
        if (id_out[e] != 4'd0) ap_burst_covered : assert (haz_valid[e]);
        if (mem_aw_valid && mem_aw_id == 3'(e)) begin
          ap_aw_valid_entry : assert (haz_valid[e]);
          ap_aw_covered : assert (lo_word <= mem_aw_addr && aw_end <= hi_end);
        end
        if (haz_valid_q[e] && haz_valid[e]) begin
          ap_bounds_hold : assert (lo == haz_lo_q[32*e+:32] && hi == haz_hi_q[32*e+:32]);
        end
      end
    end
  end

  for (genvar i = NHAZ; i < NID; i++) begin : g_unused_id
    always_comb if (checking && mem_aw_valid) ap_aw_id_entry : assert (mem_aw_id != 3'(i));
  end
`endif

endmodule

bind ldm_wr ldm_wr_fv #(
    .NWC      (NWC),
    .BUS_BYTES(BUS_BYTES),
    .NHAZ     (NHAZ)
) u_wr_fv (.*);
