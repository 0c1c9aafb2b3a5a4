// AXI4-Stream slave for pooled gradients: packet checks, two bag buffers and the flush.
module ldm_axis_in (
    input wire clk,
    input wire rst_n,

    // JOB
    input wire        job_go,     // a BACKWARD starts
    input wire        job_stop,   // the job has failed or is aborted, take no more beats
    input wire [ 7:0] cfg_dim,
    input wire [15:0] cfg_start,  // first bag
    input wire [15:0] cfg_bags,   // bag count B
    input wire        flush,      // STATUS.FLUSH, drop every beat

    // AXI4-STREAM SLAVE
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [127:0] s_axis_tdata,
    input  wire         s_axis_tlast,

    // WHOLE BAGS TO THE ACCUMULATOR
    output wire         grad_valid,
    input  wire         grad_ready,
    output wire [127:0] grad_data,
    output wire         grad_last,
    output wire [ 15:0] grad_bag,

    // REPORT
    output reg         stream_err,      // a malformed packet, pulse
    output reg  [15:0] stream_err_bag,
    output wire        in_busy,         // holds or still owes beats of the job
    output wire        in_done,         // every packet of the job has been taken
    output wire        ram_sel
);

  localparam integer BEAT_W = 6;
  localparam integer ADDR_W = 6;  // bag buffer and beat
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_W = 128 + 17;  // last, bag, data
  localparam integer READ_LAT = 2;

  // JOB STATE
  // Dim and B are kept for the whole job, because the descriptor words change
  // with the next job while the buffers may still drain.
  reg active;
  reg [7:0] dim;
  reg [15:0] bags;
  reg [15:0] in_bag;  // bag of the packet being received
  reg [BEAT_W-1:0] in_beat;
  reg in_buf;
  reg [1:0] full;  // buffer holds a whole bag
  reg [15:0] full_bag[0:1];
  reg failed;

  wire [BEAT_W-1:0] beats = dim[BEAT_W+1:2] + {{(BEAT_W - 1) {1'b0}}, |dim[1:0]};
  wire in_last_beat = (in_beat == beats - 1'b1);

  // INTAKE
  // Gradients are taken only for bags still owed and only into a free buffer.
  wire owed = active && !failed && !job_stop && (in_bag != bags);
  wire want = owed && !full[in_buf];

  assign s_axis_tready = flush || want;

  wire take = s_axis_tvalid && s_axis_tready && !flush;
  wire early_last = take && s_axis_tlast && !in_last_beat;
  wire missing_last = take && !s_axis_tlast && in_last_beat;
  wire bag_in = take && s_axis_tlast && in_last_beat;
  wire bag_out;
  wire out_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active         <= 1'b0;
      dim            <= 8'd0;
      bags           <= 16'd0;
      in_bag         <= 16'd0;
      in_beat        <= {BEAT_W{1'b0}};
      in_buf         <= 1'b0;
      full           <= 2'b00;
      failed         <= 1'b0;
      stream_err     <= 1'b0;
      stream_err_bag <= 16'd0;
    end else if (job_go) begin
      active     <= 1'b1;
      dim        <= cfg_dim;
      bags       <= cfg_bags;
      in_bag     <= cfg_start;
      in_beat    <= {BEAT_W{1'b0}};
      in_buf     <= 1'b0;
      full       <= 2'b00;
      failed     <= 1'b0;
      stream_err <= 1'b0;
    end else begin
      stream_err <= early_last || missing_last;
      if (early_last || missing_last) begin
        failed         <= 1'b1;
        stream_err_bag <= in_bag;
      end
      if (take) in_beat <= in_last_beat ? {BEAT_W{1'b0}} : in_beat + 1'b1;
      if (bag_in) begin
        in_bag <= in_bag + 16'd1;
        in_buf <= !in_buf;
      end
      full <= (full | (bag_in ? (2'b01 << in_buf) : 2'b00)) &
          ~(bag_out ? (2'b01 << out_buf) : 2'b00);
      if (job_stop) active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (bag_in) full_bag[in_buf] <= in_bag;
  end

  // BAG BUFFERS
  reg rd_buf;
  reg [BEAT_W-1:0] rd_beat;
  wire [127:0] rd_data;
  reg [READ_LAT-1:0] rd_valid;
  reg [16:0] rd_ctl[0:READ_LAT-1];  // last, bag
  wire [$clog2(OUT_DEPTH):0] out_count;
  wire out_empty;
  wire [OUT_W-1:0] out_head;
  wire [3:0] out_level = {1'b0, out_count} + {3'd0, rd_valid[0]} + {3'd0, rd_valid[1]};
  wire out_space = out_level < OUT_DEPTH[3:0];
  wire read_go = full[rd_buf] && out_space;
  wire read_last = (rd_beat == beats - 1'b1);

  // Queue fill flag read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bag_out = read_go && read_last;
  assign out_buf = rd_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf   <= 1'b0;
      rd_beat  <= {BEAT_W{1'b0}};
      rd_valid <= {READ_LAT{1'b0}};
    end else if (job_go) begin
      rd_buf   <= 1'b0;
      rd_beat  <= {BEAT_W{1'b0}};
      rd_valid <= {READ_LAT{1'b0}};
    end else begin
      rd_valid <= {rd_valid[READ_LAT-2:0], read_go};
      if (read_go) begin
        rd_beat <= read_last ? {BEAT_W{1'b0}} : rd_beat + 1'b1;
        if (read_last) rd_buf <= !rd_buf;
      end
    end
  end

  always @(posedge clk) begin
    if (read_go) rd_ctl[0] <= {read_last, full_bag[rd_buf]};
    if (rd_valid[0]) rd_ctl[1] <= rd_ctl[0];
  end

  ldm_ram_2p #(
      .DEPTH(2 ** ADDR_W),
      .WIDTH(128)
  ) u_buf (
      .clk    (clk),
      .wr_en  (take),
      .wr_addr({in_buf, in_beat[ADDR_W-2:0]}),
      .wr_data(s_axis_tdata),
      .rd_en  (read_go),
      .rd_addr({rd_buf, rd_beat[ADDR_W-2:0]}),
      .rd_data(rd_data),
      .sel    (ram_sel)
  );

  // OUTPUT QUEUE
  ldm_idx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (job_go),
      .push_count(rd_valid[READ_LAT-1]),
      .push_data ({rd_ctl[1], rd_data}),
      .pop       (grad_valid && grad_ready),
      .head      (out_head),
      .count     (out_count),
      .empty     (out_empty),
      .full      (out_full)
  );

  assign grad_valid = !out_empty;
  assign grad_data = out_head[127:0];
  assign grad_bag = out_head[143:128];
  assign grad_last = out_head[OUT_W-1];

  // Dropping beats under the flush needs no clock, so it does not count as busy.
  assign in_busy = owed || (full != 2'b00) || (rd_valid != {READ_LAT{1'b0}}) || !out_empty;
  assign in_done = (in_bag == bags);

endmodule
