// Bound checker for the merge datapath: requests, entry order, write data and the report.
module ldm_dfb_merge_chk #(
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = 32
) (
    input wire clk,
    input wire rst_n,

    input wire        go,
    input wire        halt,
    input wire        running,
    input wire        opened,
    input wire        end_seen,
    input wire        walk_start,
    input wire        wr_step,
    input wire        wr_settled,
    input wire [15:0] start_row,
    input wire [ 7:0] start_elem,
    input wire [ 7:0] dim,
    input wire [15:0] stride,
    input wire [20:0] count,
    input wire [31:0] base,
    input wire [31:0] snap,
    input wire [31:0] cfg_snap_out,

    input wire        ent_valid,
    input wire        ent_ready,
    input wire        ent_end,
    input wire [20:0] ent_index,
    input wire [31:0] ent_value,
    input wire        head_valid,
    input wire        head_ready,
    input wire        head_end,
    input wire [20:0] head_index,
    input wire        take_entry,
    input wire        issue,
    input wire [20:0] m_hi,
    input wire        word_take,
    input wire        word_last,

    input wire [$clog2(256/BUS_BYTES):0] tab_avail,
    input wire [$clog2(256/BUS_BYTES):0] snp_avail,
    input wire [                    2:0] inflight,
    input wire [                    7:0] tab_open,

    input wire        snap_req_valid,
    input wire        snap_req_ready,
    input wire [31:0] snap_req_addr,
    input wire [ 8:0] snap_req_bytes,
    input wire        snap_rsp_last,

    input wire             mtab_req_valid,
    input wire             mtab_req_ready,
    input wire [     31:0] mtab_req_addr,
    input wire [      8:0] mtab_req_bytes,
    input wire [     23:0] mtab_req_item,
    input wire [      7:0] mtab_req_row_elem,
    input wire [      7:0] mtab_req_row_dim,
    input wire             mtab_dat_valid,
    input wire             mtab_dat_ready,
    input wire [BUS_W-1:0] mtab_dat_data,
    input wire             mtab_dat_last,
    input wire             mtab_ack_valid,

    input wire             msnap_req_valid,
    input wire             msnap_req_ready,
    input wire [     31:0] msnap_req_addr,
    input wire [      8:0] msnap_req_bytes,
    input wire [     23:0] msnap_req_item,
    input wire [      7:0] msnap_req_row_elem,
    input wire [      7:0] msnap_req_row_dim,
    input wire             msnap_dat_valid,
    input wire             msnap_dat_ready,
    input wire [BUS_W-1:0] msnap_dat_data,
    input wire             msnap_dat_last,
    input wire             msnap_ack_valid,

    input wire done,
    input wire busy
);

  // The unit's clock is gated and stops during reset, so the first sample
  // after reset is stale until one edge has passed.
  reg past_valid;
  reg reset_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      reset_seen <= 1'b1;
    end else begin
      past_valid <= 1'b1;
    end
  end

  localparam integer OUT_DEPTH = 256 / BUS_BYTES;

  wire snap_fire = snap_req_valid && snap_req_ready;
  wire tab_fire = mtab_req_valid && mtab_req_ready;
  wire snp_fire = msnap_req_valid && msnap_req_ready;
  wire tab_dat_fire = mtab_dat_valid && mtab_dat_ready;
  wire snp_dat_fire = msnap_dat_valid && msnap_dat_ready;

  // REGION MODEL
  // Requests follow from the region's flat bounds, independently of the walks.
  // Packed rows are cut into runs of 128 elements from the region's first
  // element, and padded rows into row parts.
  reg [31:0] region_lo;
  reg [31:0] region_hi;
  reg [31:0] first_row;
  reg        packed_rows;
  reg [31:0] read_req;
  reg [31:0] tab_req;
  reg [31:0] snp_req;

  function automatic [31:0] part_lo(input [31:0] row);
    part_lo = (row * dim > region_lo) ? row * dim : region_lo;
  endfunction

  function automatic [31:0] part_hi(input [31:0] row);
    part_hi = ((row + 1) * dim < region_hi) ? (row + 1) * dim : region_hi;
  endfunction

  function automatic [31:0] part_off(input [31:0] row);
    part_off = row * stride + 2 * (part_lo(row) - row * dim);
  endfunction

  function automatic [31:0] req_lo(input [31:0] k);
    req_lo = packed_rows ? region_lo + 128 * k : part_lo(first_row + k);
  endfunction
  function automatic [31:0] req_hi(input [31:0] k);
    if (packed_rows) req_hi = (region_lo + 128 * (k + 1) < region_hi) ? region_lo + 128 * (k + 1) : region_hi;
    else req_hi = part_hi(first_row + k);
  endfunction
  function automatic [31:0] req_off(input [31:0] k);
    req_off = packed_rows ? 2 * req_lo(k) : part_off(first_row + k);
  endfunction
  function automatic [31:0] req_bytes(input [31:0] k);
    req_bytes = 2 * (req_hi(k) - req_lo(k));
  endfunction

  // WRITE DATA MODEL
  reg [31:0] tab_owed;
  reg [31:0] snp_owed;
  reg [31:0] tab_left;  // words left in the request being sent
  reg [31:0] snp_left;
  reg [31:0] tab_words_q[0:15];
  reg [31:0] snp_words_q[0:15];
  reg [3:0] tab_head;
  reg [3:0] tab_tail;
  reg [3:0] snp_head;
  reg [3:0] snp_tail;
  reg [31:0] tab_acks;
  reg [31:0] snp_acks;
  reg issued_any;
  reg [20:0] issued_hi;
  reg taken_any;
  reg [20:0] taken_index;

  wire [31:0] tab_req_words = ({23'd0, mtab_req_bytes} + BUS_BYTES - 1) / BUS_BYTES;
  wire [31:0] snp_req_words = ({23'd0, msnap_req_bytes} + BUS_BYTES - 1) / BUS_BYTES;
  wire [31:0] tab_expect_left = (tab_left == 32'd0) ? tab_words_q[tab_head] : tab_left;
  wire [31:0] snp_expect_left = (snp_left == 32'd0) ? snp_words_q[snp_head] : snp_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_lo  <= 32'd0;
      region_hi  <= 32'd0;
      first_row  <= 32'd0;
      packed_rows <= 1'b0;
      read_req   <= 32'd0;
      tab_req    <= 32'd0;
      snp_req    <= 32'd0;
      tab_owed   <= 32'd0;
      snp_owed   <= 32'd0;
      tab_left   <= 32'd0;
      snp_left   <= 32'd0;
      tab_head   <= 4'd0;
      tab_tail   <= 4'd0;
      snp_head   <= 4'd0;
      snp_tail   <= 4'd0;
      tab_acks   <= 32'd0;
      snp_acks   <= 32'd0;
      issued_any <= 1'b0;
      issued_hi  <= 21'd0;
      taken_any  <= 1'b0;
      taken_index <= 21'd0;
    end else begin
      if (go) begin
        issued_any <= 1'b0;
        issued_hi  <= 21'd0;
        taken_any  <= 1'b0;
      end
      if (take_entry) begin
        taken_any   <= 1'b1;
        taken_index <= head_index;
      end
      if (walk_start) begin
        region_lo <= {16'd0, start_row} * {24'd0, dim} + {24'd0, start_elem};
        region_hi <= {16'd0, start_row} * {24'd0, dim} + {24'd0, start_elem} + {11'd0, count};
        first_row <= {16'd0, start_row};
        packed_rows <= (stride == 2 * dim);
        read_req  <= 32'd0;
        tab_req   <= 32'd0;
        snp_req   <= 32'd0;
      end
      if (snap_fire) read_req <= read_req + 32'd1;
      if (tab_fire) begin
        tab_req               <= tab_req + 32'd1;
        tab_words_q[tab_tail] <= tab_req_words;
        tab_tail              <= tab_tail + 4'd1;
      end
      if (snp_fire) begin
        snp_req               <= snp_req + 32'd1;
        snp_words_q[snp_tail] <= snp_req_words;
        snp_tail              <= snp_tail + 4'd1;
      end
      tab_owed <= tab_owed + (tab_fire ? tab_req_words : 32'd0) - {31'd0, tab_dat_fire};
      snp_owed <= snp_owed + (snp_fire ? snp_req_words : 32'd0) - {31'd0, snp_dat_fire};
      tab_acks <= tab_acks + {31'd0, tab_fire} - {31'd0, mtab_ack_valid};
      snp_acks <= snp_acks + {31'd0, snp_fire} - {31'd0, msnap_ack_valid};
      if (tab_dat_fire) begin
        if (tab_left == 32'd0) begin
          tab_left <= tab_words_q[tab_head] - 32'd1;
          tab_head <= tab_head + 4'd1;
        end else tab_left <= tab_left - 32'd1;
      end
      if (snp_dat_fire) begin
        if (snp_left == 32'd0) begin
          snp_left <= snp_words_q[snp_head] - 32'd1;
          snp_head <= snp_head + 4'd1;
        end else snp_left <= snp_left - 32'd1;
      end
      if (issue) begin
        issued_any <= 1'b1;
        issued_hi  <= m_hi;
      end
    end
  end

  // RESET STATE
  // Control state must be cleared by the reset, not by the next job, so it is
  // checked at the unit's first clock edge.
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen && !past_valid |-> tab_open == 8'd0);

  // HANDSHAKES
  a_snap_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   snap_req_valid && !snap_req_ready |=> snap_req_valid && $stable(
      {snap_req_addr, snap_req_bytes}
  ));
  a_tab_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   mtab_req_valid && !mtab_req_ready |=> mtab_req_valid && $stable(
      {mtab_req_addr, mtab_req_bytes, mtab_req_item}
  ));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   msnap_req_valid && !msnap_req_ready |=> msnap_req_valid && $stable(
      {msnap_req_addr, msnap_req_bytes, msnap_req_item}
  ));
  a_tab_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   mtab_dat_valid && !mtab_dat_ready |=> mtab_dat_valid && $stable(
      {mtab_dat_data, mtab_dat_last}
  ));
  a_snp_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   msnap_dat_valid && !msnap_dat_ready |=> msnap_dat_valid && $stable(
      {msnap_dat_data, msnap_dat_last}
  ));

  // REQUESTS
  // Every read and write covers exactly its request of the region, and a
  // write request names the row and element of its first byte.
  a_snap_request :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   snap_req_valid |-> (req_hi(read_req) > req_lo(read_req)) &&
                   (snap_req_addr == snap + req_off(read_req)) &&
                   ({23'd0, snap_req_bytes} == req_bytes(read_req)));
  a_tab_request :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   mtab_req_valid |-> (req_hi(tab_req) > req_lo(tab_req)) &&
                   ({8'd0, mtab_req_item} == req_lo(tab_req) / 32'(dim)) &&
                   ({24'd0, mtab_req_row_elem} == req_lo(tab_req) % 32'(dim)) && (mtab_req_row_dim == dim) &&
                   (mtab_req_addr == base + req_off(tab_req)) &&
                   ({23'd0, mtab_req_bytes} == req_bytes(tab_req)));
  a_snp_request :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   msnap_req_valid |-> (req_hi(snp_req) > req_lo(snp_req)) &&
                   ({8'd0, msnap_req_item} == req_lo(snp_req) / 32'(dim)) &&
                   ({24'd0, msnap_req_row_elem} == req_lo(snp_req) % 32'(dim)) && (msnap_req_row_dim == dim) &&
                   (msnap_req_addr == cfg_snap_out + req_off(snp_req)) &&
                   ({23'd0, msnap_req_bytes} == req_bytes(snp_req)));
  // The write walk's row has caught up before its next request
  a_write_row_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) wr_step |-> wr_settled);

  // Nothing is read or written before every packet passed the check pass,
  // and nothing new starts after a stop.
  a_snap_opened :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) snap_req_valid |-> opened);
  a_tab_opened :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) mtab_req_valid |-> opened);
  a_snp_opened :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) msnap_req_valid |-> opened);
  a_snap_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   halt && (!snap_req_valid || snap_fire) |=> !snap_req_valid);
  a_tab_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   halt && (!mtab_req_valid || tab_fire) |=> !mtab_req_valid);
  a_snp_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   halt && (!msnap_req_valid || snp_fire) |=> !msnap_req_valid);
  a_issue_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) issue |-> !halt);

  // ENTRY ORDER
  // A word leaves for the lanes only when the next entry lies past it or the
  // entries have ended, and no entry is taken for a word already gone.
  a_word_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   issue |-> end_seen || (head_valid && (head_end || (head_index >= m_hi))));
  a_entry_after_words :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   take_entry |-> !issued_any || (head_index >= issued_hi));
  a_entry_rising :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   take_entry |-> !taken_any || (head_index > taken_index));
  a_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   running && !halt && ent_valid && !ent_ready |=>
                   ent_valid && $stable(
      {ent_end, ent_index, ent_value}
  ));
  a_entry_running :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) head_ready |-> running);
  a_entry_none_left :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !head_valid);
  a_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   word_take |-> (snap_rsp_last == word_last));

  // MERGED WORDS
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   (32'(tab_avail) + 32'(inflight) <= OUT_DEPTH) &&
                   (32'(snp_avail) + 32'(inflight) <= OUT_DEPTH));
  a_tab_dat_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   tab_dat_fire |-> tab_owed != 32'd0);
  a_snp_dat_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   snp_dat_fire |-> snp_owed != 32'd0);
  a_tab_dat_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   tab_dat_fire |-> mtab_dat_last == (tab_expect_left == 32'd1));
  a_snp_dat_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   snp_dat_fire |-> msnap_dat_last == (snp_expect_left == 32'd1));
  a_tab_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   mtab_ack_valid |-> tab_acks != 32'd0);
  a_snp_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   msnap_ack_valid |-> snp_acks != 32'd0);

  // REPORT
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
                   done |-> !busy && (tab_owed == 32'd0) && (snp_owed == 32'd0) &&
                   (tab_acks == 32'd0) && (snp_acks == 32'd0) && !snap_req_valid);
  a_go_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) go |-> !running);

endmodule

bind ldm_dfb_merge ldm_dfb_merge_chk #(
    .BUS_BYTES(BUS_BYTES),
    .BUS_W    (BUS_W)
) u_ldm_dfb_merge_chk (.*);
