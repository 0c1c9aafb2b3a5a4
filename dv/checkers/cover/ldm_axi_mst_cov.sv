// Cover points of the AXI4 master: read interleaving and order, error responses and 4 KB splits.
module ldm_axi_mst_cov (
    input wire clk,
    input wire rst_n,

    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 2:0] m_axi_arid,
    input wire [31:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready,
    input wire [ 2:0] m_axi_rid,
    input wire [ 1:0] m_axi_rresp,
    input wire        m_axi_rlast,

    input wire        m_axi_awvalid,
    input wire        m_axi_awready,
    input wire [ 2:0] m_axi_awid,
    input wire [31:0] m_axi_awaddr,
    input wire [ 7:0] m_axi_awlen,
    input wire        m_axi_bvalid,
    input wire        m_axi_bready,
    input wire [ 2:0] m_axi_bid,
    input wire [ 1:0] m_axi_bresp
);

  localparam integer NID = 8;
  localparam integer WR_COUNT_W = 7;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;
  localparam [11:0] PAGE_START = 12'h000;
  localparam [7:0] LEN_FULL = 8'd15;

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire r_done = r_take && m_axi_rlast;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  integer s;

  // READ BURSTS IN FLIGHT
  // r_older[i] holds the IDs whose address went out before that of ID i and
  // whose last beat has not returned yet.
  reg [NID-1:0] r_pending;
  reg [NID-1:0] r_older[0:NID-1];
  reg [NID-1:0] r_started;  // a beat of the burst has returned
  reg [2:0] r_last_id;
  reg r_open;  // the last beat taken was not the burst's last

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_pending <= {NID{1'b0}};
      r_started <= {NID{1'b0}};
      r_last_id <= 3'd0;
      r_open    <= 1'b0;
      for (s = 0; s < NID; s = s + 1) r_older[s] <= {NID{1'b0}};
    end else begin
      for (s = 0; s < NID; s = s + 1) begin
        if (r_done) r_older[s][m_axi_rid] <= 1'b0;
      end
      if (r_take) begin
        r_started[m_axi_rid] <= !m_axi_rlast;
        r_last_id <= m_axi_rid;
        r_open <= !m_axi_rlast;
      end
      if (r_done) r_pending[m_axi_rid] <= 1'b0;
      if (ar_take) begin
        r_pending[m_axi_arid] <= 1'b1;
        r_older[m_axi_arid]   <= r_pending & ~(r_done ? (8'd1 << m_axi_rid) : 8'd0);
      end
    end
  end

  wire r_out_of_order = r_take && (r_older[m_axi_rid] != {NID{1'b0}});
  wire r_interleaved = r_take && r_open && (m_axi_rid != r_last_id);
  wire r_middle = r_take && r_started[m_axi_rid] && !m_axi_rlast;

  // WRITE BURSTS IN FLIGHT
  // A write ID can hold several bursts. w_older[i] is set when the first of
  // them goes out, so a response of ID i while an ID of w_older[i] is still
  // pending has passed an older burst.
  reg [WR_COUNT_W-1:0] w_count[0:NID-1];
  reg [NID-1:0] w_older[0:NID-1];
  wire [NID-1:0] w_pending;

  genvar g;
  generate
    for (g = 0; g < NID; g = g + 1) begin : g_pending
      assign w_pending[g] = (w_count[g] != {WR_COUNT_W{1'b0}});
    end
  endgenerate

  wire b_emptied = b_take && (w_count[m_axi_bid] == {{(WR_COUNT_W - 1) {1'b0}}, 1'b1}) &&
      !(aw_take && (m_axi_awid == m_axi_bid));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NID; s = s + 1) begin
        w_count[s] <= {WR_COUNT_W{1'b0}};
        w_older[s] <= {NID{1'b0}};
      end
    end else begin
      for (s = 0; s < NID; s = s + 1) begin
        w_count[s] <= w_count[s] + ((aw_take && (m_axi_awid == s[2:0])) ? 7'd1 : 7'd0) -
            ((b_take && (m_axi_bid == s[2:0])) ? 7'd1 : 7'd0);
        if (b_emptied) w_older[s][m_axi_bid] <= 1'b0;
      end
      if (aw_take && !w_pending[m_axi_awid]) begin
        w_older[m_axi_awid] <= w_pending & ~(b_emptied ? (8'd1 << m_axi_bid) : 8'd0);
      end
    end
  end

  wire b_out_of_order = b_take && ((w_older[m_axi_bid] & w_pending) != {NID{1'b0}});

  // 4 KB SPLITS
  // A burst shorter than 16 beats that ends on a 4 KB boundary, followed by
  // one that starts there, is a burst the engine split at the boundary.
  reg [31:0] ar_end;
  reg ar_short;
  reg [31:0] aw_end;
  reg aw_short;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_end   <= 32'd0;
      ar_short <= 1'b0;
      aw_end   <= 32'd0;
      aw_short <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_end   <= m_axi_araddr + {21'd0, m_axi_arlen, 3'd0} + 32'd8;
        ar_short <= m_axi_arlen != LEN_FULL;
      end
      if (aw_take) begin
        aw_end   <= m_axi_awaddr + {21'd0, m_axi_awlen, 3'd0} + 32'd8;
        aw_short <= m_axi_awlen != LEN_FULL;
      end
    end
  end

  wire ar_split = ar_take && ar_short && (ar_end[11:0] == PAGE_START) && (m_axi_araddr == ar_end);
  wire aw_split = aw_take && aw_short && (aw_end[11:0] == PAGE_START) && (m_axi_awaddr == aw_end);

  c_axi_r_interleave_all_ids :
  cover property (@(posedge clk) disable iff (!rst_n)
                  r_interleaved && r_out_of_order && (r_pending == {NID{1'b1}}));
  c_axi_r_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) r_out_of_order);
  c_axi_r_slverr_middle :
  cover property (@(posedge clk) disable iff (!rst_n) r_middle && (m_axi_rresp == RESP_SLVERR));
  c_axi_r_decerr_middle :
  cover property (@(posedge clk) disable iff (!rst_n) r_middle && (m_axi_rresp == RESP_DECERR));
  c_axi_b_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) b_take && (m_axi_bresp == RESP_SLVERR));
  c_axi_b_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) b_take && (m_axi_bresp == RESP_DECERR));
  c_axi_b_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) b_out_of_order);
  c_axi_ar_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n) ar_split);
  c_axi_aw_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n) aw_split);

endmodule

bind ldm_axi_mst ldm_axi_mst_cov u_ldm_axi_mst_cov (.*);
