// AHB-Lite master for the 32-bit memory port, with the next address phase kept in the current data phase.
module ldm_ahb_mst (
    input wire clk,
    input wire rst_n,

    // MEMORY PORT, READ
    input  wire        mem_ar_valid,
    output wire        mem_ar_ready,
    input  wire [ 2:0] mem_ar_id,
    input  wire [31:0] mem_ar_addr,
    input  wire [ 3:0] mem_ar_len,
    output wire        mem_r_valid,
    input  wire        mem_r_ready,
    output wire [ 2:0] mem_r_id,
    output wire [31:0] mem_r_data,
    output wire        mem_r_last,
    output wire        mem_r_err,

    // MEMORY PORT, WRITE
    input  wire        mem_aw_valid,
    output wire        mem_aw_ready,
    input  wire [ 2:0] mem_aw_id,
    input  wire [31:0] mem_aw_addr,
    input  wire [ 3:0] mem_aw_len,
    input  wire        mem_w_valid,
    output wire        mem_w_ready,
    input  wire [31:0] mem_w_data,
    input  wire [ 3:0] mem_w_strb,
    input  wire        mem_w_last,
    output wire        mem_b_valid,
    input  wire        mem_b_ready,
    output wire [ 2:0] mem_b_id,
    output wire        mem_b_err,

    // AHB-LITE
    output wire [31:0] haddr,
    output wire [ 1:0] htrans,
    output wire        hwrite,
    output wire [ 2:0] hsize,
    output wire [ 2:0] hburst,
    output wire [ 3:0] hprot,
    output wire        hmastlock,
    output wire [31:0] hwdata,
    input  wire [31:0] hrdata,
    input  wire        hready,
    input  wire        hresp,

    output wire bus_busy
);

  // TRANSFER ENCODINGS
  localparam [1:0] TRANS_IDLE = 2'b00;
  localparam [1:0] TRANS_BUSY = 2'b01;
  localparam [1:0] TRANS_NONSEQ = 2'b10;
  localparam [1:0] TRANS_SEQ = 2'b11;
  localparam [2:0] BURST_SINGLE = 3'b000;
  localparam [2:0] BURST_INCR = 3'b001;
  localparam [2:0] BURST_INCR4 = 3'b011;
  localparam [2:0] BURST_INCR8 = 3'b101;
  localparam [2:0] BURST_INCR16 = 3'b111;
  localparam [2:0] SIZE_HALF = 3'b001;
  localparam [2:0] SIZE_WORD = 3'b010;
  localparam [3:0] PROT_DATA_PRIV = 4'b0011;

  // QUEUE SIZES
  localparam integer CMD_REC = 3 + 32 + 4;
  localparam integer W_REC = 1 + 4 + 32;
  localparam integer R_REC = 1 + 1 + 3 + 32;
  localparam integer B_REC = 1 + 3;
  localparam integer RDEPTH = 8;
  localparam integer BDEPTH = 4;
  localparam integer R_SPARE = RDEPTH - 1;
  localparam integer B_SPARE = BDEPTH - 1;
  localparam [3:0] R_LIMIT = R_SPARE[3:0];
  localparam [2:0] B_LIMIT = B_SPARE[2:0];

  // INPUT QUEUES
  wire               ar_valid;
  wire [CMD_REC-1:0] ar_rec;
  reg                ar_pop;
  wire               aw_valid;
  wire [CMD_REC-1:0] aw_rec;
  reg                aw_pop;
  wire               w_valid;
  wire [  W_REC-1:0] w_rec;
  reg                w_pop;

  wire [        2:0] ar_id = ar_rec[38:36];
  wire [       31:0] ar_addr = ar_rec[35:4];
  wire [        3:0] ar_len = ar_rec[3:0];
  wire [        2:0] aw_id = aw_rec[38:36];
  wire [       31:0] aw_addr = aw_rec[35:4];
  wire [        3:0] aw_len = aw_rec[3:0];
  wire               w_last = w_rec[36];
  wire [        3:0] w_strb = w_rec[35:32];
  wire [       31:0] w_data = w_rec[31:0];
  wire               w_partial = (w_strb != 4'hF);

  // ADDRESS PHASE
  reg  [        1:0] ap_trans_q;
  reg  [       31:0] ap_addr_q;
  reg                ap_write_q;
  reg  [        2:0] ap_size_q;
  reg  [        2:0] ap_burst_q;
  reg  [        2:0] ap_id_q;
  reg                ap_last_q;
  reg  [       31:0] ap_wdata_q;
  wire               ap_xfer = ap_trans_q[1];

  // DATA PHASE
  reg                dp_valid_q;
  reg                dp_write_q;
  reg  [        2:0] dp_id_q;
  reg                dp_last_q;
  reg  [       31:0] hwdata_q;

  // CURRENT BURST
  // Holds what is left of the memory burst after the transfer in the address phase.
  reg                cb_valid_q;
  reg                cb_write_q;
  reg  [        2:0] cb_id_q;
  reg  [       31:0] cb_addr_q;
  reg  [        4:0] cb_left_q;
  reg                cb_open_q;  // the next beat continues the open AHB burst
  reg  [        2:0] cb_burst_q;
  reg  [        2:0] cb_size_q;
  reg                rr_write_q;

  // ERROR FLUSH
  reg                fl_active_q;
  reg                fl_write_q;
  reg  [        2:0] fl_id_q;
  reg  [        4:0] fl_left_q;
  reg                fl_drain_q;

  // RESPONSE QUEUES AND CREDITS
  reg  [        3:0] r_count_q;
  reg                rc_valid_q;
  reg  [  R_REC-1:0] rc_rec_q;
  reg  [        2:0] b_count_q;
  reg  [        2:0] wb_pend_q;  // write bursts taken whose response is not queued yet
  reg                r_push;
  reg  [  R_REC-1:0] r_push_rec;
  reg                b_push;
  reg  [  B_REC-1:0] b_push_rec;
  wire               r_in_ready;
  wire               b_in_ready;
  wire [  R_REC-1:0] r_rec;
  wire [  B_REC-1:0] b_rec;
  wire               r_pop = mem_r_valid & mem_r_ready;
  wire               b_pop = mem_b_valid & mem_b_ready;
  wire               ap_read = ap_xfer & ~ap_write_q;
  wire               dp_read = dp_valid_q & ~dp_write_q;
  wire [        1:0] r_phases = {1'b0, ap_read} + {1'b0, dp_read};
  wire               r_credit = (r_count_q + {2'd0, r_phases} + {3'd0, rc_valid_q}) <= R_LIMIT;
  wire               b_credit = (b_count_q + wb_pend_q) <= B_LIMIT;

  // NEXT ADDRESS PHASE
  reg  [        1:0] g_trans;
  reg  [       31:0] g_addr;
  reg                g_write;
  reg  [        2:0] g_size;
  reg  [        2:0] g_burst;
  reg  [        2:0] g_id;
  reg                g_last;
  reg                g_cb_valid;
  reg                g_cb_write;
  reg  [        2:0] g_cb_id;
  reg  [       31:0] g_cb_addr;
  reg  [        4:0] g_cb_left;
  reg                g_cb_open;
  reg  [        2:0] g_cb_burst;
  reg  [        2:0] g_cb_size;
  reg                g_take_write;

  // Segment start with seg_beats beats left in the memory burst.
  reg  [        2:0] seg_burst;
  reg  [        2:0] seg_size;
  reg  [       31:0] seg_addr;
  reg  [        4:0] seg_beats;
  reg                seg_write;
  reg  [       31:0] seg_base;

  wire               error_first = hresp & ~hready & dp_valid_q;
  wire               cancel = error_first & ~dp_last_q;

  // SEGMENT RULE
  // A partial write beat goes alone as a halfword SINGLE. Writes of more than one beat
  // use INCR, because a partial last beat ends the burst early and is seen only when
  // its data arrives.
  always @* begin
    seg_size = SIZE_WORD;
    seg_addr = seg_base;
    if ((seg_write && w_partial) || seg_beats == 5'd1) begin
      seg_burst = BURST_SINGLE;
      if (seg_write && w_partial) begin
        seg_size = SIZE_HALF;
        if (w_strb[1:0] == 2'b00) seg_addr = seg_base + 32'd2;
      end
    end else if (seg_write) begin
      seg_burst = BURST_INCR;
    end else begin
      case (seg_beats)
        5'd4:    seg_burst = BURST_INCR4;
        5'd8:    seg_burst = BURST_INCR8;
        5'd16:   seg_burst = BURST_INCR16;
        default: seg_burst = BURST_INCR;
      endcase
    end
  end

  // TRANSFER GENERATOR
  always @* begin
    g_trans      = TRANS_IDLE;
    g_addr       = ap_addr_q;
    g_write      = ap_write_q;
    g_size       = ap_size_q;
    g_burst      = ap_burst_q;
    g_id         = ap_id_q;
    g_last       = 1'b0;
    g_cb_valid   = cb_valid_q;
    g_cb_write   = cb_write_q;
    g_cb_id      = cb_id_q;
    g_cb_addr    = cb_addr_q;
    g_cb_left    = cb_left_q;
    g_cb_open    = cb_open_q;
    g_cb_burst   = cb_burst_q;
    g_cb_size    = cb_size_q;
    g_take_write = 1'b0;
    ar_pop       = 1'b0;
    aw_pop       = 1'b0;
    w_pop        = 1'b0;
    seg_beats    = cb_left_q;
    seg_write    = cb_write_q;
    seg_base     = cb_addr_q;

    if (fl_active_q) begin
      g_trans = TRANS_IDLE;
    end else if (cb_valid_q) begin
      if (cb_write_q ? w_valid : r_credit) begin
        g_write = cb_write_q;
        g_id    = cb_id_q;
        g_last  = (cb_left_q == 5'd1);
        w_pop   = cb_write_q;
        if (cb_open_q && !(cb_write_q && w_partial && cb_burst_q == BURST_INCR)) begin
          g_trans = TRANS_SEQ;
          g_addr  = cb_addr_q;
          g_size  = cb_size_q;
          g_burst = cb_burst_q;
        end else begin
          g_trans    = TRANS_NONSEQ;
          g_addr     = seg_addr;
          g_size     = seg_size;
          g_burst    = seg_burst;
          g_cb_burst = seg_burst;
          g_cb_size  = seg_size;
        end
        g_cb_open  = (g_burst != BURST_SINGLE) && (cb_left_q != 5'd1);
        g_cb_addr  = cb_addr_q + 32'd4;
        g_cb_left  = cb_left_q - 5'd1;
        g_cb_valid = (cb_left_q != 5'd1);
      end else if (cb_open_q && (!cb_write_q || cb_burst_q != BURST_INCR)) begin
        // The next beat is sure to continue the burst, so wait with BUSY.
        g_trans = TRANS_BUSY;
        g_addr  = cb_addr_q;
        g_write = cb_write_q;
        g_size  = cb_size_q;
        g_burst = cb_burst_q;
        g_id    = cb_id_q;
      end else begin
        g_cb_open = 1'b0;
      end
    end else if (ar_valid || (aw_valid && b_credit)) begin
      g_take_write = aw_valid && b_credit && (!ar_valid || rr_write_q);
      ar_pop       = !g_take_write;
      aw_pop       = g_take_write;
      seg_beats    = {1'b0, g_take_write ? aw_len : ar_len} + 5'd1;
      seg_write    = g_take_write;
      seg_base     = g_take_write ? aw_addr : ar_addr;
      g_cb_write   = g_take_write;
      g_cb_id      = g_take_write ? aw_id : ar_id;
      if (g_take_write ? w_valid : r_credit) begin
        g_trans    = TRANS_NONSEQ;
        g_addr     = seg_addr;
        g_write    = g_take_write;
        g_size     = seg_size;
        g_burst    = seg_burst;
        g_id       = g_cb_id;
        g_last     = (seg_beats == 5'd1);
        w_pop      = g_take_write;
        g_cb_burst = seg_burst;
        g_cb_size  = seg_size;
        g_cb_open  = (seg_burst != BURST_SINGLE);
        g_cb_addr  = seg_base + 32'd4;
        g_cb_left  = seg_beats - 5'd1;
        g_cb_valid = (seg_beats != 5'd1);
      end else begin
        g_cb_open  = 1'b0;
        g_cb_addr  = seg_base;
        g_cb_left  = seg_beats;
        g_cb_valid = 1'b1;
      end
    end
  end

  // ADDRESS AND DATA PHASE REGISTERS
  // HREADY only chooses between holding a phase and loading the registered next one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_trans_q <= TRANS_IDLE;
      ap_addr_q  <= 32'd0;
      ap_write_q <= 1'b0;
      ap_size_q  <= SIZE_WORD;
      ap_burst_q <= BURST_SINGLE;
      ap_id_q    <= 3'd0;
      ap_last_q  <= 1'b0;
      ap_wdata_q <= 32'd0;
      dp_valid_q <= 1'b0;
      dp_write_q <= 1'b0;
      dp_id_q    <= 3'd0;
      dp_last_q  <= 1'b0;
      hwdata_q   <= 32'd0;
      cb_valid_q <= 1'b0;
      cb_write_q <= 1'b0;
      cb_id_q    <= 3'd0;
      cb_addr_q  <= 32'd0;
      cb_left_q  <= 5'd0;
      cb_open_q  <= 1'b0;
      cb_burst_q <= BURST_SINGLE;
      cb_size_q  <= SIZE_WORD;
      rr_write_q <= 1'b0;
    end else if (hready) begin
      ap_trans_q <= g_trans;
      ap_addr_q  <= g_addr;
      ap_write_q <= g_write;
      ap_size_q  <= g_size;
      ap_burst_q <= g_burst;
      ap_id_q    <= g_id;
      ap_last_q  <= g_last;
      if (w_pop) ap_wdata_q <= w_data;
      dp_valid_q <= ap_xfer;
      dp_write_q <= ap_write_q;
      dp_id_q    <= ap_id_q;
      dp_last_q  <= ap_last_q;
      hwdata_q   <= ap_wdata_q;
      cb_valid_q <= g_cb_valid;
      cb_write_q <= g_cb_write;
      cb_id_q    <= g_cb_id;
      cb_addr_q  <= g_cb_addr;
      cb_left_q  <= g_cb_left;
      cb_open_q  <= g_cb_open;
      cb_burst_q <= g_cb_burst;
      cb_size_q  <= g_cb_size;
      if (ar_pop || aw_pop) rr_write_q <= ar_pop;
    end else if (cancel) begin
      // First cycle of an ERROR response: the rest of the burst is dropped and the
      // address phase turns IDLE for the second cycle.
      ap_trans_q <= TRANS_IDLE;
      cb_valid_q <= 1'b0;
      cb_open_q  <= 1'b0;
    end
  end

  // ERROR FLUSH
  // The beats of a cancelled burst are answered here, after its failing data phase.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_active_q <= 1'b0;
      fl_write_q  <= 1'b0;
      fl_id_q     <= 3'd0;
      fl_left_q   <= 5'd0;
      fl_drain_q  <= 1'b0;
    end else if (cancel) begin
      fl_active_q <= 1'b1;
      fl_write_q  <= dp_write_q;
      fl_id_q     <= dp_id_q;
      fl_left_q   <= (cb_valid_q ? cb_left_q : 5'd0) + {4'd0, ap_xfer};
      fl_drain_q  <= dp_write_q && cb_valid_q;
    end else if (fl_active_q && !dp_valid_q) begin
      if (!fl_write_q) begin
        if (r_in_ready && !rc_valid_q) begin
          fl_left_q <= fl_left_q - 5'd1;
          if (fl_left_q == 5'd1) fl_active_q <= 1'b0;
        end
      end else if (fl_drain_q) begin
        if (w_valid && w_last) fl_drain_q <= 1'b0;
      end else if (b_in_ready) begin
        fl_active_q <= 1'b0;
      end
    end
  end

  wire fl_run = fl_active_q && !dp_valid_q;
  wire fl_w_drain = fl_run && fl_write_q && fl_drain_q && w_valid;

  // READ CAPTURE
  // A read beat is registered before it enters the response queue, so HREADY
  // enables one flop here instead of every entry of the queue. The captured
  // beat counts against the read credit and goes ahead of the flushed beats of
  // a cancelled burst.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid_q <= 1'b0;
      rc_rec_q   <= {R_REC{1'b0}};
    end else begin
      rc_valid_q <= hready && dp_valid_q && !dp_write_q;
      if (dp_valid_q && !dp_write_q) rc_rec_q <= {hresp, dp_last_q, dp_id_q, hrdata};
    end
  end

  // RESPONSES
  always @* begin
    r_push     = rc_valid_q;
    r_push_rec = rc_rec_q;
    b_push     = 1'b0;
    b_push_rec = {hresp, dp_id_q};
    if (hready && dp_valid_q) begin
      b_push = dp_write_q && dp_last_q;
    end else if (fl_run && !fl_write_q) begin
      if (!rc_valid_q) begin
        r_push     = r_in_ready;
        r_push_rec = {1'b1, fl_left_q == 5'd1, fl_id_q, 32'd0};
      end
    end else if (fl_run && !fl_drain_q) begin
      b_push     = b_in_ready;
      b_push_rec = {1'b1, fl_id_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_count_q <= 4'd0;
      b_count_q <= 3'd0;
      wb_pend_q <= 3'd0;
    end else begin
      r_count_q <= r_count_q + {3'd0, r_push} - {3'd0, r_pop};
      b_count_q <= b_count_q + {2'd0, b_push} - {2'd0, b_pop};
      wb_pend_q <= wb_pend_q + {2'd0, hready && aw_pop} - {2'd0, b_push};
    end
  end

  // QUEUES
  ldm_fifo #(
      .WIDTH(CMD_REC),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_ar_valid),
      .in_ready (mem_ar_ready),
      .in_data  ({mem_ar_id, mem_ar_addr, mem_ar_len}),
      .out_valid(ar_valid),
      .out_ready(hready && ar_pop),
      .out_data (ar_rec)
  );

  ldm_fifo #(
      .WIDTH(CMD_REC),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_aw_valid),
      .in_ready (mem_aw_ready),
      .in_data  ({mem_aw_id, mem_aw_addr, mem_aw_len}),
      .out_valid(aw_valid),
      .out_ready(hready && aw_pop),
      .out_data (aw_rec)
  );

  ldm_fifo #(
      .WIDTH(W_REC),
      .DEPTH(2)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_w_valid),
      .in_ready (mem_w_ready),
      .in_data  ({mem_w_last, mem_w_strb, mem_w_data}),
      .out_valid(w_valid),
      .out_ready((hready && w_pop) || fl_w_drain),
      .out_data (w_rec)
  );

  ldm_fifo #(
      .WIDTH(R_REC),
      .DEPTH(RDEPTH)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_push),
      .in_ready (r_in_ready),
      .in_data  (r_push_rec),
      .out_valid(mem_r_valid),
      .out_ready(mem_r_ready),
      .out_data (r_rec)
  );

  ldm_fifo #(
      .WIDTH(B_REC),
      .DEPTH(BDEPTH)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_push),
      .in_ready (b_in_ready),
      .in_data  (b_push_rec),
      .out_valid(mem_b_valid),
      .out_ready(mem_b_ready),
      .out_data (b_rec)
  );

  // OUTPUTS
  assign mem_r_err = r_rec[36];
  assign mem_r_last = r_rec[35];
  assign mem_r_id = r_rec[34:32];
  assign mem_r_data = r_rec[31:0];
  assign mem_b_err = b_rec[3];
  assign mem_b_id = b_rec[2:0];

  assign haddr = ap_addr_q;
  assign htrans = ap_trans_q;
  assign hwrite = ap_write_q;
  assign hsize = ap_size_q;
  assign hburst = ap_burst_q;
  assign hprot = PROT_DATA_PRIV;
  assign hmastlock = 1'b0;
  assign hwdata = hwdata_q;

  // Requests waiting at the memory port count as queued, so the gated clock opens for them.
  assign bus_busy = ar_valid || aw_valid || w_valid || cb_valid_q || (ap_trans_q != TRANS_IDLE) ||
      dp_valid_q || rc_valid_q || fl_active_q || mem_r_valid || mem_b_valid || mem_ar_valid ||
      mem_aw_valid || mem_w_valid;

endmodule
