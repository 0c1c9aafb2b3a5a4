// Optimizer entry table: rows held from read-out to slot free, and their buffer spans.
module ldm_opt_entries #(
    parameter integer NENT   = 16,
    parameter integer ENT_W  = 4,
    parameter integer NSPAN  = 8,
    parameter integer SPAN_W = 3,
    parameter integer HELD_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire              go,
    input wire              halt,
    input wire              cfg_adagrad,
    input wire [SPAN_W-1:0] cfg_span_mask,

    // ALLOCATION
    input  wire              alloc,
    input  wire              grad_end,          // last group of a row enters the gradient buffer
    input  wire [ ENT_W-1:0] grad_ent,
    input  wire [      15:0] hd_row,
    input  wire [       7:0] hd_slot,
    input  wire              alloc_held,        // the row is held, neither read nor written
    input  wire              alloc_held_state,  // only its state word had failed
    input  wire [HELD_W-1:0] alloc_held_index,
    output wire              can_alloc,
    output reg  [ ENT_W-1:0] alloc_ptr,
    output reg  [SPAN_W-1:0] span_ptr,
    output reg  [  NENT-1:0] ent_valid,

    // GRADIENT SUMS
    input wire             sq_valid,
    input wire [ENT_W-1:0] sq_ent,
    input wire [     37:0] sq_sum,

    // READS
    input  wire              addr_valid,
    input  wire [ ENT_W-1:0] addr_ent,
    input  wire [      31:0] addr_row,
    input  wire              row_rsp_end,
    input  wire              row_rsp_bad,
    input  wire              state_rsp_end,
    input  wire              state_rsp_err,
    input  wire [      31:0] state_rsp_word,
    output wire [SPAN_W-1:0] rsp_row_span,

    // PARAMETERS
    output wire             launch,
    output reg  [ENT_W-1:0] launch_ptr,
    output wire [     37:0] launch_sumsq,
    output wire [     31:0] launch_state,
    input  wire             par_valid,
    input  wire [ENT_W-1:0] par_ent,
    input  wire [     31:0] par_mult,
    input  wire [      6:0] par_shift,
    input  wire [     31:0] par_state,

    // DECISION
    input  wire              decide,
    input  wire              decide_write,
    output wire              comp_ready,
    output reg  [ ENT_W-1:0] comp_ptr,
    output wire              comp_read,
    output wire              comp_rd_err,
    output wire              comp_row_err,     // the row read failed, not only the state word
    output wire              comp_held,
    output wire              comp_held_state,
    output wire [HELD_W-1:0] comp_held_index,
    output wire [SPAN_W-1:0] comp_span,
    output wire [      15:0] comp_row,
    output wire [      31:0] comp_addr,
    output wire [      31:0] comp_mult,
    output wire [       6:0] comp_shift,
    output wire [      31:0] comp_state,

    // LANE ISSUE
    input wire              wb_issue,
    input wire              wb_last,
    input wire [SPAN_W-1:0] wb_span,

    // ACKNOWLEDGEMENTS
    input wire             row_ack_valid,
    input wire             row_ack_err,
    input wire             row_ack_drop,     // dropped by the write engine, never written
    input wire [ENT_W-1:0] row_ack_ent,
    input wire             state_ack_valid,
    input wire             state_ack_err,
    input wire             state_ack_drop,
    input wire [ENT_W-1:0] state_ack_ent,
    input wire             drop_ack_valid,
    input wire [ENT_W-1:0] drop_ack_ent,

    // FAILED WRITE-BACKS
    output wire        fail_valid,
    output wire [ 7:0] fail_slot,
    output wire [15:0] fail_row,
    output wire        fail_row_err,

    // SLOT FREES TO THE DEDUPLICATOR
    output wire       free_cut,  // a row whose read failed or that is held leaves
    output reg        sf_valid,
    output reg  [7:0] sf_slot,
    output reg        sf_ok
);

  localparam [ENT_W-1:0] ENT_ONE = 1;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;

  integer              e;
  integer              k;

  // ENTRIES
  reg     [  NENT-1:0] ent_read;  // row and state reads issued
  reg     [  NENT-1:0] ent_grad_in;  // gradient in the buffer
  reg     [  NENT-1:0] ent_grad_done;  // sum of squares taken
  reg     [  NENT-1:0] ent_row_done;
  reg     [  NENT-1:0] ent_state_done;
  reg     [  NENT-1:0] ent_rd_err;
  reg     [  NENT-1:0] ent_row_err;
  reg     [  NENT-1:0] ent_launched;
  reg     [  NENT-1:0] ent_param_done;
  reg     [  NENT-1:0] ent_decided;
  reg     [  NENT-1:0] ent_write;
  reg     [  NENT-1:0] ent_row_acked;
  reg     [  NENT-1:0] ent_state_acked;
  reg     [  NENT-1:0] ent_row_wr_err;
  reg     [  NENT-1:0] ent_state_wr_err;
  reg     [  NENT-1:0] ent_dropped;  // dropped, row never written
  reg     [  NENT-1:0] ent_held;
  reg     [  NENT-1:0] ent_held_state;
  reg     [HELD_W-1:0] ent_held_index                             [ 0:NENT-1];
  reg     [      15:0] ent_row                                    [ 0:NENT-1];
  reg     [       7:0] ent_slot                                   [ 0:NENT-1];
  reg     [      31:0] ent_addr                                   [ 0:NENT-1];
  reg     [SPAN_W-1:0] ent_span                                   [ 0:NENT-1];

  reg     [ ENT_W-1:0] free_ptr;
  reg     [ ENT_W-1:0] rsp_row_ptr;
  reg     [ ENT_W-1:0] rsp_state_ptr;

  // BUFFER SPANS
  // A span holds a row's gradient, row words and parameters until the lanes
  // have read its last group. The entry stays until the acknowledgements.
  reg     [ NSPAN-1:0] span_busy;
  reg     [ NSPAN-1:0] span_release;
  reg     [      37:0] span_sumsq                                 [0:NSPAN-1];
  reg     [      31:0] span_old_state                             [0:NSPAN-1];
  reg     [      31:0] span_mult                                  [0:NSPAN-1];
  reg     [       6:0] span_shift                                 [0:NSPAN-1];
  reg     [      31:0] span_new_state                             [0:NSPAN-1];

  // ROWS IN USE
  // A read-out of a row that an entry still holds waits until that entry frees,
  // so the row is read again only after its write-back is acknowledged.
  reg                  row_busy;

  always @* begin
    row_busy = 1'b0;
    for (e = 0; e < NENT; e = e + 1) begin
      if (ent_valid[e] && ent_row[e] == hd_row) row_busy = 1'b1;
    end
  end

  assign can_alloc = !ent_valid[alloc_ptr] && !span_busy[span_ptr] && !row_busy;

  // ENTRY READ PORTS
  wire [SPAN_W-1:0] launch_span = ent_span[launch_ptr];

  // SGD needs neither the sum of squares nor the state word, so its row starts
  // the parameter pipeline at once and the pipeline's latency overlaps the read.
  assign launch = ent_valid[launch_ptr] && !ent_launched[launch_ptr] &&
      (!cfg_adagrad || (ent_grad_done[launch_ptr] &&
                        (!ent_read[launch_ptr] || ent_state_done[launch_ptr])));
  assign launch_sumsq = span_sumsq[launch_span];
  assign launch_state = span_old_state[launch_span];

  // The last beat of the row read lets the decision take the row in the same cycle.
  wire comp_row_now = row_rsp_end && (rsp_row_ptr == comp_ptr);

  assign comp_ready = ent_valid[comp_ptr] && ent_param_done[comp_ptr] && ent_grad_in[comp_ptr] &&
      !ent_decided[comp_ptr] && (ent_row_done[comp_ptr] || comp_row_now || !ent_read[comp_ptr]);
  assign comp_read = ent_read[comp_ptr];
  assign comp_rd_err = ent_rd_err[comp_ptr] || (comp_row_now && row_rsp_bad);
  assign comp_row_err = ent_row_err[comp_ptr] || (comp_row_now && row_rsp_bad);
  assign comp_held = ent_held[comp_ptr];
  assign comp_held_state = ent_held_state[comp_ptr];
  assign comp_held_index = ent_held_index[comp_ptr];
  assign comp_span = ent_span[comp_ptr];
  assign comp_row = ent_row[comp_ptr];
  assign comp_addr = ent_addr[comp_ptr];
  assign comp_mult = span_mult[comp_span];
  assign comp_shift = span_shift[comp_span];
  assign comp_state = span_new_state[comp_span];

  assign rsp_row_span = ent_span[rsp_row_ptr];

  // SPAN RELEASE
  // A span is released a cycle after its last read so that a new row never
  // writes a word in the cycle it is read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_release <= {NSPAN{1'b0}};
    end else begin
      for (k = 0; k < NSPAN; k = k + 1) begin
        span_release[k] <= (wb_issue && wb_last && (wb_span == k[SPAN_W-1:0])) ||
            (decide && !decide_write && (comp_span == k[SPAN_W-1:0]));
      end
    end
  end

  // SLOT FREE
  // An acknowledgement of the entry at the free pointer frees it in the same
  // cycle.
  wire row_ack_now = row_ack_valid && (row_ack_ent == free_ptr);
  wire state_ack_now = state_ack_valid && (state_ack_ent == free_ptr);
  wire drop_ack_now = drop_ack_valid && (drop_ack_ent == free_ptr);
  wire row_bus_err = row_ack_err && !row_ack_drop;
  wire state_bus_err = state_ack_err && !state_ack_drop;
  wire free_row_acked = ent_row_acked[free_ptr] || row_ack_now || drop_ack_now;
  wire free_state_acked = ent_state_acked[free_ptr] || state_ack_now || drop_ack_now;
  wire free_row_err = ent_row_wr_err[free_ptr] || (row_ack_now && row_bus_err);
  wire free_state_err = ent_state_wr_err[free_ptr] || (state_ack_now && state_bus_err);
  wire free_dropped = ent_dropped[free_ptr] || drop_ack_now || (row_ack_now && row_ack_drop) ||
      (state_ack_now && state_ack_drop);
  wire free_ready = ent_valid[free_ptr] && ent_decided[free_ptr] &&
      (!ent_write[free_ptr] || (free_row_acked && (!cfg_adagrad || free_state_acked)));
  wire free_wr_err = free_row_err || free_state_err;
  wire free_ok = ent_write[free_ptr] && !free_wr_err && !free_dropped;

  assign free_cut = free_ready && (ent_rd_err[free_ptr] || ent_held[free_ptr]);

  // A row whose row or state word write met a bus error is left undefined.
  // A dropped request never reached memory and only keeps the slot.
  assign fail_valid = free_ready && ent_write[free_ptr] && free_wr_err;
  assign fail_slot = ent_slot[free_ptr];
  assign fail_row = ent_row[free_ptr];
  assign fail_row_err = free_row_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_valid <= 1'b0;
      sf_slot  <= 8'd0;
      sf_ok    <= 1'b0;
    end else begin
      sf_valid <= free_ready;
      if (free_ready) begin
        sf_slot <= ent_slot[free_ptr];
        sf_ok   <= free_ok;
      end
    end
  end

  // ENTRY AND SPAN STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid        <= {NENT{1'b0}};
      ent_read         <= {NENT{1'b0}};
      ent_grad_in      <= {NENT{1'b0}};
      ent_grad_done    <= {NENT{1'b0}};
      ent_row_done     <= {NENT{1'b0}};
      ent_state_done   <= {NENT{1'b0}};
      ent_rd_err       <= {NENT{1'b0}};
      ent_row_err      <= {NENT{1'b0}};
      ent_launched     <= {NENT{1'b0}};
      ent_param_done   <= {NENT{1'b0}};
      ent_decided      <= {NENT{1'b0}};
      ent_write        <= {NENT{1'b0}};
      ent_row_acked    <= {NENT{1'b0}};
      ent_state_acked  <= {NENT{1'b0}};
      ent_row_wr_err   <= {NENT{1'b0}};
      ent_state_wr_err <= {NENT{1'b0}};
      ent_dropped      <= {NENT{1'b0}};
      ent_held         <= {NENT{1'b0}};
      ent_held_state   <= {NENT{1'b0}};
      span_busy        <= {NSPAN{1'b0}};
      span_ptr         <= {SPAN_W{1'b0}};
      alloc_ptr        <= {ENT_W{1'b0}};
      launch_ptr       <= {ENT_W{1'b0}};
      comp_ptr         <= {ENT_W{1'b0}};
      free_ptr         <= {ENT_W{1'b0}};
      rsp_row_ptr      <= {ENT_W{1'b0}};
      rsp_state_ptr    <= {ENT_W{1'b0}};
    end else if (go) begin
      span_ptr      <= {SPAN_W{1'b0}};
      alloc_ptr     <= {ENT_W{1'b0}};
      launch_ptr    <= {ENT_W{1'b0}};
      comp_ptr      <= {ENT_W{1'b0}};
      free_ptr      <= {ENT_W{1'b0}};
      rsp_row_ptr   <= {ENT_W{1'b0}};
      rsp_state_ptr <= {ENT_W{1'b0}};
    end else begin
      span_busy <= span_busy & ~span_release;
      if (alloc) begin
        ent_valid[alloc_ptr]        <= 1'b1;
        ent_read[alloc_ptr]         <= !halt && !alloc_held;
        ent_grad_in[alloc_ptr]      <= 1'b0;
        ent_grad_done[alloc_ptr]    <= 1'b0;
        ent_row_done[alloc_ptr]     <= 1'b0;
        ent_state_done[alloc_ptr]   <= 1'b0;
        ent_rd_err[alloc_ptr]       <= 1'b0;
        ent_row_err[alloc_ptr]      <= 1'b0;
        ent_launched[alloc_ptr]     <= 1'b0;
        ent_param_done[alloc_ptr]   <= 1'b0;
        ent_decided[alloc_ptr]      <= 1'b0;
        ent_write[alloc_ptr]        <= 1'b0;
        ent_row_acked[alloc_ptr]    <= 1'b0;
        ent_state_acked[alloc_ptr]  <= 1'b0;
        ent_row_wr_err[alloc_ptr]   <= 1'b0;
        ent_state_wr_err[alloc_ptr] <= 1'b0;
        ent_dropped[alloc_ptr]      <= 1'b0;
        ent_held[alloc_ptr]         <= alloc_held;
        ent_held_state[alloc_ptr]   <= alloc_held_state;
        span_busy[span_ptr]         <= 1'b1;
        alloc_ptr                   <= alloc_ptr + ENT_ONE;
        span_ptr                    <= (span_ptr + SPAN_ONE) & cfg_span_mask;
      end
      if (grad_end) ent_grad_in[grad_ent] <= 1'b1;
      if (sq_valid) ent_grad_done[sq_ent] <= 1'b1;
      if (row_rsp_end) begin
        ent_row_done[rsp_row_ptr] <= 1'b1;
        if (row_rsp_bad) begin
          ent_rd_err[rsp_row_ptr]  <= 1'b1;
          ent_row_err[rsp_row_ptr] <= 1'b1;
        end
        rsp_row_ptr <= rsp_row_ptr + ENT_ONE;
      end
      if (state_rsp_end) begin
        ent_state_done[rsp_state_ptr] <= 1'b1;
        if (state_rsp_err) ent_rd_err[rsp_state_ptr] <= 1'b1;
        rsp_state_ptr <= rsp_state_ptr + ENT_ONE;
      end
      if (launch) begin
        ent_launched[launch_ptr] <= 1'b1;
        launch_ptr               <= launch_ptr + ENT_ONE;
      end
      if (par_valid) ent_param_done[par_ent] <= 1'b1;
      if (decide) begin
        ent_decided[comp_ptr] <= 1'b1;
        ent_write[comp_ptr]   <= decide_write;
        comp_ptr              <= comp_ptr + ENT_ONE;
      end
      if (row_ack_valid) begin
        ent_row_acked[row_ack_ent] <= 1'b1;
        if (row_bus_err) ent_row_wr_err[row_ack_ent] <= 1'b1;
        if (row_ack_drop) ent_dropped[row_ack_ent] <= 1'b1;
      end
      if (state_ack_valid) begin
        ent_state_acked[state_ack_ent] <= 1'b1;
        if (state_bus_err) ent_state_wr_err[state_ack_ent] <= 1'b1;
        if (state_ack_drop) ent_dropped[state_ack_ent] <= 1'b1;
      end
      if (drop_ack_valid) begin
        ent_row_acked[drop_ack_ent]   <= 1'b1;
        ent_state_acked[drop_ack_ent] <= 1'b1;
        ent_dropped[drop_ack_ent]     <= 1'b1;
      end
      if (free_ready) begin
        ent_valid[free_ptr] <= 1'b0;
        free_ptr            <= free_ptr + ENT_ONE;
      end
    end
  end

  // Entry and span payloads are data and need no reset.
  always @(posedge clk) begin
    if (alloc) begin
      ent_row[alloc_ptr] <= hd_row;
      ent_slot[alloc_ptr] <= hd_slot;
      ent_held_index[alloc_ptr] <= alloc_held_index;
      ent_span[alloc_ptr] <= span_ptr;
    end
    if (addr_valid) ent_addr[addr_ent] <= addr_row;
    if (sq_valid) span_sumsq[ent_span[sq_ent]] <= sq_sum;
    if (state_rsp_end) span_old_state[ent_span[rsp_state_ptr]] <= state_rsp_word;
    if (par_valid) begin
      span_mult[ent_span[par_ent]]      <= par_mult;
      span_shift[ent_span[par_ent]]     <= par_shift;
      span_new_state[ent_span[par_ent]] <= par_state;
    end
  end

endmodule
