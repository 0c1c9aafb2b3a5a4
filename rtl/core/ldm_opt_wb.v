// Optimizer write-back: row and state word requests as units, a window of units in flight, row data and acknowledgements.
module ldm_opt_wb #(
    parameter integer LANES  = 2,
    parameter integer BUS_W  = 32,
    parameter integer ENT_W  = 4,
    parameter integer NENT   = 16,
    parameter integer NREQ   = 8,   // rows decided and not yet requested
    parameter integer WINDOW = 8,   // units in flight with no held row
    parameter integer HELD_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [     7:0] cfg_dim,
    input wire [    31:0] cfg_state,
    input wire            cfg_adagrad,
    input wire            stop,         // start no further row
    input wire [HELD_W:0] held_count,
    input wire            row_due,      // the next row's first data word arrives in four cycles

    // DECIDED ROWS
    input  wire             req_push,
    input  wire [     31:0] req_addr,
    input  wire [     15:0] req_row,
    input  wire             req_more,   // Adagrad, a state word follows
    input  wire [ENT_W-1:0] req_ent,
    input  wire [     31:0] req_state,  // new state word
    output wire             req_room,

    // UPDATED ROW DATA
    input  wire                dat_push,
    input  wire                dat_last,
    input  wire [LANES*16-1:0] dat_row,
    output wire                dat_room,
    output wire                dat_taken,

    // TABLE ROWS, WRITE CLIENT 2
    output reg              orow_wreq_valid,
    input  wire             orow_wreq_ready,
    output reg  [     31:0] orow_wreq_addr,
    output wire [      8:0] orow_wreq_bytes,
    output reg  [     23:0] orow_wreq_item,
    output reg              orow_wreq_more,
    output wire             orow_wreq_barrier,
    output wire             orow_wdat_valid,
    input  wire             orow_wdat_ready,
    output wire [BUS_W-1:0] orow_wdat_data,
    output wire             orow_wdat_last,
    input  wire             orow_wack_valid,

    // STATE WORDS, WRITE CLIENT 3
    output reg              ostate_wreq_valid,
    input  wire             ostate_wreq_ready,
    output reg  [     31:0] ostate_wreq_addr,
    output wire [      8:0] ostate_wreq_bytes,
    output reg  [     23:0] ostate_wreq_item,
    output wire             ostate_wreq_more,
    output wire             ostate_wreq_barrier,
    output wire             ostate_wdat_valid,
    input  wire             ostate_wdat_ready,
    output wire [BUS_W-1:0] ostate_wdat_data,
    output wire             ostate_wdat_last,
    input  wire             ostate_wack_valid,

    // ACKNOWLEDGED ENTRIES
    output wire [ENT_W-1:0] row_ack_ent,
    output wire [ENT_W-1:0] state_ack_ent,
    output wire             drop_ack_valid,  // a row dropped here, never requested
    output wire [ENT_W-1:0] drop_ack_ent,
    output wire             state_push,
    output wire             state_room
);

  localparam integer ROW_W = LANES * 16;
  localparam integer WQ_W = 32 + 16 + 1 + ENT_W + 32;
  localparam integer DQ_DEPTH = 16;
  localparam integer SDQ_DEPTH = 2;
  localparam integer WIN_W = HELD_W + 1;  // units in flight, held rows
  localparam [WIN_W-1:0] WIN_ONE = 1;
  localparam [WIN_W-1:0] WINDOW_SIZE = WINDOW[WIN_W-1:0];

  // REQUEST QUEUE
  wire            wq_pop;
  wire            wq_valid;
  wire [WQ_W-1:0] wq_out;

  ldm_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(NREQ)
  ) u_req_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (req_room),
      .in_data  ({req_addr, req_row, req_more, req_ent, req_state}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_out)
  );

  // WINDOW
  // A unit is in flight from its start until its row and state word are both
  // acknowledged. Each client acknowledges in request order, so the units in
  // flight are the larger of the rows and the state words still owed. Every
  // held row takes one unit off the window, which bounds the rows that one job
  // can leave held.
  reg [WIN_W-1:0] rows_owed;
  reg [WIN_W-1:0] states_owed;
  wire [WIN_W-1:0] window_limit = WINDOW_SIZE - held_count;
  wire window_open = (rows_owed < window_limit) && (states_owed < window_limit);

  // ROW START
  // The row request carries more, and the next row request waits until the
  // write engine has taken the state word's data, which it takes only while
  // it forms the state word. The engine chooses among its queued requests
  // as their data arrives, so this keeps the next row behind the state word
  // and a unit is never interleaved. A row with a state word also waits for
  // room in the state data queue, which no other push can take before its
  // own request is taken. The stop includes an error acknowledged in this
  // cycle, so no row starts behind a failing one. After a stop the queued
  // rows are dropped here: their data is discarded and they are acknowledged
  // as failed, which keeps their slots.
  wire row_fire = orow_wreq_valid && orow_wreq_ready;
  wire st_req_fire = ostate_wreq_valid && ostate_wreq_ready;
  wire st_dat_fire = ostate_wdat_valid && ostate_wdat_ready;
  reg unit_open;
  wire drop_room;
  wire row_data_in;
  reg [ENT_W-1:0] unit_ent;
  reg [31:0] row_state;
  reg [31:0] row_state_addr;
  wire unit_open_next = (unit_open && !st_dat_fire) || (row_fire && orow_wreq_more);
  wire wq_more = wq_out[32+ENT_W];
  wire             start_ok = (!orow_wreq_valid || row_fire) && !unit_open_next &&
      (!wq_more || state_room) && window_open;
  wire row_send = wq_valid && row_data_in && !stop && start_ok;
  wire row_drop = wq_valid && row_data_in && stop && drop_room;

  assign wq_pop = row_send || row_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orow_wreq_valid <= 1'b0;
      unit_open       <= 1'b0;
      rows_owed       <= {WIN_W{1'b0}};
      states_owed     <= {WIN_W{1'b0}};
    end else begin
      unit_open <= unit_open_next;
      if (row_send) orow_wreq_valid <= 1'b1;
      else if (row_fire) orow_wreq_valid <= 1'b0;
      rows_owed <= rows_owed + (row_send ? WIN_ONE : {WIN_W{1'b0}}) -
          (orow_wack_valid ? WIN_ONE : {WIN_W{1'b0}});
      states_owed <= states_owed + ((row_send && wq_more) ? WIN_ONE : {WIN_W{1'b0}}) -
          (ostate_wack_valid ? WIN_ONE : {WIN_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (row_send) begin
      orow_wreq_addr <= wq_out[WQ_W-1-:32];
      orow_wreq_item <= {8'd0, wq_out[32+ENT_W+1+:16]};
      orow_wreq_more <= wq_more;
      unit_ent       <= wq_out[32+:ENT_W];
      row_state      <= wq_out[31:0];
      row_state_addr <= cfg_state + {14'd0, wq_out[32+ENT_W+1+:16], 2'b00};
    end
  end

  assign orow_wreq_bytes   = {cfg_dim, 1'b0};
  assign orow_wreq_barrier = 1'b0;

  // DROPPED ROWS
  // Every row started before the stop has its data ahead of every dropped
  // row, so the data queue serves the started rows first.
  wire drop_head_valid;
  wire drop_end;

  ldm_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(NREQ)
  ) u_drop_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_drop),
      .in_ready (drop_room),
      .in_data  (wq_out[32+:ENT_W]),
      .out_valid(drop_head_valid),
      .out_ready(drop_end),
      .out_data (drop_ack_ent)
  );

  // ROW DATA
  // A row starts, or is dropped, only once row_due has told that its first
  // data word is near. A data word is shown to the write engine only once its
  // row has been requested, because a shown word must be held until the
  // engine takes it, and a row behind a failing one is dropped instead.
  reg  [WIN_W-1:0] rows_open;  // started rows with data still to send
  wire             dq_valid;
  wire             dq_last;
  wire             dq_send = dq_valid && (rows_open != {WIN_W{1'b0}});
  wire             dq_drop = dq_valid && (rows_open == {WIN_W{1'b0}}) && drop_head_valid;
  wire             dq_pop = (dq_send && orow_wdat_ready) || dq_drop;
  wire             data_end = dq_send && orow_wdat_ready && dq_last;
  reg  [  WIN_W:0] rows_due;  // rows due or with data in the queue, not yet started or dropped

  assign row_data_in = (rows_due != {(WIN_W + 1) {1'b0}});

  generate
    if (BUS_W > ROW_W) begin : g_pad
      assign orow_wdat_data[BUS_W-1:ROW_W] = {(BUS_W - ROW_W) {1'b0}};
    end
  endgenerate

  ldm_fifo #(
      .WIDTH(ROW_W + 1),
      .DEPTH(DQ_DEPTH)
  ) u_data_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dat_push),
      .in_ready (dat_room),
      .in_data  ({dat_last, dat_row}),
      .out_valid(dq_valid),
      .out_ready(dq_pop),
      .out_data ({dq_last, orow_wdat_data[ROW_W-1:0]})
  );

  assign orow_wdat_valid = dq_send;
  assign orow_wdat_last  = dq_last;
  assign dat_taken       = dq_pop;
  assign drop_end        = dq_drop && dq_last;
  assign drop_ack_valid  = drop_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_open <= {WIN_W{1'b0}};
      rows_due  <= {(WIN_W + 1) {1'b0}};
    end else begin
      rows_due <= rows_due + {{WIN_W{1'b0}}, row_due} - {{WIN_W{1'b0}}, wq_pop};
      rows_open <= rows_open + (row_send ? WIN_ONE : {WIN_W{1'b0}}) -
          (data_end ? WIN_ONE : {WIN_W{1'b0}});
    end
  end

  // STATE WORD
  // The state request waits until the write engine has taken the first data
  // word of its row, which it takes only for the request it is forming. The
  // engine would otherwise choose a state word whose data is here ahead of a
  // row whose data is still in the lanes, and split the unit. The data word
  // waits in a queue of its own, so a late data handshake never holds the
  // next unit.
  reg  [ENT_W-1:0] st_ent;
  reg              state_wait;  // row request taken, state request not yet raised
  reg              row_begun;  // first data word of that row taken
  reg              dat_at_start;  // the next row data word is the first of its row

  wire             row_begin = dq_send && orow_wdat_ready && dat_at_start && cfg_adagrad;
  wire             state_raise = state_wait && (row_begun || row_begin);

  assign state_push = row_fire && orow_wreq_more;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_wait        <= 1'b0;
      row_begun         <= 1'b0;
      dat_at_start      <= 1'b1;
      ostate_wreq_valid <= 1'b0;
    end else begin
      state_wait <= (state_wait && !state_raise) || state_push;
      row_begun  <= (row_begun || row_begin) && !state_raise;
      if (dq_pop) dat_at_start <= dq_last;
      if (state_raise) ostate_wreq_valid <= 1'b1;
      else if (st_req_fire) ostate_wreq_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (state_push) begin
      ostate_wreq_addr <= row_state_addr;
      ostate_wreq_item <= orow_wreq_item;
      st_ent           <= unit_ent;
    end
  end

  wire [31:0] st_data;

  ldm_fifo #(
      .WIDTH(32),
      .DEPTH(SDQ_DEPTH)
  ) u_state_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_push),
      .in_ready (state_room),
      .in_data  (row_state),
      .out_valid(ostate_wdat_valid),
      .out_ready(ostate_wdat_ready),
      .out_data (st_data)
  );

  assign ostate_wreq_bytes   = 9'd4;
  assign ostate_wreq_more    = 1'b0;
  assign ostate_wreq_barrier = 1'b0;
  assign ostate_wdat_data    = {{(BUS_W - 32) {1'b0}}, st_data};
  assign ostate_wdat_last    = 1'b1;

  // ACKNOWLEDGEMENT ORDER
  // Each client acknowledges in request order, so a queue of entry numbers
  // per client names the entry of every acknowledgement.
  reg [ENT_W-1:0] row_ack_q[0:NENT-1];
  reg [ENT_W-1:0] state_ack_q[0:NENT-1];
  reg [ENT_W:0] row_ack_wr;
  reg [ENT_W:0] row_ack_rd;
  reg [ENT_W:0] state_ack_wr;
  reg [ENT_W:0] state_ack_rd;

  assign row_ack_ent   = row_ack_q[row_ack_rd[ENT_W-1:0]];
  assign state_ack_ent = state_ack_q[state_ack_rd[ENT_W-1:0]];

  always @(posedge clk) begin
    if (row_fire) row_ack_q[row_ack_wr[ENT_W-1:0]] <= unit_ent;
    if (st_req_fire) state_ack_q[state_ack_wr[ENT_W-1:0]] <= st_ent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_ack_wr   <= {(ENT_W + 1) {1'b0}};
      row_ack_rd   <= {(ENT_W + 1) {1'b0}};
      state_ack_wr <= {(ENT_W + 1) {1'b0}};
      state_ack_rd <= {(ENT_W + 1) {1'b0}};
    end else begin
      if (row_fire) row_ack_wr <= row_ack_wr + 1'b1;
      if (orow_wack_valid) row_ack_rd <= row_ack_rd + 1'b1;
      if (st_req_fire) state_ack_wr <= state_ack_wr + 1'b1;
      if (ostate_wack_valid) state_ack_rd <= state_ack_rd + 1'b1;
    end
  end

endmodule
