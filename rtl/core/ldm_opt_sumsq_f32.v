// LB Adagrad sum of squares in twelve interleaved binary32 partials, taken while a row streams in.
module ldm_opt_sumsq_f32 #(
    parameter integer LANES = 4,
    parameter integer ENT_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire                in_valid,
    input wire                in_first,
    input wire                in_last,
    input wire [   ENT_W-1:0] in_ent,
    input wire [   LANES-1:0] in_mask,   // lanes holding an element of the row
    input wire [LANES*32-1:0] in_grad,

    // The sum field is shared with LQ. Its binary32 value sits in the low word.
    output wire             out_valid,  // the row's sum is complete
    output wire [ENT_W-1:0] out_ent,
    output wire [     37:0] out_sumsq
);

  `include "ldm_fp32.vh"

  // The three partials of a lane match the adder depth, so a beat always
  // finds its partial at the adder output or in a register.
  localparam integer MUL_LAT = LDM_FP32_MUL_LAT;
  localparam integer ADD_LAT = LDM_FP32_ADD_LAT;
  localparam integer PHASES = 3;
  localparam integer PARTIALS = LANES * PHASES;
  localparam integer BEAT_TAG_W = 2 + 1 + 1 + ENT_W;  // phase, fresh, last, entry
  localparam integer RED_STEPS = 4 * ADD_LAT;  // reduction, snapshot to sum
  localparam [1:0] PHASE_LAST = 2'd2;

  genvar lane;
  integer n;
  integer p;

  // STAGE 0, PHASE AND MASK
  // Beat t of a row feeds phase t mod 3, and the first three beats of a row
  // start their partials from +0.
  reg beat_valid;
  reg [1:0] beat_phase;
  reg beat_fresh;
  reg beat_last;
  reg [ENT_W-1:0] beat_ent;
  reg [LANES*32-1:0] beat_grad;

  wire [1:0] phase_next = (in_first || (beat_phase == PHASE_LAST)) ? 2'd0 : beat_phase + 2'd1;
  wire fresh_next = in_first || (beat_fresh && (beat_phase != PHASE_LAST));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_phase <= 2'd0;
      beat_fresh <= 1'b0;
    end else begin
      beat_valid <= in_valid;
      if (in_valid) begin
        beat_phase <= phase_next;
        beat_fresh <= fresh_next;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      beat_last <= in_last;
      beat_ent  <= in_ent;
    end
  end

  // A masked lane squares +0, and adding +0 leaves a partial unchanged
  // because a partial is never -0.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
      always @(posedge clk) begin
        if (in_valid) beat_grad[lane*32+:32] <= in_mask[lane] ? in_grad[lane*32+:32] : 32'd0;
      end
    end
  endgenerate

  // SQUARES
  wire [     LANES-1:0] square_valid;
  wire [  LANES*32-1:0] square;
  reg  [   MUL_LAT-2:0] square_pipe_valid;
  reg  [BEAT_TAG_W-1:0] square_tag        [0:MUL_LAT-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_square
      ldm_fp32_mul u_square (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (beat_valid),
          .in_a      (beat_grad[lane*32+:32]),
          .in_b      (beat_grad[lane*32+:32]),
          .out_valid (square_valid[lane]),
          .out_result(square[lane*32+:32])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) square_pipe_valid <= {(MUL_LAT - 1) {1'b0}};
    else square_pipe_valid <= {square_pipe_valid[MUL_LAT-3:0], beat_valid};
  end

  always @(posedge clk) begin
    if (beat_valid) square_tag[0] <= {beat_phase, beat_fresh, beat_last, beat_ent};
    for (n = 1; n < MUL_LAT; n = n + 1) begin
      if (square_pipe_valid[n-1]) square_tag[n] <= square_tag[n-1];
    end
  end

  wire acc_valid = square_valid[0];
  wire [1:0] acc_phase = square_tag[MUL_LAT-1][BEAT_TAG_W-1-:2];
  wire acc_fresh = square_tag[MUL_LAT-1][ENT_W+1];
  wire unused_square_valid = &{1'b0, square_valid[LANES-1:1]};

  // PARTIAL SUMS
  wire [LANES-1:0] sum_valid;
  wire [LANES*32-1:0] sum;
  reg [ADD_LAT-2:0] sum_pipe_valid;
  reg [BEAT_TAG_W-1:0] sum_tag[0:ADD_LAT-1];
  reg [31:0] partial[0:PARTIALS-1];  // partial j = lane + 4 * phase

  wire sum_out_valid = sum_valid[0];
  wire [1:0] sum_phase = sum_tag[ADD_LAT-1][BEAT_TAG_W-1-:2];
  wire sum_fresh = sum_tag[ADD_LAT-1][ENT_W+1];
  wire sum_last = sum_tag[ADD_LAT-1][ENT_W];
  wire [ENT_W-1:0] sum_ent = sum_tag[ADD_LAT-1][ENT_W-1:0];
  wire bypass = sum_out_valid && (sum_phase == acc_phase);
  wire unused_sum_valid = &{1'b0, sum_valid[LANES-1:1]};

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_partial
      reg [31:0] held;

      // The phase counts 0 to 2, so phase 3 never occurs and reads phase 0.
      always @(*) begin
        case (acc_phase)
          2'd1:    held = partial[lane+LANES];
          2'd2:    held = partial[lane+2*LANES];
          default: held = partial[lane];
        endcase
      end

      wire [31:0] running = acc_fresh ? 32'd0 : (bypass ? sum[lane*32+:32] : held);

      ldm_fp32_add u_partial (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (acc_valid),
          .in_a      (running),
          .in_b      (square[lane*32+:32]),
          .in_sub    (1'b0),
          .out_valid (sum_valid[lane]),
          .out_result(sum[lane*32+:32])
      );

    end
  endgenerate

  always @(posedge clk) begin
    if (sum_out_valid) begin
      for (n = 0; n < LANES; n = n + 1) begin
        case (sum_phase)
          2'd1:    partial[n+LANES] <= sum[n*32+:32];
          2'd2:    partial[n+2*LANES] <= sum[n*32+:32];
          default: partial[n] <= sum[n*32+:32];
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_pipe_valid <= {(ADD_LAT - 1) {1'b0}};
    else sum_pipe_valid <= {sum_pipe_valid[ADD_LAT-3:0], acc_valid};
  end

  always @(posedge clk) begin
    if (acc_valid) sum_tag[0] <= square_tag[MUL_LAT-1];
    for (n = 1; n < ADD_LAT; n = n + 1) begin
      if (sum_pipe_valid[n-1]) sum_tag[n] <= sum_tag[n-1];
    end
  end

  // ROW SNAPSHOT
  // When the row's last sum leaves the adder, the other phases are final in
  // their registers. A phase that the row never reached is +0.
  reg snap_valid;
  reg [31:0] snap[0:PARTIALS-1];
  reg [ENT_W-1:0] snap_ent;
  reg [PHASES-1:0] touched;

  always @* begin
    for (p = 0; p < PHASES; p = p + 1) begin
      touched[p] = !sum_fresh || (p[1:0] <= sum_phase);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_valid <= 1'b0;
    else snap_valid <= sum_out_valid && sum_last;
  end

  always @(posedge clk) begin
    if (sum_out_valid && sum_last) begin
      snap_ent <= sum_ent;
      for (p = 0; p < PHASES; p = p + 1) begin
        for (n = 0; n < LANES; n = n + 1) begin
          if (p[1:0] == sum_phase) snap[n+LANES*p] <= sum[n*32+:32];
          else if (touched[p]) snap[n+LANES*p] <= partial[n+LANES*p];
          else snap[n+LANES*p] <= 32'd0;
        end
      end
    end
  end

  // REDUCTION SCHEDULE
  // Rows are at least two beats long, so snapshots are two cycles apart or
  // more and every adder below is used in at most two of those cycles.
  reg [RED_STEPS-1:0] red;
  reg [ENT_W-1:0] red_ent[0:RED_STEPS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) red <= {RED_STEPS{1'b0}};
    else red <= {red[RED_STEPS-2:0], snap_valid};
  end

  always @(posedge clk) begin
    if (snap_valid) red_ent[0] <= snap_ent;
    for (n = 1; n <= RED_STEPS; n = n + 1) begin
      if (red[n-1]) red_ent[n] <= red_ent[n-1];
    end
  end

  // PAIRS
  // (P0+P1), (P2+P3), (P4+P5) in the first cycle, the other three in the next.
  wire [ 2:0] pair_valid;
  wire [95:0] pair;

  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_pair
      ldm_fp32_add u_pair (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (snap_valid || red[0]),
          .in_a      (red[0] ? snap[2*lane+6] : snap[2*lane]),
          .in_b      (red[0] ? snap[2*lane+7] : snap[2*lane+1]),
          .in_sub    (1'b0),
          .out_valid (pair_valid[lane]),
          .out_result(pair[lane*32+:32])
      );
    end
  endgenerate

  wire unused_pair_valid = &{1'b0, pair_valid};

  // GROUPS
  // X = (P0+P1)+(P2+P3) and then Y = (P4+P5)+(P6+P7) on one adder, and
  // Z = (P8+P9)+(P10+P11) on the other.
  localparam integer PAIR_A = ADD_LAT - 1;  // red index of the first pair results
  localparam integer PAIR_B = ADD_LAT;

  reg  [31:0] pair_held;
  wire        group_x_valid;
  wire [31:0] group_x;
  wire        group_z_valid;
  wire [31:0] group_z;

  always @(posedge clk) begin
    if (red[PAIR_A]) pair_held <= pair[64+:32];
  end

  ldm_fp32_add u_group_xy (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (red[PAIR_A] || red[PAIR_B]),
      .in_a      (red[PAIR_B] ? pair_held : pair[0+:32]),
      .in_b      (red[PAIR_B] ? pair[0+:32] : pair[32+:32]),
      .in_sub    (1'b0),
      .out_valid (group_x_valid),
      .out_result(group_x)
  );

  ldm_fp32_add u_group_z (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (red[PAIR_B]),
      .in_a      (pair[32+:32]),
      .in_b      (pair[64+:32]),
      .in_sub    (1'b0),
      .out_valid (group_z_valid),
      .out_result(group_z)
  );

  wire unused_group_valid = &{1'b0, group_x_valid, group_z_valid};

  // X + Y
  localparam integer GROUP_X = PAIR_A + ADD_LAT;
  localparam integer GROUP_Y = PAIR_B + ADD_LAT;

  reg  [31:0] group_held;
  wire        half_valid;
  wire [31:0] half;

  always @(posedge clk) begin
    if (red[GROUP_X]) group_held <= group_x;
  end

  ldm_fp32_add u_half (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (red[GROUP_Y]),
      .in_a      (group_held),
      .in_b      (group_x),
      .in_sub    (1'b0),
      .out_valid (half_valid),
      .out_result(half)
  );

  wire unused_half_valid = &{1'b0, half_valid};

  // Z WAITS FOR X + Y
  reg [31:0] z_delay[0:ADD_LAT-1];

  always @(posedge clk) begin
    if (red[GROUP_Y]) z_delay[0] <= group_z;
    for (n = 1; n < ADD_LAT; n = n + 1) begin
      if (red[GROUP_Y+n]) z_delay[n] <= z_delay[n-1];
    end
  end

  // (X + Y) + Z
  localparam integer HALF = GROUP_Y + ADD_LAT;

  wire [31:0] total;

  ldm_fp32_add u_total (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (red[HALF]),
      .in_a      (half),
      .in_b      (z_delay[ADD_LAT-1]),
      .in_sub    (1'b0),
      .out_valid (out_valid),
      .out_result(total)
  );

  assign out_ent   = red_ent[RED_STEPS];
  assign out_sumsq = {6'd0, total};

endmodule
