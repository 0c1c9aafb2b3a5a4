// Optimizer reads: row and state word requests, their responses and the row buffer.
module ldm_opt_fetch #(
    parameter integer LANES     = 2,
    parameter integer BUS_W     = 32,
    parameter integer ENT_W     = 4,
    parameter integer NSPAN     = 8,
    parameter integer BUF_DEPTH = 256
) (
    input wire clk,
    input wire rst_n,

    input wire [31:0] cfg_base,
    input wire [15:0] cfg_stride,
    input wire [31:0] cfg_state,
    input wire [ 7:0] cfg_dim,
    input wire        cfg_adagrad,

    // NEW ROWS
    input  wire             alloc,
    input  wire             alloc_read,
    input  wire [ENT_W-1:0] alloc_ent,
    input  wire [     15:0] alloc_row,
    output reg              addr_valid,
    output reg  [ENT_W-1:0] addr_ent,
    output wire [     31:0] addr_row,

    // TABLE ROWS, READ CLIENT 4
    output wire             orow_req_valid,
    input  wire             orow_req_ready,
    output wire [     31:0] orow_req_addr,
    output wire [      8:0] orow_req_bytes,
    input  wire             orow_rsp_valid,
    output reg              orow_rsp_ready,
    input  wire [BUS_W-1:0] orow_rsp_data,
    input  wire             orow_rsp_last,
    input  wire             orow_rsp_err,

    // STATE WORDS, READ CLIENT 5
    output wire        ostate_req_valid,
    input  wire        ostate_req_ready,
    output wire [31:0] ostate_req_addr,
    output wire [ 8:0] ostate_req_bytes,
    input  wire        ostate_rsp_valid,
    output reg         ostate_rsp_ready,
    input  wire        ostate_rsp_last,

    // RESPONSES
    input  wire [$clog2(BUF_DEPTH)-1:0] row_wr_base,   // span of the row being answered
    output wire                         row_rsp_end,
    output wire                         row_rsp_bad,
    output wire                         state_rsp_end,

    // ROW BUFFER READ
    input  wire                         row_rd_en,
    input  wire [$clog2(BUF_DEPTH)-1:0] row_rd_addr,
    output wire [         LANES*16-1:0] row_rd_data,
    output wire                         row_sel
);

  localparam integer ROW_W = LANES * 16;
  localparam integer GA_W = $clog2(BUF_DEPTH);
  localparam integer GC_W = 8;
  localparam integer RQ_W = 32 + 9;

  // ROW ADDRESS
  // Row times stride takes the two multiplier stages, so the read requests
  // leave two cycles after the read-out starts.
  reg              addr1_valid;
  reg              addr1_read;
  reg              addr2_read;
  reg  [ENT_W-1:0] addr1_ent;
  reg  [     15:0] addr1_row;
  reg  [     15:0] addr2_row;
  wire [     31:0] row_offset;

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_row_offset (
      .clk   (clk),
      .in_en (alloc),
      .mid_en(addr1_valid),
      .a     (alloc_row),
      .b     (cfg_stride),
      .p     (row_offset)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr1_valid <= 1'b0;
      addr_valid  <= 1'b0;
    end else begin
      addr1_valid <= alloc;
      addr_valid  <= addr1_valid;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      addr1_read <= alloc_read;
      addr1_ent  <= alloc_ent;
      addr1_row  <= alloc_row;
    end
    if (addr1_valid) begin
      addr2_read <= addr1_read;
      addr_ent   <= addr1_ent;
      addr2_row  <= addr1_row;
    end
  end

  assign addr_row = cfg_base + row_offset;
  wire [    31:0] state_addr = cfg_state + {14'd0, addr2_row, 2'b00};
  wire            row_rq_push = addr_valid && addr2_read;
  wire            state_rq_push = addr_valid && addr2_read && cfg_adagrad;

  // READ REQUESTS
  // A request waits here only while its span is held, so a queue of spans
  // never overflows. A request that finds its queue empty is shown at once,
  // and enters the queue only when the gather master does not take it.
  wire            row_rq_ready;
  wire            state_rq_ready;
  wire            row_rq_valid;
  wire            state_rq_valid;
  wire [RQ_W-1:0] row_rq_out;
  wire [RQ_W-1:0] state_rq_out;
  wire [RQ_W-1:0] row_rq_in = {addr_row, cfg_dim, 1'b0};
  wire [RQ_W-1:0] state_rq_in = {state_addr, 9'd4};
  wire            row_rq_through = row_rq_push && !row_rq_valid;
  wire            state_rq_through = state_rq_push && !state_rq_valid;

  ldm_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(NSPAN)
  ) u_row_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_rq_push && !(row_rq_through && orow_req_ready)),
      .in_ready (row_rq_ready),
      .in_data  (row_rq_in),
      .out_valid(row_rq_valid),
      .out_ready(orow_req_ready),
      .out_data (row_rq_out)
  );

  ldm_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(NSPAN)
  ) u_state_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_rq_push && !(state_rq_through && ostate_req_ready)),
      .in_ready (state_rq_ready),
      .in_data  (state_rq_in),
      .out_valid(state_rq_valid),
      .out_ready(ostate_req_ready),
      .out_data (state_rq_out)
  );

  wire [RQ_W-1:0] row_rq_shown = row_rq_valid ? row_rq_out : row_rq_in;
  wire [RQ_W-1:0] state_rq_shown = state_rq_valid ? state_rq_out : state_rq_in;

  assign orow_req_valid   = row_rq_valid || row_rq_through;
  assign orow_req_addr    = row_rq_shown[RQ_W-1-:32];
  assign orow_req_bytes   = row_rq_shown[8:0];
  assign ostate_req_valid = state_rq_valid || state_rq_through;
  assign ostate_req_addr  = state_rq_shown[RQ_W-1-:32];
  assign ostate_req_bytes = state_rq_shown[8:0];

  // ROW RESPONSES
  reg  [GC_W-1:0] rsp_row_word;
  reg             rsp_row_err;
  wire            row_rsp_fire = orow_rsp_valid && orow_rsp_ready;
  wire [GA_W-1:0] row_wr_addr = row_wr_base + rsp_row_word[GA_W-1:0];

  assign row_rsp_end = row_rsp_fire && orow_rsp_last;
  assign row_rsp_bad = row_rsp_end && (rsp_row_err || orow_rsp_err);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orow_rsp_ready <= 1'b0;
      rsp_row_word   <= {GC_W{1'b0}};
      rsp_row_err    <= 1'b0;
    end else begin
      orow_rsp_ready <= 1'b1;
      if (row_rsp_end) begin
        rsp_row_word <= {GC_W{1'b0}};
        rsp_row_err  <= 1'b0;
      end else if (row_rsp_fire) begin
        rsp_row_word <= rsp_row_word + 1'b1;
        rsp_row_err  <= rsp_row_err || orow_rsp_err;
      end
    end
  end

  // ROW BUFFER
  ldm_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(ROW_W)
  ) u_row_buf (
      .clk    (clk),
      .wr_en  (row_rsp_fire),
      .wr_addr(row_wr_addr),
      .wr_data(orow_rsp_data[ROW_W-1:0]),
      .rd_en  (row_rd_en),
      .rd_addr(row_rd_addr),
      .rd_data(row_rd_data),
      .sel    (row_sel)
  );

  // STATE RESPONSES
  assign state_rsp_end = ostate_rsp_valid && ostate_rsp_ready && ostate_rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ostate_rsp_ready <= 1'b0;
    else ostate_rsp_ready <= 1'b1;
  end

  wire unused_ready = &{1'b0, row_rq_ready, state_rq_ready};

endmodule
