// Row-segment reads of one table stream and their regrouping into element groups.
module ldm_dfb_rows #(
    parameter integer BUS_BYTES = 4,
    parameter integer KEY_LANES = BUS_BYTES / 4,
    parameter integer BUS_W     = BUS_BYTES * 8
) (
    input wire clk,
    input wire rst_n,

    // REGION
    input wire        start,
    input wire [31:0] start_row,   // address of the row holding region element 0
    input wire [ 7:0] start_elem,
    input wire [ 7:0] dim,
    input wire [15:0] stride,
    input wire [20:0] count,
    input wire        halt,

    // READ CLIENT
    output reg              req_valid,
    input  wire             req_ready,
    output reg  [     31:0] req_addr,
    output reg  [      8:0] req_bytes,
    input  wire             rsp_valid,
    output wire             rsp_ready,
    input  wire [BUS_W-1:0] rsp_data,
    input  wire             rsp_last,
    input  wire             rsp_err,

    // ELEMENT GROUPS
    output wire                    grp_valid,
    input  wire                    grp_take,
    output wire [KEY_LANES*16-1:0] grp_data,

    // FAILURE AND DRAIN
    output reg         fail,
    output reg  [20:0] fail_item,
    output reg  [31:0] fail_addr,
    output wire        idle
);

  localparam integer WORD_ELEMS = BUS_BYTES / 2;
  localparam integer CAP = WORD_ELEMS + KEY_LANES;
  localparam integer CNTW = $clog2(CAP + 1);
  localparam integer OUTW = 16;  // outstanding requests
  localparam [CNTW-1:0] LANES_C = KEY_LANES[CNTW-1:0];

  integer        i;

  // REQUEST WALK
  reg            walk_active;
  reg     [20:0] walk_left;
  reg     [ 7:0] walk_elem;
  reg     [31:0] walk_row;
  wire    [ 7:0] walk_room = dim - walk_elem;
  wire    [20:0] walk_seg = ({13'd0, walk_room} < walk_left) ? {13'd0, walk_room} : walk_left;
  wire           req_fire = req_valid && req_ready;
  wire           walk_step = walk_active && !halt && (!req_valid || req_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_left   <= 21'd0;
      walk_elem   <= 8'd0;
      walk_row    <= 32'd0;
      req_valid   <= 1'b0;
    end else if (start) begin
      walk_active <= 1'b1;
      walk_left   <= count;
      walk_elem   <= start_elem;
      walk_row    <= start_row;
      req_valid   <= 1'b0;
    end else begin
      if (req_fire) req_valid <= 1'b0;
      if (halt) walk_active <= 1'b0;
      if (walk_step) begin
        req_valid   <= 1'b1;
        walk_left   <= walk_left - walk_seg;
        walk_elem   <= 8'd0;
        walk_row    <= walk_row + {16'd0, stride};
        walk_active <= (walk_left != walk_seg);
      end
    end
  end

  always @(posedge clk) begin
    if (walk_step) begin
      req_addr  <= walk_row + {23'd0, walk_elem, 1'b0};
      req_bytes <= {walk_seg[7:0], 1'b0};
    end
  end

  // OUTSTANDING REQUESTS
  reg [OUTW-1:0] outstanding;
  wire rsp_fire = rsp_valid && rsp_ready;
  wire rsp_done = rsp_fire && rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= {OUTW{1'b0}};
    else if (start) outstanding <= {OUTW{1'b0}};
    else
      outstanding <= outstanding + {{(OUTW - 1) {1'b0}}, req_fire} - {{(OUTW - 1) {1'b0}}, rsp_done};
  end

  assign idle = (outstanding == {OUTW{1'b0}}) && !req_valid && !walk_active;

  // RESPONSE WALK
  // The consumer follows the same row walk, so each word knows how many of
  // its elements belong to the region and which request it came from.
  reg             discard;
  reg  [    20:0] cons_pend;  // elements not yet assigned to a request
  reg  [     7:0] cons_elem;
  reg  [    31:0] cons_row;
  reg  [    20:0] cons_index;  // region index of the next request
  reg  [     7:0] seg_left;  // elements left in the current request
  reg  [    20:0] seg_item;
  reg  [    31:0] seg_addr;
  reg  [    20:0] out_left;  // elements not yet handed out as groups

  wire            seg_first = (seg_left == 8'd0);
  wire [     7:0] cons_room = dim - cons_elem;
  wire [     7:0] new_seg = ({13'd0, cons_room} < cons_pend) ? cons_room : cons_pend[7:0];
  wire [     7:0] word_seg = seg_first ? new_seg : seg_left;
  wire [     7:0] word_take = (word_seg < WORD_ELEMS[7:0]) ? word_seg : WORD_ELEMS[7:0];
  wire [    20:0] word_item = seg_first ? cons_index : seg_item;
  wire [    31:0] word_addr = seg_first ? cons_row + {23'd0, cons_elem, 1'b0} : seg_addr;

  // GROUP BUFFER
  reg  [    15:0] buffer                                                                  [0:CAP-1];
  reg  [CNTW-1:0] buf_count;

  assign rsp_ready = discard || halt || (buf_count <= LANES_C);

  wire word_keep = rsp_fire && !discard && !halt && !rsp_err;
  wire word_bad = rsp_fire && !discard && !halt && rsp_err;

  assign grp_valid = (buf_count >= LANES_C) ||
      ((buf_count != {CNTW{1'b0}}) && ({{(21 - CNTW) {1'b0}}, buf_count} == out_left));

  genvar lane;
  generate
    for (lane = 0; lane < KEY_LANES; lane = lane + 1) begin : g_lane
      assign grp_data[lane*16+:16] = buffer[lane];
    end
  endgenerate

  wire [CNTW-1:0] pop_count = !grp_take ? {CNTW{1'b0}} : (buf_count < LANES_C) ? buf_count : LANES_C;
  wire [CNTW-1:0] kept = buf_count - pop_count;
  wire [CNTW-1:0] add_count = word_keep ? word_take[CNTW-1:0] : {CNTW{1'b0}};

  wire [31:0] pop_wide = {{(32 - CNTW) {1'b0}}, pop_count};
  wire [31:0] kept_wide = {{(32 - CNTW) {1'b0}}, kept};
  wire [31:0] add_wide = {{(32 - CNTW) {1'b0}}, add_count};

  // Source indices are clamped to the array ends, and the shifted entry is
  // picked by constant indices. The clamp never changes a selected value,
  // because a kept entry lies below the count and an added one inside the word.
  localparam integer PICK_W = $clog2(WORD_ELEMS);
  integer              slot;
  integer              src;
  reg     [      31:0] move_from;
  reg     [      31:0] add_raw   [0:CAP-1];
  reg     [      15:0] moved     [0:CAP-1];
  reg     [      15:0] added     [0:CAP-1];
  reg     [PICK_W-1:0] add_pick;

  always @(*) begin
    for (slot = 0; slot < CAP; slot = slot + 1) begin
      move_from = slot + pop_wide;
      if (move_from > CAP - 1) move_from = CAP - 1;
      moved[slot] = buffer[CAP-1];
      for (src = 0; src < CAP; src = src + 1) begin
        if (move_from == src) moved[slot] = buffer[src];
      end
      add_raw[slot] = slot - kept_wide;
      add_pick = (add_raw[slot] > WORD_ELEMS - 1) ? WORD_ELEMS[PICK_W-1:0] - 1'b1 :
          add_raw[slot][PICK_W-1:0];
      added[slot] = rsp_data[add_pick*16+:16];
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CAP; i = i + 1) begin
      if (i < kept_wide) buffer[i] <= moved[i];
      else if (add_raw[i] < add_wide) buffer[i] <= added[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard    <= 1'b0;
      cons_pend  <= 21'd0;
      cons_elem  <= 8'd0;
      cons_row   <= 32'd0;
      cons_index <= 21'd0;
      seg_left   <= 8'd0;
      seg_item   <= 21'd0;
      seg_addr   <= 32'd0;
      out_left   <= 21'd0;
      buf_count  <= {CNTW{1'b0}};
      fail       <= 1'b0;
      fail_item  <= 21'd0;
      fail_addr  <= 32'd0;
    end else if (start) begin
      discard    <= 1'b0;
      cons_pend  <= count;
      cons_elem  <= start_elem;
      cons_row   <= start_row;
      cons_index <= 21'd0;
      seg_left   <= 8'd0;
      out_left   <= count;
      buf_count  <= {CNTW{1'b0}};
      fail       <= 1'b0;
    end else begin
      fail <= 1'b0;
      if (rsp_fire) begin
        if (seg_first) begin
          seg_item   <= cons_index;
          seg_addr   <= word_addr;
          cons_index <= cons_index + {13'd0, new_seg};
          cons_pend  <= cons_pend - {13'd0, new_seg};
          cons_elem  <= 8'd0;
          cons_row   <= cons_row + {16'd0, stride};
        end
        seg_left <= word_seg - word_take;
      end
      if (word_bad) begin
        discard   <= 1'b1;
        fail      <= 1'b1;
        fail_item <= word_item;
        fail_addr <= word_addr;
      end
      buf_count <= kept + add_count;
      out_left  <= out_left - {{(21 - CNTW) {1'b0}}, pop_count};
    end
  end

endmodule
