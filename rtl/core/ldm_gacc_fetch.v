// Pooled-gradient fetch on read client 3 into a buffer of four bags.
module ldm_gacc_fetch #(
    parameter integer LANES = 2,
    parameter integer BUS_W = 32,
    parameter integer GBUF  = 4,   // bags held
    parameter integer GSW   = 2,
    parameter integer GGW   = 6    // group index bits of one bag
) (
    input wire clk,
    input wire rst_n,

    // JOB
    input wire        go,
    input wire        active,
    input wire [31:0] cfg_pooled,
    input wire [ 7:0] cfg_dim,
    input wire        halt,        // no further request
    input wire        drain,       // the job's last operation has passed, drop requests

    // GRADIENT REQUESTS
    input  wire        gq_valid,
    output reg         gq_ready,
    input  wire [15:0] gq_bag,

    // READ CLIENT
    output reg              grad_req_valid,
    input  wire             grad_req_ready,
    output reg  [     31:0] grad_req_addr,
    output reg  [      8:0] grad_req_bytes,
    input  wire             grad_rsp_valid,
    output reg              grad_rsp_ready,
    input  wire [BUS_W-1:0] grad_rsp_data,
    input  wire             grad_rsp_last,
    input  wire             grad_rsp_err,

    // GRADIENT ARRIVALS
    output reg gr_valid,
    output reg gr_err,

    // BUFFER USE
    input  wire                buf_rd_en,
    input  wire [ GSW+GGW-1:0] buf_rd_addr,
    output wire [LANES*32-1:0] buf_rd_data,
    output wire [    GBUF-1:0] buf_filled,
    input  wire                buf_release,

    // REPORT
    output reg         fail,
    output reg  [23:0] fail_item,
    output reg  [31:0] fail_addr,
    output wire        idle,
    output wire        ram_sel
);

  localparam integer BUS_BYTES = BUS_W / 8;
  localparam integer BUS_SHIFT = $clog2(BUS_BYTES);
  localparam integer EPW = BUS_W / 32;  // elements per response word
  localparam integer LANEW = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer GROUPS = 1 << GGW;
  localparam integer DEPTH = GBUF * GROUPS;
  localparam integer CNTW = GSW + 1;
  localparam integer ROUTE_DEPTH = 2 * GBUF;  // at most two requests per bag
  localparam integer ROUTE_CNTW = $clog2(ROUTE_DEPTH) + 1;
  localparam [9:0] MAX_REQ = 10'd256;

  // REQUEST STATES
  localparam [1:0] R_IDLE = 2'd0;
  localparam [1:0] R_BASE = 2'd1;
  localparam [1:0] R_ISSUE = 2'd2;

  // BAG SLOTS
  reg [15:0] slot_bag[0:GBUF-1];
  reg [GSW-1:0] alloc_ptr;
  reg [GSW-1:0] req_ptr;
  reg [GSW-1:0] fill_ptr;
  reg [GSW-1:0] free_ptr;
  reg [CNTW-1:0] alloc_count;  // slots taken and not yet released
  reg [CNTW-1:0] req_count;  // slots taken and not yet requested
  reg [GBUF-1:0] filled;

  wire gq_take = gq_valid && gq_ready;
  wire gq_keep = gq_take && !drain;
  wire req_done;

  wire [CNTW-1:0] alloc_count_next = alloc_count + {{(CNTW - 1) {1'b0}}, gq_keep} -
      {{(CNTW - 1) {1'b0}}, buf_release};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr   <= {GSW{1'b0}};
      free_ptr    <= {GSW{1'b0}};
      alloc_count <= {CNTW{1'b0}};
      req_count   <= {CNTW{1'b0}};
      gq_ready    <= 1'b0;
    end else if (go) begin
      alloc_ptr   <= {GSW{1'b0}};
      free_ptr    <= {GSW{1'b0}};
      alloc_count <= {CNTW{1'b0}};
      req_count   <= {CNTW{1'b0}};
      gq_ready    <= 1'b1;
    end else begin
      if (gq_keep) alloc_ptr <= alloc_ptr + 1'b1;
      if (buf_release) free_ptr <= free_ptr + 1'b1;
      alloc_count <= alloc_count_next;
      req_count <= req_count + {{(CNTW - 1) {1'b0}}, gq_keep} - {{(CNTW - 1) {1'b0}}, req_done};
      gq_ready <= active && (drain || (alloc_count_next < GBUF[CNTW-1:0]));
    end
  end

  always @(posedge clk) begin
    if (gq_keep) slot_bag[alloc_ptr] <= gq_bag;
  end

  // REQUESTS
  // A bag's gradient is dim words of 4 bytes, in requests of at most 256 bytes.
  reg  [ 1:0] req_state;
  reg  [31:0] req_addr;
  reg  [ 9:0] req_left;
  wire [ 9:0] bag_bytes = {cfg_dim, 2'b00};
  wire [ 9:0] req_size = (req_left < MAX_REQ) ? req_left : MAX_REQ;
  wire        req_slot_free = !grad_req_valid || grad_req_ready;
  wire        req_issue = (req_state == R_ISSUE) && req_slot_free && !halt && !drain;
  wire [23:0] bag_offset = slot_bag[req_ptr] * {16'd0, cfg_dim};

  assign req_done = req_issue && (req_left <= MAX_REQ);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_state      <= R_IDLE;
      req_ptr        <= {GSW{1'b0}};
      req_addr       <= 32'd0;
      req_left       <= 10'd0;
      grad_req_valid <= 1'b0;
      grad_req_addr  <= 32'd0;
      grad_req_bytes <= 9'd0;
    end else begin
      if (grad_req_ready) grad_req_valid <= 1'b0;
      if (go) begin
        req_state <= R_IDLE;
        req_ptr   <= {GSW{1'b0}};
      end else begin
        case (req_state)
          R_IDLE: begin
            if ((req_count != {CNTW{1'b0}}) && !halt && !drain) req_state <= R_BASE;
          end
          R_BASE: begin
            req_addr  <= cfg_pooled + {6'd0, bag_offset, 2'b00};
            req_left  <= bag_bytes;
            req_state <= R_ISSUE;
          end
          R_ISSUE: begin
            if (halt || drain) begin
              req_state <= R_IDLE;
            end else if (req_issue) begin
              grad_req_valid <= 1'b1;
              grad_req_addr  <= req_addr;
              grad_req_bytes <= req_size[8:0];
              req_addr       <= req_addr + {22'd0, req_size};
              req_left       <= req_left - req_size;
              if (req_done) begin
                req_ptr   <= req_ptr + 1'b1;
                req_state <= R_IDLE;
              end
            end
          end
          default: req_state <= R_IDLE;
        endcase
      end
    end
  end

  // REQUEST ADDRESSES IN FLIGHT
  wire [          31:0] route_head;
  wire                  route_empty;
  wire                  rsp_take = grad_rsp_valid && grad_rsp_ready;

  // Level and full flag read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROUTE_CNTW-1:0] route_count;
  wire                  route_full;
  /* verilator lint_on UNUSEDSIGNAL */

  ldm_idx_fifo #(
      .WIDTH(32),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(req_issue),
      .push_data (req_addr),
      .pop       (rsp_take && grad_rsp_last),
      .head      (route_head),
      .count     (route_count),
      .empty     (route_empty),
      .full      (route_full)
  );

  // Responses are always taken, because the read engine reserved their space.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_rsp_ready <= 1'b0;
    end else begin
      grad_rsp_ready <= 1'b1;
    end
  end

  // FILL
  reg  [      7:0] fill_word;
  reg              fill_err;
  wire [      7:0] bag_words = (cfg_dim + (BUS_BYTES[7:0] / 8'd4) - 8'd1) >> (BUS_SHIFT - 2);
  wire             fill_close = rsp_take && (fill_word == bag_words - 8'd1);
  wire [      7:0] fill_elem = fill_word * EPW[7:0];
  wire [LANEW-1:0] fill_col = (LANES > 1) ? fill_elem[LANEW-1:0] : {LANEW{1'b0}};
  wire [  GGW-1:0] fill_group = fill_elem[LANEW+:GGW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr  <= {GSW{1'b0}};
      fill_word <= 8'd0;
      fill_err  <= 1'b0;
      filled    <= {GBUF{1'b0}};
      gr_valid  <= 1'b0;
      gr_err    <= 1'b0;
      fail      <= 1'b0;
      fail_item <= 24'd0;
      fail_addr <= 32'd0;
    end else if (go) begin
      fill_ptr  <= {GSW{1'b0}};
      fill_word <= 8'd0;
      fill_err  <= 1'b0;
      filled    <= {GBUF{1'b0}};
      gr_valid  <= 1'b0;
      gr_err    <= 1'b0;
      fail      <= 1'b0;
      fail_item <= 24'd0;
      fail_addr <= 32'd0;
    end else begin
      gr_valid <= fill_close;
      gr_err   <= fill_close && (fill_err || grad_rsp_err);
      if (rsp_take) begin
        fill_word <= fill_close ? 8'd0 : fill_word + 8'd1;
        fill_err  <= !fill_close && (fill_err || grad_rsp_err);
      end
      if (fill_close) begin
        fill_ptr <= fill_ptr + 1'b1;
        if (!fill_err && !grad_rsp_err) filled[fill_ptr] <= 1'b1;
      end
      if (buf_release) filled[free_ptr] <= 1'b0;
      if (rsp_take && grad_rsp_err && !fail) begin
        fail      <= 1'b1;
        fail_item <= {8'd0, slot_bag[fill_ptr]};
        fail_addr <= route_head;
      end
    end
  end

  assign buf_filled = filled;

  // BUFFER COLUMNS
  // Element e of a bag sits in column e mod LANES, so one read gives a lane
  // group and a response word never writes one column twice.
  wire [LANES-1:0] col_sel;

  genvar col;
  generate
    for (col = 0; col < LANES; col = col + 1) begin : g_col
      wire [LANEW:0] part = {1'b0, col[LANEW-1:0]} - {1'b0, fill_col};
      wire           part_here = !part[LANEW] && (part < EPW[LANEW:0]);
      wire [    7:0] part_elem = fill_elem + {{(7 - LANEW) {1'b0}}, part};
      wire           col_write = rsp_take && part_here && (part_elem < cfg_dim);
      wire [   31:0] part_data;

      if (EPW > 1) begin : g_wide
        assign part_data = grad_rsp_data[part[$clog2(EPW)-1:0]*32+:32];
      end else begin : g_narrow
        assign part_data = grad_rsp_data[31:0];
      end

      ldm_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(32)
      ) u_ram (
          .clk    (clk),
          .wr_en  (col_write),
          .wr_addr({fill_ptr, fill_group}),
          .wr_data(part_data),
          .rd_en  (buf_rd_en),
          .rd_addr(buf_rd_addr),
          .rd_data(buf_rd_data[col*32+:32]),
          .sel    (col_sel[col])
      );
    end
  endgenerate

  assign ram_sel = |col_sel;
  assign idle = (req_state == R_IDLE) && !grad_req_valid && route_empty;

endmodule
