// Optimizer write-back: one row and its state word in flight at a time, row data and acknowledgements.
module ldm_opt_wb #(
    parameter integer LANES = 2,
    parameter integer BUS_W = 32,
    parameter integer ENT_W = 4,
    parameter integer NREQ  = 8    // rows decided and not yet requested
) (
    input wire clk,
    input wire rst_n,

    input wire [ 7:0] cfg_dim,
    input wire [31:0] cfg_state,
    input wire        cfg_adagrad,
    input wire        stop,         // start no further row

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
    input  wire             orow_wack_err,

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
    input  wire             ostate_wack_err,

    // ACKNOWLEDGED ENTRIES
    output wire             row_ack_valid,
    output wire             row_ack_err,
    output wire [ENT_W-1:0] row_ack_ent,
    output wire             state_ack_valid,
    output wire             state_ack_err,
    output wire [ENT_W-1:0] state_ack_ent,
    output wire             state_push,
    output wire             state_room
);

  localparam integer ROW_W = LANES * 16;
  localparam integer WQ_W = 32 + 16 + 1 + ENT_W + 32;
  localparam integer DQ_DEPTH = 16;
  localparam integer SDQ_DEPTH = 2;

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

  // ROW START
  // The next row leaves the queue only in the cycle that the last
  // acknowledgement of the unit before it arrives, or later, so at most one
  // row and its state word are ever written and a failed write leaves only
  // that row undefined. The stop includes an error acknowledged in this
  // cycle, so the row behind a failing one is never requested. After a stop
  // the queued rows are dropped here: their data is discarded and they are
  // acknowledged as failed, which keeps their slots.
  wire             row_fire = orow_wreq_valid && orow_wreq_ready;
  wire             st_req_fire = ostate_wreq_valid && ostate_wreq_ready;
  reg              row_owed;  // row of the unit in flight not yet acknowledged
  reg              state_owed;
  reg              data_open;  // requested row, data still to send
  reg              drop_open;  // dropped row, data still to discard
  reg  [ENT_W-1:0] unit_ent;
  reg  [     31:0] row_state;
  reg  [     31:0] row_state_addr;
  wire             wq_more = wq_out[32+ENT_W];
  wire             unit_done = (!row_owed || orow_wack_valid) && (!state_owed || ostate_wack_valid);
  wire             row_send = wq_pop && !stop;
  wire             row_drop = wq_pop && stop;
  wire             data_end;
  wire             drop_end;

  assign wq_pop = wq_valid && unit_done && !drop_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orow_wreq_valid <= 1'b0;
      row_owed        <= 1'b0;
      state_owed      <= 1'b0;
      data_open       <= 1'b0;
      drop_open       <= 1'b0;
    end else begin
      if (row_send) orow_wreq_valid <= 1'b1;
      else if (row_fire) orow_wreq_valid <= 1'b0;
      row_owed   <= row_send || (row_owed && !orow_wack_valid);
      state_owed <= (row_send && wq_more) || (state_owed && !ostate_wack_valid);
      data_open  <= row_send || (data_open && !data_end);
      drop_open  <= row_drop || (drop_open && !drop_end);
    end
  end

  always @(posedge clk) begin
    if (wq_pop) begin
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

  // ROW DATA
  // A data word is shown to the write engine only once its row has been
  // requested, because a shown word must be held until the engine takes it,
  // and the row behind a failing one is dropped instead.
  wire dq_valid;
  wire dq_last;
  wire dq_pop = dq_valid && (drop_open || (data_open && orow_wdat_ready));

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
      .out_ready(drop_open || (data_open && orow_wdat_ready)),
      .out_data ({dq_last, orow_wdat_data[ROW_W-1:0]})
  );

  assign orow_wdat_valid = dq_valid && data_open;
  assign orow_wdat_last  = dq_last;
  assign dat_taken       = dq_pop;
  assign data_end        = orow_wdat_valid && orow_wdat_ready && dq_last;
  assign drop_end        = drop_open && dq_valid && dq_last;

  // STATE WORD
  // The state request waits until the write engine has taken the first data
  // word of its row, which it takes only for the request it is forming. The
  // engine would otherwise choose a state word whose data is here ahead of a
  // row whose data is still in the lanes, and split the unit.
  reg  state_wait;  // row request taken, state request not yet raised
  reg  row_begun;  // first data word of that row taken
  reg  dat_at_start;  // the next row data word is the first of its row

  wire row_begin = orow_wdat_valid && orow_wdat_ready && dat_at_start && cfg_adagrad;
  wire state_raise = state_wait && (row_begun || row_begin);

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

  // ACKNOWLEDGEMENTS
  // Every acknowledgement belongs to the one unit in flight. A dropped row is
  // acknowledged with its last discarded word, when no unit is in flight.
  assign row_ack_valid       = orow_wack_valid || drop_end;
  assign row_ack_err         = orow_wack_err || drop_end;
  assign row_ack_ent         = unit_ent;
  assign state_ack_valid     = ostate_wack_valid || (drop_end && orow_wreq_more);
  assign state_ack_err       = ostate_wack_err || drop_end;
  assign state_ack_ent       = unit_ent;

endmodule
