// Pooled-vector read-out for bfloat16 rows: mean scaling and stream beats of four elements.
module ldm_pool_vec #(
    parameter integer LANES  = 4,
    parameter integer ADDR_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire go,

    // JOB
    input wire [7:0] cfg_dim,
    input wire       cfg_mean,
    input wire       drain,     // the job has failed or is aborted
    input wire       flush,     // the job ends, drop every beat not yet on the port

    // FINISHED BAGS
    input  wire        rec_valid,
    input  wire [15:0] rec_bag,
    input  wire [ 5:0] rec_count,
    input  wire        rec_buf,
    input  wire        rec_empty,
    output wire        rec_pop,
    output reg  [ 1:0] buf_free,

    // LANE READ-OUT
    output wire [   LANES-1:0] rd_en,
    output wire                rd_buf,
    output wire [  ADDR_W-1:0] rd_addr,
    input  wire [LANES*32-1:0] rd_data,

    // STREAM BEATS
    output wire                vec_valid,
    input  wire                vec_ready,
    output wire [LANES*32-1:0] vec_data,
    output wire                vec_last,
    output wire [        15:0] vec_bag,
    input  wire                vec_busy,   // the port holds beats

    // COMPLETION
    output wire bag_sent,  // the last beat of a packet went to the port
    output wire out_idle
);

  `include "ldm_fp32.vh"

  localparam integer BEAT_W = ADDR_W + 1;
  localparam integer DAT_DEPTH = 8;
  localparam integer DAT_W = LANES * 32 + 17;  // last, bag, data
  localparam integer SCALE_STAGE = 2;  // stage that feeds the multipliers
  localparam integer PIPE = SCALE_STAGE + LDM_FP32_MUL_LAT + 1;  // read to queue push
  localparam integer CTL_W = LANES + 2;  // element mask, last beat, scale

  // STATES
  localparam S_IDLE = 1'b0;
  localparam S_RUN = 1'b1;

  reg               state;
  reg  [      15:0] cur_bag;
  reg               cur_buf;
  reg               cur_empty;
  reg               cur_scale;
  reg  [      31:0] cur_recip;
  reg  [BEAT_W-1:0] rd_beat;

  wire [BEAT_W-1:0] beats = cfg_dim[BEAT_W+1:2] + {{(BEAT_W - 1) {1'b0}}, |cfg_dim[1:0]};

  // MEAN RECIPROCAL
  // RB[n] is 1 / n rounded to nearest even in binary32.
  reg  [      31:0] recip;

  always @(*) begin
    case (rec_count)
      6'd1: recip = 32'h3F80_0000;
      6'd2: recip = 32'h3F00_0000;
      6'd3: recip = 32'h3EAA_AAAB;
      6'd4: recip = 32'h3E80_0000;
      6'd5: recip = 32'h3E4C_CCCD;
      6'd6: recip = 32'h3E2A_AAAB;
      6'd7: recip = 32'h3E12_4925;
      6'd8: recip = 32'h3E00_0000;
      6'd9: recip = 32'h3DE3_8E39;
      6'd10: recip = 32'h3DCC_CCCD;
      6'd11: recip = 32'h3DBA_2E8C;
      6'd12: recip = 32'h3DAA_AAAB;
      6'd13: recip = 32'h3D9D_89D9;
      6'd14: recip = 32'h3D92_4925;
      6'd15: recip = 32'h3D88_8889;
      6'd16: recip = 32'h3D80_0000;
      6'd17: recip = 32'h3D70_F0F1;
      6'd18: recip = 32'h3D63_8E39;
      6'd19: recip = 32'h3D57_9436;
      6'd20: recip = 32'h3D4C_CCCD;
      6'd21: recip = 32'h3D43_0C31;
      6'd22: recip = 32'h3D3A_2E8C;
      6'd23: recip = 32'h3D32_1643;
      6'd24: recip = 32'h3D2A_AAAB;
      6'd25: recip = 32'h3D23_D70A;
      6'd26: recip = 32'h3D1D_89D9;
      6'd27: recip = 32'h3D17_B426;
      6'd28: recip = 32'h3D12_4925;
      6'd29: recip = 32'h3D0D_3DCB;
      6'd30: recip = 32'h3D08_8889;
      6'd31: recip = 32'h3D04_2108;
      6'd32: recip = 32'h3D00_0000;
      default: recip = 32'd0;
    endcase
  end

  // DATA QUEUE
  wire [DAT_W-1:0] dat_head;
  wire dat_empty;
  wire [$clog2(DAT_DEPTH):0] dat_count;

  // Queue fill flag read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire dat_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ PIPELINE
  reg [PIPE-1:0] p_valid;
  reg [CTL_W-1:0] ctl[0:PIPE-1];
  reg [15:0] bag_p[0:PIPE-1];
  reg [31:0] recip_p[0:SCALE_STAGE];  // the next bag may be taken before this one is scaled
  wire [4:0] in_flight;
  wire dat_space = ({1'b0, dat_count} + in_flight) < DAT_DEPTH[4:0];

  // FLOW
  // A failed or aborted job sends on until the port first refuses a beat.
  // From then on it reads nothing, and its finished bags only give their
  // buffers back, so the job ends without waiting for the receiver.
  reg dropping;
  wire read_go = (state == S_RUN) && !dropping && (rd_beat < beats) && dat_space;
  wire bag_read = read_go && (rd_beat == beats - 1'b1);
  wire take = (state == S_IDLE) && rec_valid && !dropping;
  wire drop_rec = (state == S_IDLE) && rec_valid && dropping;
  wire drop_run = (state == S_RUN) && dropping;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dropping <= 1'b0;
    else if (go) dropping <= 1'b0;
    else if (drain && vec_valid && !vec_ready) dropping <= 1'b1;
  end

  assign rec_pop = (state == S_IDLE) && rec_valid;

  // BAG SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      cur_bag   <= 16'd0;
      cur_buf   <= 1'b0;
      cur_empty <= 1'b0;
      cur_scale <= 1'b0;
      cur_recip <= 32'd0;
      rd_beat   <= {BEAT_W{1'b0}};
      buf_free  <= 2'b00;
    end else if (go) begin
      state    <= S_IDLE;
      buf_free <= 2'b00;
    end else begin
      buf_free <= 2'b00;
      if (bag_read || drop_run) buf_free[cur_buf] <= 1'b1;
      if (drop_rec) buf_free[rec_buf] <= 1'b1;
      if (take) begin
        cur_bag   <= rec_bag;
        cur_buf   <= rec_buf;
        cur_empty <= rec_empty;
        cur_scale <= cfg_mean && !rec_empty;
        rd_beat   <= {BEAT_W{1'b0}};
        state     <= S_RUN;
      end
      if (take && cfg_mean) cur_recip <= recip;
      if (read_go) rd_beat <= rd_beat + 1'b1;
      if (bag_read || drop_run) state <= S_IDLE;
    end
  end

  // LANE READS
  wire [LANES-1:0] live;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rd
      localparam [8:0] LANE_INDEX = lane;
      wire [8:0] element = {1'b0, rd_beat, 2'b00} + LANE_INDEX;
      assign live[lane]  = element < {1'b0, cfg_dim};
      assign rd_en[lane] = read_go && !cur_empty && live[lane];
    end
  endgenerate

  assign rd_buf  = cur_buf;
  assign rd_addr = rd_beat[ADDR_W-1:0];

  // STAGE CONTROL
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid <= {PIPE{1'b0}};
    else if (go || flush) p_valid <= {PIPE{1'b0}};
    else p_valid <= {p_valid[PIPE-2:0], read_go};
  end

  always @(posedge clk) begin
    if (read_go) begin
      ctl[0]   <= {cur_scale, bag_read, live & {LANES{!cur_empty}}};
      bag_p[0] <= cur_bag;
    end
    if (read_go && cur_scale) recip_p[0] <= cur_recip;
    for (stage = 1; stage <= SCALE_STAGE; stage = stage + 1) begin
      if (p_valid[stage-1] && ctl[stage-1][LANES+1]) recip_p[stage] <= recip_p[stage-1];
    end
    for (stage = 1; stage < PIPE; stage = stage + 1) begin
      if (p_valid[stage-1]) begin
        ctl[stage]   <= ctl[stage-1];
        bag_p[stage] <= bag_p[stage-1];
      end
    end
  end

  reg [4:0] flight_count;

  always @(*) begin
    flight_count = 5'd0;
    for (stage = 0; stage < PIPE; stage = stage + 1) begin
      flight_count = flight_count + {4'd0, p_valid[stage]};
    end
  end

  assign in_flight = flight_count;

  // ELEMENTS
  // Lane data arrives two cycles after the read and is held in a flop, so the
  // multiplier and the delay line both start from a register. Sums skip the
  // multiplier and take a delay line of the same length.
  wire [LANES-1:0] live_read = ctl[1][LANES-1:0];
  wire [CTL_W-1:0] ctl_scale = ctl[SCALE_STAGE];
  wire [CTL_W-1:0] ctl_out = ctl[PIPE-1];
  wire [LANES*32-1:0] value;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_elem
      reg  [31:0] acc_s2;
      reg  [31:0] acc_delay     [SCALE_STAGE+1:PIPE-1];
      wire        product_valid;
      wire [31:0] product;

      always @(posedge clk) begin
        if (p_valid[1] && live_read[lane]) acc_s2 <= rd_data[lane*32+:32];
        if (p_valid[SCALE_STAGE] && !ctl_scale[LANES+1]) acc_delay[SCALE_STAGE+1] <= acc_s2;
        for (stage = SCALE_STAGE + 2; stage < PIPE; stage = stage + 1) begin
          if (p_valid[stage-1] && !ctl[stage-1][LANES+1]) acc_delay[stage] <= acc_delay[stage-1];
        end
      end

      ldm_fp32_mul u_mean (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (p_valid[SCALE_STAGE] && ctl_scale[LANES+1] && ctl_scale[lane]),
          .in_a      (acc_s2),
          .in_b      (recip_p[SCALE_STAGE]),
          .out_valid (product_valid),
          .out_result(product)
      );

      wire [31:0] kept = product_valid ? product : acc_delay[PIPE-1];

      assign value[lane*32+:32] = ctl_out[lane] ? kept : 32'd0;
    end
  endgenerate

  ldm_idx_fifo #(
      .WIDTH(DAT_W),
      .DEPTH(DAT_DEPTH)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go || flush),
      .push_count(p_valid[PIPE-1]),
      .push_data ({ctl_out[LANES], bag_p[PIPE-1], value}),
      .pop       (vec_valid && vec_ready),
      .head      (dat_head),
      .count     (dat_count),
      .empty     (dat_empty),
      .full      (dat_full)
  );

  assign vec_valid = !dat_empty;
  assign vec_data = dat_head[LANES*32-1:0];
  assign vec_bag = dat_head[LANES*32+:16];
  assign vec_last = dat_head[DAT_W-1];
  assign bag_sent = vec_valid && vec_ready && vec_last;

  // A successful job waits until the receiver has every beat. A failed one
  // does not wait for what the port holds.
  assign out_idle  = (state == S_IDLE) && (p_valid == {PIPE{1'b0}}) &&
      (dropping || (dat_empty && (drain || !vec_busy)));

endmodule
