// AXI4-Stream slave for pooled gradients: packet checks, a register slice and the flush.
module ldm_axis_in (
    input wire clk,
    input wire clk_free,  // ungated, for the ready flop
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
    output reg          s_axis_tready,
    input  wire [127:0] s_axis_tdata,
    input  wire         s_axis_tlast,

    // BEATS TO THE ACCUMULATOR
    output wire         grad_valid,
    input  wire         grad_ready,
    output wire [127:0] grad_data,
    output wire         grad_last,
    output wire [ 15:0] grad_bag,

    // REPORT
    output reg         stream_err,      // a malformed packet, pulse
    output reg  [15:0] stream_err_bag,
    output wire        in_busy,         // holds or still owes beats of the job
    output wire        in_done          // every packet of the job has been taken
);

  localparam integer BEAT_W = 6;
  localparam integer DATA_W = 128;
  localparam integer SLICE_W = DATA_W + 17;  // last, bag, data

  // JOB STATE
  // Dim and B are kept for the whole job, because the descriptor words change
  // with the next job while the slice may still drain.
  reg active;
  reg [7:0] dim;
  reg [15:0] bags;
  reg [15:0] in_bag;  // bag of the packet being received
  reg [BEAT_W-1:0] in_beat;
  reg failed;

  wire [BEAT_W-1:0] beats = dim[BEAT_W+1:2] + {{(BEAT_W - 1) {1'b0}}, |dim[1:0]};
  wire in_last_beat = (in_beat == beats - 1'b1);

  // INTAKE
  // Gradients are taken only for bags still owed and only while the slice
  // has room. The accumulator holds the only bag buffer. TREADY is a flop, so
  // a beat offered in the cycle in which the job stops can still be taken at
  // the port. It is dropped, and counts neither as a beat nor as an error.
  reg intake;  // a beat offered now belongs to the job
  wire owed = active && !failed && !job_stop && (in_bag != bags);

  wire take = s_axis_tvalid && intake && !job_stop;
  wire early_last = s_axis_tlast && !in_last_beat;
  wire missing_last = !s_axis_tlast && in_last_beat;
  wire malformed = take && (early_last || missing_last);
  wire bag_in = take && s_axis_tlast && in_last_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active         <= 1'b0;
      dim            <= 8'd0;
      bags           <= 16'd0;
      in_bag         <= 16'd0;
      in_beat        <= {BEAT_W{1'b0}};
      failed         <= 1'b0;
      stream_err     <= 1'b0;
      stream_err_bag <= 16'd0;
    end else if (job_go) begin
      active     <= 1'b1;
      dim        <= cfg_dim;
      bags       <= cfg_bags;
      in_bag     <= cfg_start;
      in_beat    <= {BEAT_W{1'b0}};
      failed     <= 1'b0;
      stream_err <= 1'b0;
    end else begin
      stream_err <= malformed;
      if (malformed) begin
        failed         <= 1'b1;
        stream_err_bag <= in_bag;
      end
      if (take) in_beat <= in_last_beat ? {BEAT_W{1'b0}} : in_beat + 1'b1;
      if (bag_in) in_bag <= in_bag + 16'd1;
      if (job_stop) active <= 1'b0;
    end
  end

  // REGISTER SLICE
  // A malformed beat is passed on without its last flag, so its bag never
  // closes in the accumulator and none of its gradient is applied. TLAST
  // then reaches only the slice data, not its load enables.
  wire slice_valid = take;
  wire slice_ready;
  wire slice_last = s_axis_tlast && in_last_beat;
  wire [SLICE_W-1:0] slice_out;

  ldm_skid_buffer #(
      .WIDTH(SLICE_W)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_valid),
      .in_ready (slice_ready),
      .in_data  ({slice_last, in_bag, s_axis_tdata}),
      .out_valid(grad_valid),
      .out_ready(grad_ready),
      .out_data (slice_out)
  );

  assign grad_data = slice_out[DATA_W-1:0];
  assign grad_bag  = slice_out[DATA_W+:16];
  assign grad_last = slice_out[SLICE_W-1];

  // READY
  // The intake of the next cycle comes from the next job state and the
  // slice's next room, which is its own ready flop's input. The last owed beat,
  // a malformed beat and a stop close it in the cycle after.
  wire [15:0] bag_after = in_bag + 16'd1;
  wire still_owed = bag_in ? (bag_after != bags) : (in_bag != bags);
  wire owed_next = job_go ? (cfg_start != cfg_bags) :
      active && !failed && !malformed && !job_stop && still_owed;
  wire slice_room_next = grad_ready || !grad_valid || (slice_ready && !slice_valid);
  wire intake_next = owed_next && slice_room_next && !flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake <= 1'b0;
    end else begin
      intake <= intake_next;
    end
  end

  // TREADY runs on the ungated clock, because the flush must raise and lower
  // it while the accumulator's clock is stopped. Whenever that clock is
  // stopped the adapter owes nothing and intake_next is low, so the two flops
  // agree.
  always @(posedge clk_free or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
    end else begin
      s_axis_tready <= intake_next || flush;
    end
  end

  // Dropping beats under the flush needs no accumulator clock, so it does not count as busy.
  assign in_busy = owed || grad_valid;
  assign in_done = (in_bag == bags);

endmodule
