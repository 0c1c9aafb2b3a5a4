// Bound checker for the AXI4 master: AXI4 channel rules and the memory port it serves.
module ldm_axi_mst_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        mem_ar_valid,
    input wire        mem_ar_ready,
    input wire [ 2:0] mem_ar_id,
    input wire [31:0] mem_ar_addr,
    input wire [ 3:0] mem_ar_len,
    input wire        mem_r_valid,
    input wire        mem_r_ready,
    input wire [ 2:0] mem_r_id,
    input wire [63:0] mem_r_data,
    input wire        mem_r_last,
    input wire        mem_r_err,
    input wire        mem_aw_valid,
    input wire        mem_aw_ready,
    input wire [ 2:0] mem_aw_id,
    input wire [31:0] mem_aw_addr,
    input wire [ 3:0] mem_aw_len,
    input wire        mem_w_valid,
    input wire        mem_w_ready,
    input wire [63:0] mem_w_data,
    input wire [ 7:0] mem_w_strb,
    input wire        mem_w_last,
    input wire        mem_b_valid,
    input wire        mem_b_ready,
    input wire [ 2:0] mem_b_id,
    input wire        mem_b_err,
    input wire        m_axi_awvalid,
    input wire        m_axi_awready,
    input wire [ 2:0] m_axi_awid,
    input wire [31:0] m_axi_awaddr,
    input wire [ 7:0] m_axi_awlen,
    input wire [ 2:0] m_axi_awsize,
    input wire [ 1:0] m_axi_awburst,
    input wire        m_axi_awlock,
    input wire [ 3:0] m_axi_awcache,
    input wire [ 2:0] m_axi_awprot,
    input wire        m_axi_wvalid,
    input wire        m_axi_wready,
    input wire [63:0] m_axi_wdata,
    input wire [ 7:0] m_axi_wstrb,
    input wire        m_axi_wlast,
    input wire        m_axi_bvalid,
    input wire        m_axi_bready,
    input wire [ 2:0] m_axi_bid,
    input wire [ 1:0] m_axi_bresp,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 2:0] m_axi_arid,
    input wire [31:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,
    input wire [ 2:0] m_axi_arsize,
    input wire [ 1:0] m_axi_arburst,
    input wire        m_axi_arlock,
    input wire [ 3:0] m_axi_arcache,
    input wire [ 2:0] m_axi_arprot,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready,
    input wire [ 2:0] m_axi_rid,
    input wire [63:0] m_axi_rdata,
    input wire [ 1:0] m_axi_rresp,
    input wire        m_axi_rlast,
    input wire        bus_busy
);

  // Properties run from the second clock edge after a reset has been seen.
  // The simulation starts from random state, and the unit's gated clock may
  // have had no edge during the reset itself, so earlier samples mean nothing.
  reg reset_seen;
  reg past_valid;

  initial begin
    reset_seen = 1'b0;
    past_valid = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
    end else begin
      past_valid <= reset_seen;
    end
  end

  localparam integer NID = 8;
  localparam integer BOUNDARY = 4096;
  localparam integer BEAT_BYTES = 8;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire mem_ar_fire = mem_ar_valid && mem_ar_ready;
  wire mem_r_fire = mem_r_valid && mem_r_ready;
  wire mem_aw_fire = mem_aw_valid && mem_aw_ready;
  wire mem_w_fire = mem_w_valid && mem_w_ready;
  wire mem_b_fire = mem_b_valid && mem_b_ready;

  // Strobes of one request: byte pairs, at least one, without a gap.
  function automatic bit strobe_ok(input bit [7:0] strb);
    bit [7:0] filled;
    filled = (strb | (strb - 8'd1)) + 8'd1;
    return strb != 8'd0 && (filled & strb) == 8'd0 && strb[0] == strb[1] && strb[2] == strb[3] &&
        strb[4] == strb[5] && strb[6] == strb[7];
  endfunction

  // RESET
  // Sampled on the falling edge, after the asynchronous reset has settled.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(negedge clk) !rst_n && reset_seen |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                                             !m_axi_rready && !m_axi_bready && !mem_ar_ready &&
                                             !mem_aw_ready && !mem_w_ready && !mem_r_valid &&
                                             !mem_b_valid);
  /* verilator lint_on SYNCASYNCNET */

  // FIXED ATTRIBUTES
  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_arvalid |-> m_axi_arlen[7:4] == 4'd0 && m_axi_arsize == 3'b011 &&
                        m_axi_arburst == 2'b01 && !m_axi_arlock && m_axi_arcache == 4'b0010 &&
                        m_axi_arprot == 3'b001);

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_awvalid |-> m_axi_awlen[7:4] == 4'd0 && m_axi_awsize == 3'b011 &&
                        m_axi_awburst == 2'b01 && !m_axi_awlock && m_axi_awcache == 4'b0010 &&
                        m_axi_awprot == 3'b001);

  // ALIGNMENT AND 4 KB BOUNDARY
  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_arvalid |-> m_axi_araddr[2:0] == 3'd0 &&
                        int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= BOUNDARY);

  a_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_awvalid |-> m_axi_awaddr[2:0] == 3'd0 &&
                        int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES <= BOUNDARY);

  a_mem_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_ar_valid |-> mem_ar_addr[2:0] == 3'd0 &&
                       int'(mem_ar_addr[11:0]) + (int'(mem_ar_len) + 1) * BEAT_BYTES <= BOUNDARY);

  a_mem_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid |-> mem_aw_addr[2:0] == 3'd0 &&
                       int'(mem_aw_addr[11:0]) + (int'(mem_aw_len) + 1) * BEAT_BYTES <= BOUNDARY);

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) m_axi_wvalid |-> strobe_ok(
      m_axi_wstrb
  ));

  // AXI HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // The memory model's side of the handshake, checked here because the
  // adapter relies on it.
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  // MEMORY PORT HANDSHAKES
  a_mem_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_ar_valid && !mem_ar_ready |=> mem_ar_valid && $stable(
      {mem_ar_id, mem_ar_addr, mem_ar_len}
  ));

  a_mem_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid && !mem_aw_ready |=> mem_aw_valid && $stable(
      {mem_aw_id, mem_aw_addr, mem_aw_len}
  ));

  a_mem_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_w_valid && !mem_w_ready |=> mem_w_valid && $stable(
      {mem_w_data, mem_w_strb, mem_w_last}
  ));

  a_mem_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_r_valid && !mem_r_ready |=> mem_r_valid && $stable(
      {mem_r_id, mem_r_data, mem_r_last, mem_r_err}
  ));

  a_mem_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_b_valid && !mem_b_ready |=> mem_b_valid && $stable(
      {mem_b_id, mem_b_err}
  ));

  // READ BURSTS
  // One burst per ID at a time, which bounds the reads in flight at eight.
  bit [NID-1:0] rd_busy;
  bit [    3:0] rd_len   [NID];
  bit [    3:0] rd_beat  [NID];
  int           rd_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy = '0;
      for (int i = 0; i < NID; i++) begin
        rd_len[i]  = '0;
        rd_beat[i] = '0;
      end
    end else begin
      if (r_fire) begin
        if (m_axi_rlast) begin
          rd_busy[m_axi_rid] = 1'b0;
          rd_beat[m_axi_rid] = '0;
        end else begin
          rd_beat[m_axi_rid] = rd_beat[m_axi_rid] + 4'd1;
        end
      end
      if (ar_fire) begin
        rd_busy[m_axi_arid] = 1'b1;
        rd_len[m_axi_arid]  = m_axi_arlen[3:0];
        rd_beat[m_axi_arid] = '0;
      end
    end
    rd_count = $countones(rd_busy);
  end

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ar_fire |-> !rd_busy[m_axi_arid]);

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) r_fire |-> rd_busy[m_axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      r_fire |-> m_axi_rlast == (rd_beat[m_axi_rid] == rd_len[m_axi_rid]));

  // WRITE RESPONSES
  int wr_count [NID];
  int wr_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NID; i++) wr_count[i] = 0;
    end else begin
      if (b_fire && wr_count[m_axi_bid] > 0) wr_count[m_axi_bid]--;
      if (aw_fire) wr_count[m_axi_awid]++;
    end
    wr_total = 0;
    for (int i = 0; i < NID; i++) wr_total += wr_count[i];
  end

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) b_fire |-> wr_count[m_axi_bid] > 0);

  // MEMORY PORT IDS
  // A read ID stays open on the memory port until its last beat has been
  // handed back, and a write response names an ID with a burst still open.
  bit [NID-1:0] mem_rd_open;
  int           mem_wr_count[NID];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_open = '0;
      for (int i = 0; i < NID; i++) mem_wr_count[i] = 0;
    end else begin
      if (mem_r_fire && mem_r_last) mem_rd_open[mem_r_id] = 1'b0;
      if (mem_ar_fire) mem_rd_open[mem_ar_id] = 1'b1;
      if (mem_b_fire && mem_wr_count[mem_b_id] > 0) mem_wr_count[mem_b_id]--;
      if (mem_aw_fire) mem_wr_count[mem_aw_id]++;
    end
  end

  a_mem_r_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) mem_r_valid |-> mem_rd_open[mem_r_id]);

  a_mem_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_b_valid |-> mem_wr_count[mem_b_id] > 0);

  // WRITE DATA PER ADDRESS
  // W bursts follow the AW order and may run ahead of their address. aw_lens
  // holds the lengths of addresses whose data has not ended, w_ahead the beat
  // counts of data bursts that ended before their address.
  bit [3:0] aw_lens      [$];
  int       w_ahead      [$];
  int       w_beat;
  bit       aw_head_any;
  bit [3:0] aw_head_len;
  bit       w_ahead_any;
  int       w_ahead_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_ahead.delete();
      w_beat = 0;
    end else begin
      if (aw_fire) begin
        if (w_ahead.size() > 0) void'(w_ahead.pop_front());
        else aw_lens.push_back(m_axi_awlen[3:0]);
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          if (aw_lens.size() > 0) void'(aw_lens.pop_front());
          else w_ahead.push_back(w_beat + 1);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end
    aw_head_any  = aw_lens.size() > 0;
    aw_head_len  = aw_head_any ? aw_lens[0] : '0;
    w_ahead_any  = w_ahead.size() > 0;
    w_ahead_head = w_ahead_any ? w_ahead[0] : 0;
  end

  // Length of the burst that the current W beat belongs to, where its address is known.
  wire       w_len_known = aw_head_any || (aw_fire && !w_ahead_any);
  wire [3:0] w_len = aw_head_any ? aw_head_len : m_axi_awlen[3:0];

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      w_fire && w_len_known |-> m_axi_wlast == (w_beat == int'(w_len)));

  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      w_fire && w_len_known |-> w_beat <= int'(w_len));

  a_w_ahead_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      aw_fire && w_ahead_any |-> w_ahead_head == int'(m_axi_awlen) + 1);

  a_w_ahead_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      aw_fire && !w_ahead_any && !aw_head_any |-> w_beat <= int'(m_axi_awlen));

  // PASS-THROUGH ORDER
  // Each channel carries its beats unchanged and in order between the two sides.
  localparam integer ADDR_REC = 3 + 32 + 4;
  localparam integer W_REC = 1 + 8 + 64;
  localparam integer R_REC = 3 + 1 + 1 + 64;
  localparam integer B_REC = 3 + 1;

  bit [ADDR_REC-1:0] ar_pass [$];
  bit [ADDR_REC-1:0] aw_pass [$];
  bit [   W_REC-1:0] w_pass  [$];
  bit [   R_REC-1:0] r_pass  [$];
  bit [   B_REC-1:0] b_pass  [$];
  bit                ar_any;
  bit                aw_any;
  bit                w_any;
  bit                r_any;
  bit                b_any;
  bit [ADDR_REC-1:0] ar_head;
  bit [ADDR_REC-1:0] aw_head;
  bit [   W_REC-1:0] w_head;
  bit [   R_REC-1:0] r_head;
  bit [   B_REC-1:0] b_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pass.delete();
      aw_pass.delete();
      w_pass.delete();
      r_pass.delete();
      b_pass.delete();
    end else begin
      if (ar_fire && ar_pass.size() > 0) void'(ar_pass.pop_front());
      if (aw_fire && aw_pass.size() > 0) void'(aw_pass.pop_front());
      if (w_fire && w_pass.size() > 0) void'(w_pass.pop_front());
      if (mem_r_fire && r_pass.size() > 0) void'(r_pass.pop_front());
      if (mem_b_fire && b_pass.size() > 0) void'(b_pass.pop_front());
      if (mem_ar_fire) ar_pass.push_back({mem_ar_id, mem_ar_addr, mem_ar_len});
      if (mem_aw_fire) aw_pass.push_back({mem_aw_id, mem_aw_addr, mem_aw_len});
      if (mem_w_fire) w_pass.push_back({mem_w_last, mem_w_strb, mem_w_data});
      if (r_fire) r_pass.push_back({m_axi_rid, m_axi_rresp != 2'b00, m_axi_rlast, m_axi_rdata});
      if (b_fire) b_pass.push_back({m_axi_bid, m_axi_bresp != 2'b00});
    end
    ar_any  = ar_pass.size() > 0;
    aw_any  = aw_pass.size() > 0;
    w_any   = w_pass.size() > 0;
    r_any   = r_pass.size() > 0;
    b_any   = b_pass.size() > 0;
    ar_head = ar_any ? ar_pass[0] : '0;
    aw_head = aw_any ? aw_pass[0] : '0;
    w_head  = w_any ? w_pass[0] : '0;
    r_head  = r_any ? r_pass[0] : '0;
    b_head  = b_any ? b_pass[0] : '0;
  end

  a_ar_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_arvalid |-> ar_any && {m_axi_arid, m_axi_araddr, m_axi_arlen[3:0]} == ar_head);

  a_aw_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_awvalid |-> aw_any && {m_axi_awid, m_axi_awaddr, m_axi_awlen[3:0]} == aw_head);

  a_w_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      m_axi_wvalid |-> w_any && {m_axi_wlast, m_axi_wstrb, m_axi_wdata} == w_head);

  a_r_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_r_valid |-> r_any && {mem_r_id, mem_r_err, mem_r_last, mem_r_data} == r_head);

  a_b_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_b_valid |-> b_any && {mem_b_id, mem_b_err} == b_head);

  // CLOCK REQUEST
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      rd_count > 0 || wr_total > 0 || ar_any || aw_any || w_any || r_any || b_any |-> bus_busy);

endmodule

bind ldm_axi_mst ldm_axi_mst_chk u_ldm_axi_mst_chk (.*);
