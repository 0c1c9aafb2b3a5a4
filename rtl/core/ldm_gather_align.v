// Read engine realigner and response queue for one client.
module ldm_gather_align #(
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8,
    parameter integer OFFW      = $clog2(BUS_BYTES) - 1
) (
    input wire clk,
    input wire rst_n,

    // BEAT FROM THE REORDER BUFFER
    input wire             beat_valid,
    input wire             beat_first,   // first beat of the request
    input wire             beat_last,    // last beat of the request
    input wire [ OFFW-1:0] beat_offset,  // request start in halfwords
    input wire [      8:0] beat_bytes,   // request length, taken with the first beat
    input wire             beat_flush,   // a word from the held beat follows the last beat
    input wire             beat_err,
    input wire [BUS_W-1:0] beat_data,

    // CREDITS
    input  wire [1:0] reserve,  // words promised by the scheduler this cycle
    output wire [1:0] space,    // words the scheduler may still promise

    // CLIENT RESPONSE
    output reg              rsp_valid,
    input  wire             rsp_ready,
    output wire [BUS_W-1:0] rsp_data,
    output wire             rsp_last,
    output wire             rsp_err,

    output wire busy
);

  localparam integer HALVES = BUS_BYTES / 2;
  localparam [1:0] DEPTH = 2'd3;
  localparam [8:0] WORD_BYTES = BUS_BYTES[8:0];
  localparam integer ENTRYW = BUS_W + 2;

  // REALIGNER STATE
  reg  [ BUS_W-1:0] hold;
  reg               hold_err;
  reg  [       8:0] bytes_left;
  reg  [  OFFW-1:0] offset;
  reg               flush_pend;

  // QUEUE STATE
  reg  [ENTRYW-1:0] entry                                                        [0:DEPTH-1];
  reg  [       1:0] count;
  reg  [       1:0] used;  // queued words plus words promised to beats in flight

  wire              pop = rsp_valid && rsp_ready;

  assign space = DEPTH[1:0] - used + {1'b0, pop};
  assign rsp_data = entry[0][BUS_W-1:0];
  assign rsp_last = entry[0][BUS_W];
  assign rsp_err = entry[0][BUS_W+1];
  assign busy = (used != 2'd0) || flush_pend;

  // WORD ASSEMBLY
  wire [8:0] left_now = (beat_valid && beat_first) ? beat_bytes : bytes_left;
  wire [OFFW-1:0] off_now = beat_valid ? beat_offset : offset;
  wire aligned = (off_now == {OFFW{1'b0}});
  wire [BUS_W-1:0] held_shifted = hold >> (16 * offset);
  wire [BUS_W-1:0] beat_shifted = beat_data >> (16 * beat_offset);
  wire [ BUS_W-1:0] joined = (beat_data << (BUS_W - 16 * beat_offset)) | (hold >> (16 * beat_offset));
  reg [BUS_W-1:0] word_raw;
  reg word_err;
  reg word_push;
  reg [BUS_W-1:0] keep_mask;

  always @(*) begin
    word_push = 1'b0;
    word_raw  = beat_data;
    word_err  = beat_err;
    if (flush_pend) begin
      word_push = 1'b1;
      word_raw  = held_shifted;
      word_err  = hold_err;
    end else if (beat_valid) begin
      if (aligned) begin
        word_push = 1'b1;
      end else if (beat_first) begin
        word_push = beat_last;
        word_raw  = beat_shifted;
      end else begin
        word_push = 1'b1;
        word_raw  = joined;
        word_err  = beat_err || hold_err;
      end
    end
  end

  // Bytes past the end of the request read as zero.
  genvar half;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_keep
      localparam [8:0] HALF_START = 2 * half;
      always @(*) keep_mask[16*half+:16] = (HALF_START < left_now) ? 16'hFFFF : 16'h0000;
    end
  endgenerate

  wire              word_last = (left_now <= WORD_BYTES);
  wire [ENTRYW-1:0] word_entry = {word_err, word_last, word_raw & keep_mask};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_err   <= 1'b0;
      bytes_left <= 9'd0;
      offset     <= {OFFW{1'b0}};
      flush_pend <= 1'b0;
    end else begin
      flush_pend <= beat_valid && beat_last && beat_flush && !aligned;
      if (beat_valid) begin
        offset   <= beat_offset;
        hold_err <= beat_err;
      end
      if (word_push) bytes_left <= word_last ? 9'd0 : left_now - WORD_BYTES;
      else if (beat_valid && beat_first) bytes_left <= beat_bytes;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) hold <= beat_data;
  end

  // RESPONSE QUEUE
  wire [1:0] write_index = pop ? count - 2'd1 : count;
  wire [1:0] count_next = count + {1'b0, word_push} - {1'b0, pop};

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_entry
      localparam [1:0] INDEX = slot;

      wire [ENTRYW-1:0] next_entry;

      if (slot < DEPTH - 1) begin : g_shift
        assign next_entry = entry[slot+1];
      end else begin : g_tail
        assign next_entry = entry[slot];
      end

      always @(posedge clk) begin
        if (word_push && (write_index == INDEX)) entry[slot] <= word_entry;
        else if (pop) entry[slot] <= next_entry;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= 2'd0;
      used      <= 2'd0;
      rsp_valid <= 1'b0;
    end else begin
      count     <= count_next;
      used      <= used + reserve - {1'b0, pop};
      rsp_valid <= count_next != 2'd0;
    end
  end

endmodule
