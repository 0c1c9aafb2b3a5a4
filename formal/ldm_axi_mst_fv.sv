// Formal environment and channel properties of the AXI4 master, bound into ldm_axi_mst.
module ldm_axi_mst_fv (
    input logic clk,
    input logic rst_n,

    input logic        mem_ar_valid,
    input logic        mem_ar_ready,
    input logic [ 2:0] mem_ar_id,
    input logic [31:0] mem_ar_addr,
    input logic [ 3:0] mem_ar_len,
    input logic        mem_r_valid,
    input logic        mem_r_ready,
    input logic [ 2:0] mem_r_id,
    input logic [63:0] mem_r_data,
    input logic        mem_r_last,
    input logic        mem_r_err,
    input logic        mem_aw_valid,
    input logic        mem_aw_ready,
    input logic [ 2:0] mem_aw_id,
    input logic [31:0] mem_aw_addr,
    input logic [ 3:0] mem_aw_len,
    input logic        mem_w_valid,
    input logic        mem_w_ready,
    input logic [63:0] mem_w_data,
    input logic [ 7:0] mem_w_strb,
    input logic        mem_w_last,
    input logic        mem_b_valid,
    input logic        mem_b_ready,
    input logic [ 2:0] mem_b_id,
    input logic        mem_b_err,

    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [ 2:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 2:0] m_axi_bid,
    input logic [ 1:0] m_axi_bresp,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 2:0] m_axi_arid,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [ 2:0] m_axi_rid,
    input logic [63:0] m_axi_rdata,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rlast,

    // Spare entries of the register slices, for the induction invariants
    input logic        ar_spare_valid,
    input logic [38:0] ar_spare_data,
    input logic        r_spare_valid,
    input logic [68:0] r_spare_data,
    input logic        aw_spare_valid,
    input logic [38:0] aw_spare_data,
    input logic        b_spare_valid,
    input logic [ 3:0] b_spare_data,
    input logic        w_spare_valid,
    input logic [72:0] w_spare_data
);

  localparam int NID = 8;
  localparam int ADDR_REC = 3 + 32 + 4;
  localparam int W_REC = 1 + 8 + 64;
  localparam int R_REC = 3 + 1 + 1 + 64;
  localparam int B_REC = 3 + 1;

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

  wire mem_ar_fire = mem_ar_valid && mem_ar_ready;
  wire mem_r_fire = mem_r_valid && mem_r_ready;
  wire mem_aw_fire = mem_aw_valid && mem_aw_ready;
  wire mem_w_fire = mem_w_valid && mem_w_ready;
  wire mem_b_fire = mem_b_valid && mem_b_ready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  wire [ADDR_REC-1:0] mem_ar_rec = {mem_ar_id, mem_ar_addr, mem_ar_len};
  wire [ADDR_REC-1:0] mem_aw_rec = {mem_aw_id, mem_aw_addr, mem_aw_len};
  wire [W_REC-1:0] mem_w_rec = {mem_w_last, mem_w_strb, mem_w_data};
  wire [R_REC-1:0] mem_r_rec = {mem_r_id, mem_r_err, mem_r_last, mem_r_data};
  wire [B_REC-1:0] mem_b_rec = {mem_b_id, mem_b_err};
  wire [ADDR_REC-1:0] ar_rec = {m_axi_arid, m_axi_araddr, m_axi_arlen[3:0]};
  wire [ADDR_REC-1:0] aw_rec = {m_axi_awid, m_axi_awaddr, m_axi_awlen[3:0]};
  wire [W_REC-1:0] w_rec = {m_axi_wlast, m_axi_wstrb, m_axi_wdata};
  wire [R_REC-1:0] r_rec = {m_axi_rid, m_axi_rresp != 2'b00, m_axi_rlast, m_axi_rdata};
  wire [B_REC-1:0] b_rec = {m_axi_bid, m_axi_bresp != 2'b00};

  // HELD INPUTS
  // Both partners hold a transfer until it is taken. Data words are zero,
  // because each channel is one register slice, whose own proof follows its
  // beats bit for bit at any width.
  logic mem_ar_wait;
  logic mem_aw_wait;
  logic mem_w_wait;
  logic r_wait;
  logic b_wait;
  logic [ADDR_REC-1:0] mem_ar_rec_q;
  logic [ADDR_REC-1:0] mem_aw_rec_q;
  logic [W_REC-1:0] mem_w_rec_q;
  logic [R_REC-1:0] r_rec_q;
  logic [B_REC-1:0] b_rec_q;

  always_ff @(posedge clk) begin
    mem_ar_wait  <= mem_ar_valid && !mem_ar_ready;
    mem_aw_wait  <= mem_aw_valid && !mem_aw_ready;
    mem_w_wait   <= mem_w_valid && !mem_w_ready;
    r_wait       <= m_axi_rvalid && !m_axi_rready;
    b_wait       <= m_axi_bvalid && !m_axi_bready;
    mem_ar_rec_q <= mem_ar_rec;
    mem_aw_rec_q <= mem_aw_rec;
    mem_w_rec_q  <= mem_w_rec;
    r_rec_q      <= r_rec;
    b_rec_q      <= b_rec;
  end

  always_comb begin
    assume (mem_w_data == '0 && m_axi_rdata == '0);
    if (!start) begin
      if (mem_ar_wait) assume (mem_ar_valid && mem_ar_rec == mem_ar_rec_q);
      if (mem_aw_wait) assume (mem_aw_valid && mem_aw_rec == mem_aw_rec_q);
      if (mem_w_wait) assume (mem_w_valid && mem_w_rec == mem_w_rec_q);
      if (r_wait) assume (m_axi_rvalid && r_rec == r_rec_q);
      if (b_wait) assume (m_axi_bvalid && b_rec == b_rec_q);
    end
  end

  // CHANNEL HOLDS
  logic arvalid_q;
  logic arready_q;
  logic awvalid_q;
  logic awready_q;
  logic wvalid_q;
  logic wready_q;
  logic mem_r_valid_q;
  logic mem_r_ready_q;
  logic mem_b_valid_q;
  logic mem_b_ready_q;
  logic [ADDR_REC-1:0] ar_rec_q;
  logic [ADDR_REC-1:0] aw_rec_q;
  logic [W_REC-1:0] w_rec_q;
  logic [R_REC-1:0] mem_r_rec_q;
  logic [B_REC-1:0] mem_b_rec_q;

  always_ff @(posedge clk) begin
    arvalid_q     <= m_axi_arvalid;
    arready_q     <= m_axi_arready;
    awvalid_q     <= m_axi_awvalid;
    awready_q     <= m_axi_awready;
    wvalid_q      <= m_axi_wvalid;
    wready_q      <= m_axi_wready;
    mem_r_valid_q <= mem_r_valid;
    mem_r_ready_q <= mem_r_ready;
    mem_b_valid_q <= mem_b_valid;
    mem_b_ready_q <= mem_b_ready;
    ar_rec_q      <= ar_rec;
    aw_rec_q      <= aw_rec;
    w_rec_q       <= w_rec;
    mem_r_rec_q   <= mem_r_rec;
    mem_b_rec_q   <= mem_b_rec;
  end

`ifdef FV_READ
  always_comb begin
    if (checking) begin
      if (arvalid_q && !arready_q) ap_ar_hold : assert (m_axi_arvalid && ar_rec == ar_rec_q);
      if (mem_r_valid_q && !mem_r_ready_q) ap_mem_r_hold : assert (mem_r_valid && mem_r_rec == mem_r_rec_q);
    end
  end

  // READ IDS
  // The read engine reuses an ID only after the last beat of its burst has
  // reached it. The memory answers only open IDs, with len + 1 beats each.
  logic [NID-1:0] mem_rd_open;
  logic [NID-1:0] rd_open;
  logic [    4:0] rd_beats[NID];
  logic [    4:0] rd_len  [NID];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_open <= '0;
      rd_open     <= '0;
      for (int i = 0; i < NID; i++) begin
        rd_beats[i] <= '0;
        rd_len[i]   <= '0;
      end
    end else begin
      if (mem_r_fire && mem_r_last) mem_rd_open[mem_r_id] <= 1'b0;
      if (mem_ar_fire) mem_rd_open[mem_ar_id] <= 1'b1;
      if (r_fire) begin
        rd_beats[m_axi_rid] <= rd_beats[m_axi_rid] + 5'd1;
        if (m_axi_rlast) rd_open[m_axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        rd_open[m_axi_arid]  <= 1'b1;
        rd_beats[m_axi_arid] <= '0;
        rd_len[m_axi_arid]   <= {1'b0, m_axi_arlen[3:0]} + 5'd1;
      end
    end
  end

  always_comb begin
    if (rst_n && mem_ar_valid) assume (!mem_rd_open[mem_ar_id]);
    if (rst_n && m_axi_rvalid) begin
      assume (rd_open[m_axi_rid]);
      assume (m_axi_rlast == (rd_beats[m_axi_rid] + 5'd1 == rd_len[m_axi_rid]));
    end
  end

  always_comb begin
    if (checking) begin
      if (ar_fire) ap_ar_id_free : assert (!rd_open[m_axi_arid]);
      if (mem_r_valid) ap_mem_r_open : assert (mem_rd_open[mem_r_id]);
    end
  end

`ifdef FV_COVER
  // The environment lets a read ID be reused after its burst has ended.
  logic [NID-1:0] rd_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_used <= '0;
    else if (ar_fire) rd_used[m_axi_arid] <= 1'b1;
  end

  always_comb if (checking) cp_id_reused : cover (ar_fire && rd_used[m_axi_arid]);
`endif

  // An ID open on the memory port and closed on the bus has either its
  // address or its last beat inside a slice, and never both.
  wire [2:0] ar_spare_id = ar_spare_data[38:36];
  wire [2:0] r_spare_id = r_spare_data[68:66];
  wire       r_spare_last = r_spare_data[64];

  for (genvar i = 0; i < NID; i++) begin : g_inv_read
    wire ar_has = (m_axi_arvalid && m_axi_arid == 3'(i)) || (ar_spare_valid && ar_spare_id == 3'(i));
    wire r_has = (mem_r_valid && mem_r_id == 3'(i)) || (r_spare_valid && r_spare_id == 3'(i));
    wire r_has_last = (mem_r_valid && mem_r_id == 3'(i) && mem_r_last) ||
        (r_spare_valid && r_spare_id == 3'(i) && r_spare_last);

    always_comb begin
      if (!start) begin
        if (!mem_rd_open[i]) ap_inv_closed : assert (!ar_has && !r_has && !rd_open[i]);
        if (rd_open[i]) ap_inv_open : assert (!ar_has && !r_has_last && rd_len[i] != 5'd0 && rd_beats[i] < rd_len[i]);
        if (mem_rd_open[i] && !rd_open[i]) ap_inv_between : assert (ar_has != r_has_last);
        if (ar_has) ap_inv_no_beats : assert (!r_has);
      end
    end
  end

  always_comb begin
    if (!start) begin
      ap_inv_ar_spare : assert (!ar_spare_valid || (m_axi_arvalid && m_axi_arid != ar_spare_id));
      ap_inv_r_spare : assert (!r_spare_valid || mem_r_valid);
      if (r_spare_valid && mem_r_last) ap_inv_r_after_last : assert (r_spare_id != mem_r_id);
    end
  end
`endif

`ifdef FV_WRITE
  always_comb begin
    if (checking) begin
      if (awvalid_q && !awready_q) ap_aw_hold : assert (m_axi_awvalid && aw_rec == aw_rec_q);
      if (wvalid_q && !wready_q) ap_w_hold : assert (m_axi_wvalid && w_rec == w_rec_q);
      if (mem_b_valid_q && !mem_b_ready_q) ap_mem_b_hold : assert (mem_b_valid && mem_b_rec == mem_b_rec_q);
    end
  end

  // WRITE IDS
  // The memory answers only IDs with a burst that has no response yet. Up to
  // 15 bursts of one ID may be open, as for a hazard entry of the write engine.
  logic [3:0] mem_wr_count[NID];
  logic [3:0] wr_count    [NID];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NID; i++) begin
        mem_wr_count[i] <= '0;
        wr_count[i]     <= '0;
      end
    end else begin
      for (int i = 0; i < NID; i++) begin
        mem_wr_count[i] <= mem_wr_count[i] + 4'(mem_aw_fire && mem_aw_id == 3'(i)) -
            4'(mem_b_fire && mem_b_id == 3'(i));
        wr_count[i] <= wr_count[i] + 4'(aw_fire && m_axi_awid == 3'(i)) -
            4'(b_fire && m_axi_bid == 3'(i));
      end
    end
  end

  always_comb begin
    if (rst_n && m_axi_bvalid) assume (wr_count[m_axi_bid] != 4'd0);
    if (rst_n && mem_aw_valid) assume (mem_wr_count[mem_aw_id] != 4'hF);
  end

  always_comb begin
    if (checking && mem_b_valid) ap_mem_b_outstanding : assert (mem_wr_count[mem_b_id] != 4'd0);
  end

`ifdef FV_COVER
  // The environment lets two responses of one ID reach the write engine.
  logic [NID-1:0] b_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_seen <= '0;
    else if (mem_b_fire) b_seen[mem_b_id] <= 1'b1;
  end

  always_comb if (checking) cp_second_response : cover (mem_b_fire && b_seen[mem_b_id]);
`endif

  // Every burst open on the memory port is open on the bus, or has its
  // address or its response inside a slice.
  wire [2:0] aw_spare_id = aw_spare_data[38:36];
  wire [2:0] b_spare_id = b_spare_data[3:1];

  for (genvar i = 0; i < NID; i++) begin : g_inv_write
    wire [3:0] in_slices = 4'(m_axi_awvalid && m_axi_awid == 3'(i)) +
        4'(aw_spare_valid && aw_spare_id == 3'(i)) + 4'(mem_b_valid && mem_b_id == 3'(i)) +
        4'(b_spare_valid && b_spare_id == 3'(i));

    always_comb begin
      if (!start) ap_inv_write_count : assert ({1'b0, mem_wr_count[i]} == {1'b0, wr_count[i]} + 5'(in_slices));
    end
  end

  always_comb begin
    if (!start) begin
      ap_inv_aw_spare : assert (!aw_spare_valid || m_axi_awvalid);
      ap_inv_b_spare : assert (!b_spare_valid || mem_b_valid);
    end
  end
`endif

`ifdef FV_WORDER
  // WRITE BURST ORDER
  // One burst number is chosen for the run. On the memory port the write
  // engine gives that burst as many W beats as its address asks for, in
  // either order, and the property asks the same of the AXI side. The burst
  // counts stop one past the chosen number, so that they never wrap.
  logic [3:0] pick;  // left undriven, so every burst number is covered
  logic [3:0] pick_q;

  always_ff @(posedge clk) if (start) pick_q <= pick;

  wire  [4:0] after_pick = {1'b0, pick_q} + 5'd1;
  logic [4:0] mem_aw_n;
  logic [4:0] mem_w_n;
  logic [4:0] mem_w_beat;
  logic [4:0] mem_aw_beats;
  logic [4:0] mem_w_total;
  logic [4:0] aw_n;
  logic [4:0] w_n;
  logic [4:0] w_beat;
  logic [4:0] aw_beats;
  logic [4:0] w_total;
  wire        mem_aw_seen = mem_aw_n == after_pick;
  wire        mem_w_done = mem_w_n == after_pick;
  wire        aw_seen = aw_n == after_pick;
  wire        w_done = w_n == after_pick;
  wire        mem_aw_at = mem_aw_n == {1'b0, pick_q};
  wire        mem_w_at = mem_w_n == {1'b0, pick_q};
  wire        aw_at = aw_n == {1'b0, pick_q};
  wire        w_at = w_n == {1'b0, pick_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_aw_n   <= '0;
      mem_w_n    <= '0;
      mem_w_beat <= '0;
      aw_n       <= '0;
      w_n        <= '0;
      w_beat     <= '0;
    end else begin
      if (mem_aw_fire && !mem_aw_seen) begin
        mem_aw_n <= mem_aw_n + 5'd1;
        if (mem_aw_at) mem_aw_beats <= {1'b0, mem_aw_len} + 5'd1;
      end
      if (mem_w_fire) begin
        mem_w_beat <= mem_w_last ? 5'd0 : mem_w_beat + 5'd1;
        if (mem_w_last && !mem_w_done) mem_w_n <= mem_w_n + 5'd1;
        if (mem_w_last && mem_w_at) mem_w_total <= mem_w_beat + 5'd1;
      end
      if (aw_fire && !aw_seen) begin
        aw_n <= aw_n + 5'd1;
        if (aw_at) aw_beats <= {1'b0, m_axi_awlen[3:0]} + 5'd1;
      end
      if (w_fire) begin
        w_beat <= m_axi_wlast ? 5'd0 : w_beat + 5'd1;
        if (m_axi_wlast && !w_done) w_n <= w_n + 5'd1;
        if (m_axi_wlast && w_at) w_total <= w_beat + 5'd1;
      end
    end
  end

  // An address held at the port already fixes its burst's length.
  wire       mem_aw_known = mem_aw_seen || (mem_aw_valid && mem_aw_at);
  wire [4:0] mem_known_beats = mem_aw_seen ? mem_aw_beats : {1'b0, mem_aw_len} + 5'd1;
  wire       aw_known = aw_seen || (m_axi_awvalid && aw_at);
  wire [4:0] known_beats = aw_seen ? aw_beats : {1'b0, m_axi_awlen[3:0]} + 5'd1;

  always_comb begin
    if (rst_n && mem_w_valid && mem_w_at) begin
      assume (mem_w_beat < 5'd16);
      if (mem_aw_known) assume (mem_w_last == (mem_w_beat + 5'd1 == mem_known_beats));
    end
    if (rst_n && mem_aw_valid && mem_aw_at) begin
      if (mem_w_done) assume ({1'b0, mem_aw_len} + 5'd1 == mem_w_total);
      else if (mem_w_at) assume ({1'b0, mem_aw_len} >= mem_w_beat);
    end
  end

`ifdef FV_COVER
  // The environment lets the chosen burst's data end before its address.
  always_comb if (checking) cp_data_first : cover (aw_fire && aw_at && w_done && w_total > 5'd1);
`endif

  always_comb begin
    if (checking) begin
      if (m_axi_wvalid && w_at) begin
        ap_w_count : assert (w_beat < 5'd16);
        if (aw_known) ap_w_last : assert (m_axi_wlast == (w_beat + 5'd1 == known_beats));
      end
      if (m_axi_awvalid && aw_at) begin
        if (w_done) ap_w_ahead_count : assert ({1'b0, m_axi_awlen[3:0]} + 5'd1 == w_total);
        else if (w_at) ap_w_ahead_open : assert ({1'b0, m_axi_awlen[3:0]} >= w_beat);
      end
    end
  end

  // The W slice holds the beats that the memory port has given and the bus
  // has not taken. Its oldest beat is beat w_beat of burst w_n, and a beat
  // after a last one starts the next burst.
  wire [3:0] aw_spare_len = aw_spare_data[3:0];
  wire       w_spare_last = w_spare_data[72];
  wire [1:0] aw_level = 2'(m_axi_awvalid) + 2'(aw_spare_valid);
  wire [1:0] w_level = 2'(m_axi_wvalid) + 2'(w_spare_valid);
  wire [1:0] w_lasts = 2'(m_axi_wvalid && m_axi_wlast) + 2'(w_spare_valid && w_spare_last);
  wire       out_of_pick = m_axi_wvalid && w_at;
  wire       spare_of_pick = w_spare_valid && (m_axi_wlast ? (w_n + 5'd1 == {1'b0, pick_q}) : w_at);
  wire [4:0] spare_index = m_axi_wlast ? 5'd0 : w_beat + 5'd1;

  always_comb begin
    if (!start) begin
      ap_inv_n : assert (mem_aw_n <= after_pick && aw_n <= after_pick && mem_w_n <= after_pick &&
          w_n <= after_pick);
      ap_inv_w_spare : assert (!w_spare_valid || m_axi_wvalid);
      ap_inv_aw_behind : assert (!aw_spare_valid || m_axi_awvalid);
      if (!mem_aw_seen) ap_inv_aw_count : assert (mem_aw_n == aw_n + 5'(aw_level));
      else ap_inv_aw_count_end : assert (aw_n + 5'(aw_level) >= after_pick);
      if (aw_seen) ap_inv_aw_beats : assert (mem_aw_seen && aw_beats == mem_aw_beats);
      if (mem_aw_seen) ap_inv_aw_beats_range : assert (mem_aw_beats != 5'd0 && mem_aw_beats <= 5'd16);
      if (mem_aw_seen && !aw_seen) begin
        ap_inv_aw_place : assert (aw_n + 5'(aw_level) > {1'b0, pick_q} &&
            (aw_at ? {1'b0, m_axi_awlen[3:0]} : {1'b0, aw_spare_len}) + 5'd1
            == mem_aw_beats);
      end
      if (!mem_w_done) ap_inv_w_count : assert (mem_w_n == w_n + 5'(w_lasts));
      else ap_inv_w_count_end : assert (w_n + 5'(w_lasts) >= after_pick);
      if (w_spare_valid && w_spare_last) ap_inv_w_beat_a : assert (mem_w_beat == 5'd0);
      else if (m_axi_wvalid && m_axi_wlast) ap_inv_w_beat_b : assert (mem_w_beat == 5'(w_spare_valid));
      else ap_inv_w_beat_c : assert (mem_w_beat == w_beat + 5'(w_level));
      if (w_done) ap_inv_w_total : assert (mem_w_done && w_total == mem_w_total);
      if (mem_w_done && mem_aw_seen) ap_inv_w_agree : assert (mem_w_total == mem_aw_beats);
      if (mem_w_done) ap_inv_w_total_range : assert (mem_w_total != 5'd0 && mem_w_total <= 5'd16);
      if (mem_w_at && mem_aw_seen) ap_inv_w_open : assert (mem_w_beat < mem_aw_beats);
      if (mem_w_at) ap_inv_w_open_range : assert (mem_w_beat <= 5'd16);
      if (w_at && !w_done) ap_inv_w_beat_range : assert (w_beat <= 5'd16);
      if (out_of_pick) begin
        ap_inv_out_index : assert (w_beat < 5'd16);
        if (mem_w_done) ap_inv_out_last : assert (m_axi_wlast == (w_beat + 5'd1 == mem_w_total));
        else ap_inv_out_open : assert (!m_axi_wlast);
      end
      if (spare_of_pick) begin
        ap_inv_spare_index : assert (spare_index < 5'd16);
        if (mem_w_done) ap_inv_spare_last : assert (w_spare_last == (spare_index + 5'd1 == mem_w_total));
        else ap_inv_spare_open : assert (!w_spare_last);
      end
    end
  end
`endif

endmodule

bind ldm_axi_mst ldm_axi_mst_fv u_axi_mst_fv (
    .ar_spare_valid(u_ar_slice.spare_valid),
    .ar_spare_data (u_ar_slice.spare_data),
    .r_spare_valid (u_r_slice.spare_valid),
    .r_spare_data  (u_r_slice.spare_data),
    .aw_spare_valid(u_aw_slice.spare_valid),
    .aw_spare_data (u_aw_slice.spare_data),
    .b_spare_valid (u_b_slice.spare_valid),
    .b_spare_data  (u_b_slice.spare_data),
    .w_spare_valid (u_w_slice.spare_valid),
    .w_spare_data  (u_w_slice.spare_data),
    .*
);
