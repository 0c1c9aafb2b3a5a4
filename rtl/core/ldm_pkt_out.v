// Packet and residual-correction writes: whole-unit requests, data order and acknowledgements.
module ldm_pkt_out #(
    parameter integer BUS_BYTES = 4,
    parameter integer BUS_W     = BUS_BYTES * 8,
    parameter integer CHUNK     = 64
) (
    input wire clk,
    input wire rst_n,
    input wire go,     // job start, clears everything
    input wire flush,  // drops queued packet words and corrections
    input wire halt,   // start no request

    input wire [31:0] cfg_res_out,

    // PACKET WORDS
    input  wire             word_push,
    input  wire [BUS_W-1:0] word_data,
    output wire             word_room,

    // WRITE CHUNKS
    input  wire        desc_push,
    input  wire [31:0] desc_addr,
    input  wire [ 8:0] desc_bytes,
    input  wire [23:0] desc_item,
    input  wire        desc_last,
    output wire        desc_room,

    // CORRECTIONS
    input  wire        corr_valid,
    output wire        corr_ready,
    input  wire [31:0] corr_value,
    input  wire [20:0] corr_index,
    input  wire        corr_run_end,

    // WRITE CLIENT
    output reg              out_req_valid,
    input  wire             out_req_ready,
    output reg  [     31:0] out_req_addr,
    output reg  [      8:0] out_req_bytes,
    output reg  [     23:0] out_req_item,
    output wire             out_req_more,
    output wire             out_req_barrier,
    output wire             out_req_word_item,
    output wire             out_dat_valid,
    input  wire             out_dat_ready,
    output wire [BUS_W-1:0] out_dat_data,
    output wire             out_dat_last,
    input  wire             out_ack_valid,
    input  wire             out_ack_err,

    // RESULTS
    output wire commit,         // every chunk of a packet acknowledged without error
    output wire fail_valid,     // a request came back with an error
    output wire out_streaming,
    output wire out_idle
);

  localparam integer LB = $clog2(BUS_BYTES);
  localparam integer WDEPTH = 2 * CHUNK / BUS_BYTES;  // two chunks or two runs
  localparam integer WCW = $clog2(WDEPTH) + 1;
  localparam integer PER_WORD = BUS_BYTES / 4;  // corrections in one bus word
  localparam integer DESC_W = 32 + 9 + 24 + 1;
  localparam integer RUN_W = 32 + 9 + 24;
  localparam integer ORDER_W = 1 + 6;
  localparam integer ACK_W = 2;  // chunk, last chunk of a packet
  localparam integer ACK_DEPTH = 16;  // covers the write engine's round trip at one request a cycle
  localparam integer ACK_CNTW = $clog2(ACK_DEPTH) + 1;
  localparam [ACK_CNTW-1:0] ACK_LIMIT = ACK_DEPTH[ACK_CNTW-1:0] - 2;

  // PACKET WORD QUEUE
  wire [   BUS_W-1:0] pw_head;
  wire [     WCW-1:0] pw_count;
  wire                pw_empty;
  wire                pw_pop;

  // CHUNK QUEUE
  wire [  DESC_W-1:0] cd_head;
  wire [         2:0] cd_count;
  wire                cd_empty;
  wire                cd_pop;

  // CORRECTION WORD QUEUE
  wire [   BUS_W-1:0] cw_head;
  wire [     WCW-1:0] cw_count;
  wire                cw_empty;
  wire                cw_pop;
  wire                cw_push;
  wire [   BUS_W-1:0] cw_data;

  // RUN QUEUE
  wire [   RUN_W-1:0] rd_head;
  wire [         2:0] rd_count;
  wire                rd_empty;
  wire                rd_pop;
  wire                rd_push;

  // DATA ORDER QUEUE
  wire [ ORDER_W-1:0] od_head;
  wire [         2:0] od_count;
  wire                od_empty;
  wire                od_pop;

  // ACK QUEUE
  wire [   ACK_W-1:0] ak_head;
  wire [ACK_CNTW-1:0] ak_count;
  wire                ak_empty;

  // The room checks use the counts, so the full flags stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                pw_full;
  wire                cd_full;
  wire                cw_full;
  wire                rd_full;
  wire                od_full;
  wire                ak_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                data_clear = go || flush;

  ldm_idx_fifo #(
      .WIDTH(BUS_W),
      .DEPTH(WDEPTH)
  ) u_pkt_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (data_clear),
      .push_count(word_push),
      .push_data (word_data),
      .pop       (pw_pop),
      .head      (pw_head),
      .count     (pw_count),
      .empty     (pw_empty),
      .full      (pw_full)
  );

  ldm_idx_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(4)
  ) u_chunks (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (data_clear),
      .push_count(desc_push),
      .push_data ({desc_last, desc_item, desc_bytes, desc_addr}),
      .pop       (cd_pop),
      .head      (cd_head),
      .count     (cd_count),
      .empty     (cd_empty),
      .full      (cd_full)
  );

  ldm_idx_fifo #(
      .WIDTH(BUS_W),
      .DEPTH(WDEPTH)
  ) u_corr_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (data_clear),
      .push_count(cw_push),
      .push_data (cw_data),
      .pop       (cw_pop),
      .head      (cw_head),
      .count     (cw_count),
      .empty     (cw_empty),
      .full      (cw_full)
  );

  assign word_room = (pw_count < WDEPTH[WCW-1:0]);
  assign desc_room = (cd_count < 3'd4);

  // CORRECTION RUNS
  // A run is a set of consecutive indices, closed by the fill side, and
  // leaves as one request once all of its words are queued.
  reg  [BUS_W-1:0] gather;
  reg  [      1:0] gather_count;
  reg  [     20:0] run_start;
  reg  [      4:0] run_len;
  reg  [     31:0] run_addr;

  wire             corr_take = corr_valid && corr_ready;
  wire [     20:0] start_now = (run_len == 5'd0) ? corr_index : run_start;
  wire [      4:0] len_now = run_len + 5'd1;
  wire             word_full = (gather_count == PER_WORD[1:0] - 2'd1);
  wire [BUS_W-1:0] value_wide = {{(BUS_W - 32) {1'b0}}, corr_value};

  assign corr_ready = (cw_count < WDEPTH[WCW-1:0]) && (rd_count < 3'd4);
  assign cw_push = corr_take && (word_full || corr_run_end);
  assign cw_data = gather | (value_wide << (gather_count * 32));
  assign rd_push = corr_take && corr_run_end;

  always @(*) begin
    run_addr = cfg_res_out + {9'd0, start_now, 2'b00};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather       <= {BUS_W{1'b0}};
      gather_count <= 2'd0;
      run_start    <= 21'd0;
      run_len      <= 5'd0;
    end else if (data_clear) begin
      gather       <= {BUS_W{1'b0}};
      gather_count <= 2'd0;
      run_len      <= 5'd0;
    end else if (corr_take) begin
      run_start <= start_now;
      if (cw_push) begin
        gather       <= {BUS_W{1'b0}};
        gather_count <= 2'd0;
      end else begin
        gather       <= cw_data;
        gather_count <= gather_count + 2'd1;
      end
      run_len <= corr_run_end ? 5'd0 : len_now;
    end
  end

  ldm_idx_fifo #(
      .WIDTH(RUN_W),
      .DEPTH(4)
  ) u_runs (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (data_clear),
      .push_count(rd_push),
      .push_data ({{3'd0, start_now}, {2'd0, len_now, 2'b00}, run_addr}),
      .pop       (rd_pop),
      .head      (rd_head),
      .count     (rd_count),
      .empty     (rd_empty),
      .full      (rd_full)
  );

  // REQUESTS
  // Packet chunks go first. A request is loaded only for a unit whose words
  // are all queued, so an accepted request never waits on the serializer.
  reg req_chunk;
  reg req_last;
  wire req_fire = out_req_valid && out_req_ready;
  wire       load = !halt && (!out_req_valid || req_fire) && (!cd_empty || !rd_empty) &&
      (ak_count < ACK_LIMIT) && (od_count < 3'd2);
  wire load_chunk = !cd_empty;
  wire [8:0] load_bytes = load_chunk ? cd_head[40:32] : rd_head[40:32];
  // A request carries at most 64 bytes, so six bits of the word count suffice.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] load_words_sum = {1'b0, load_bytes} + BUS_BYTES[9:0] - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] load_words = load_words_sum[LB+5:LB];
  reg [5:0] req_words;

  assign cd_pop = load && load_chunk;
  assign rd_pop = load && !load_chunk;
  assign out_req_more = 1'b0;
  assign out_req_barrier = 1'b0;

  // A correction run carries one region index per word, a packet chunk only its first entry's
  assign out_req_word_item = !req_chunk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_req_valid <= 1'b0;
      out_req_addr  <= 32'd0;
      out_req_bytes <= 9'd0;
      out_req_item  <= 24'd0;
      req_chunk     <= 1'b0;
      req_last      <= 1'b0;
      req_words     <= 6'd0;
    end else if (go) begin
      out_req_valid <= 1'b0;
    end else begin
      if (req_fire) out_req_valid <= 1'b0;
      if (load) begin
        out_req_valid <= 1'b1;
        out_req_addr  <= load_chunk ? cd_head[31:0] : rd_head[31:0];
        out_req_bytes <= load_bytes;
        out_req_item  <= load_chunk ? cd_head[64:41] : rd_head[64:41];
        req_chunk     <= load_chunk;
        req_last      <= load_chunk && cd_head[65];
        req_words     <= load_words;
      end
    end
  end

  ldm_idx_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(4)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(req_fire),
      .push_data ({req_chunk, req_words}),
      .pop       (od_pop),
      .head      (od_head),
      .count     (od_count),
      .empty     (od_empty),
      .full      (od_full)
  );

  // DATA IN REQUEST ORDER
  reg  [5:0] beat;
  wire       od_chunk = od_head[6];
  wire [5:0] od_words = od_head[5:0];
  wire       dat_fire = out_dat_valid && out_dat_ready;

  assign out_dat_valid = !od_empty && (od_chunk ? !pw_empty : !cw_empty);
  assign out_dat_data = od_chunk ? pw_head : cw_head;
  assign out_dat_last = (beat == od_words - 6'd1);
  assign pw_pop = dat_fire && od_chunk;
  assign cw_pop = dat_fire && !od_chunk;
  assign od_pop = dat_fire && out_dat_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat <= 6'd0;
    else if (go) beat <= 6'd0;
    else if (dat_fire) beat <= out_dat_last ? 6'd0 : beat + 6'd1;
  end

  // ACKNOWLEDGEMENTS
  reg broken;  // a chunk failed, so no later packet is published

  ldm_idx_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(ACK_DEPTH)
  ) u_acks (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(req_fire),
      .push_data ({req_chunk, req_last}),
      .pop       (out_ack_valid),
      .head      (ak_head),
      .count     (ak_count),
      .empty     (ak_empty),
      .full      (ak_full)
  );

  wire ack_chunk = ak_head[1];
  wire ack_last = ak_head[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) broken <= 1'b0;
    else if (go) broken <= 1'b0;
    else if (out_ack_valid && out_ack_err && ack_chunk) broken <= 1'b1;
  end

  assign commit = out_ack_valid && !out_ack_err && ack_chunk && ack_last && !broken;
  assign fail_valid = out_ack_valid && out_ack_err;

  assign out_streaming = out_req_valid || !od_empty;
  assign out_idle = !out_streaming && ak_empty && pw_empty && cd_empty && cw_empty && rd_empty &&
      (gather_count == 2'd0) && (run_len == 5'd0);

endmodule
