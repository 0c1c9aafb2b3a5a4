// LB per-row parameters: mean square, new Adagrad state and the binary32 step multiplier.
module ldm_opt_param_f32 #(
    parameter integer ENT_W = 3
) (
    input wire clk,
    input wire rst_n,

    // TABLE PARAMETERS
    input wire        cfg_adagrad,
    input wire [ 7:0] cfg_dim,
    input wire [31:0] cfg_eps,
    input wire [31:0] cfg_lr,

    // ROW IN
    // The sum field is shared with LQ. Its binary32 value sits in the low word.
    input wire             in_valid,
    input wire [ENT_W-1:0] in_ent,
    input wire [     37:0] in_sumsq,
    input wire [     31:0] in_state,

    // ROW OUT
    output reg             out_valid,
    output reg [ENT_W-1:0] out_ent,
    output reg [     31:0] out_mult,   // a for Adagrad, LR for SGD
    output reg [      6:0] out_shift,  // no shift in LB
    output reg [     31:0] out_state   // s'
);

  `include "ldm_fp32.vh"

  localparam integer MUL_LAT = LDM_FP32_MUL_LAT;
  localparam integer ADD_LAT = LDM_FP32_ADD_LAT;
  localparam integer MEAN_TAG_W = ENT_W + 32;

  integer n;

  // RB LOOKUP
  // Registered, so the table stays out of the multiplier's first stage.
  wire [31:0] rb_lookup;
  reg [31:0] cfg_rb;

  ldm_rb_table u_rb (
      .count(cfg_dim),
      .rb   (rb_lookup)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_rb <= 32'd0;
    else cfg_rb <= rb_lookup;
  end

  // INPUT REGISTER
  reg              in1_valid;
  reg  [ENT_W-1:0] in1_ent;
  reg  [     31:0] in1_sumsq;
  reg  [     31:0] in1_state;

  wire             unused_sumsq = &{1'b0, in_sumsq[37:32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in1_valid <= 1'b0;
    else in1_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) begin
      in1_ent   <= in_ent;
      in1_sumsq <= in_sumsq[31:0];
      in1_state <= in_state;
    end
  end

  // MEAN OF THE SQUARES
  wire                  mean_valid;
  wire [          31:0] mean;
  reg  [   MUL_LAT-2:0] mean_pipe_valid;
  reg  [MEAN_TAG_W-1:0] mean_tag        [0:MUL_LAT-1];

  ldm_fp32_mul u_mean (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in1_valid),
      .in_a      (in1_sumsq),
      .in_b      (cfg_rb),
      .out_valid (mean_valid),
      .out_result(mean)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mean_pipe_valid <= {(MUL_LAT - 1) {1'b0}};
    else mean_pipe_valid <= {mean_pipe_valid[MUL_LAT-3:0], in1_valid};
  end

  always @(posedge clk) begin
    if (in1_valid) mean_tag[0] <= {in1_ent, in1_state};
    for (n = 1; n < MUL_LAT; n = n + 1) begin
      if (mean_pipe_valid[n-1]) mean_tag[n] <= mean_tag[n-1];
    end
  end

  // NEW STATE
  wire               state_valid;
  wire [       31:0] state_new;
  reg  [ADD_LAT-2:0] state_pipe_valid;
  reg  [  ENT_W-1:0] state_ent        [0:ADD_LAT-1];

  ldm_fp32_add u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mean_valid),
      .in_a      (mean_tag[MUL_LAT-1][31:0]),
      .in_b      (mean),
      .in_sub    (1'b0),
      .out_valid (state_valid),
      .out_result(state_new)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_pipe_valid <= {(ADD_LAT - 1) {1'b0}};
    else state_pipe_valid <= {state_pipe_valid[ADD_LAT-3:0], mean_valid};
  end

  always @(posedge clk) begin
    if (mean_valid) state_ent[0] <= mean_tag[MUL_LAT-1][MEAN_TAG_W-1-:ENT_W];
    for (n = 1; n < ADD_LAT; n = n + 1) begin
      if (state_pipe_valid[n-1]) state_ent[n] <= state_ent[n-1];
    end
  end

  // STATE PLUS EPSILON
  wire                  v_valid;
  wire [          31:0] v;
  reg  [   ADD_LAT-2:0] v_pipe_valid;
  reg  [MEAN_TAG_W-1:0] v_tag        [0:ADD_LAT-1];

  ldm_fp32_add u_v (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (state_valid),
      .in_a      (state_new),
      .in_b      (cfg_eps),
      .in_sub    (1'b0),
      .out_valid (v_valid),
      .out_result(v)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_pipe_valid <= {(ADD_LAT - 1) {1'b0}};
    else v_pipe_valid <= {v_pipe_valid[ADD_LAT-3:0], state_valid};
  end

  always @(posedge clk) begin
    if (state_valid) v_tag[0] <= {state_ent[ADD_LAT-1], state_new};
    for (n = 1; n < ADD_LAT; n = n + 1) begin
      if (v_pipe_valid[n-1]) v_tag[n] <= v_tag[n-1];
    end
  end

  // INVERSE SQUARE ROOT
  wire                  root_valid;
  wire [          31:0] root;
  wire [MEAN_TAG_W-1:0] root_tag;

  ldm_opt_rsqrt_f32 #(
      .TAG_W(MEAN_TAG_W)
  ) u_root (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (v_valid),
      .in_v     (v),
      .in_tag   (v_tag[ADD_LAT-1]),
      .out_valid(root_valid),
      .out_r    (root),
      .out_tag  (root_tag)
  );

  // LEARNING RATE TIMES THE ROOT
  wire                  rate_valid;
  wire [          31:0] rate;
  reg  [   MUL_LAT-2:0] rate_pipe_valid;
  reg  [MEAN_TAG_W-1:0] rate_tag        [0:MUL_LAT-1];

  ldm_fp32_mul u_rate (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (root_valid),
      .in_a      (cfg_lr),
      .in_b      (root),
      .out_valid (rate_valid),
      .out_result(rate)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_pipe_valid <= {(MUL_LAT - 1) {1'b0}};
    else rate_pipe_valid <= {rate_pipe_valid[MUL_LAT-3:0], root_valid};
  end

  always @(posedge clk) begin
    if (root_valid) rate_tag[0] <= root_tag;
    for (n = 1; n < MUL_LAT; n = n + 1) begin
      if (rate_pipe_valid[n-1]) rate_tag[n] <= rate_tag[n-1];
    end
  end

  // OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= rate_valid;
  end

  always @(posedge clk) begin
    if (rate_valid) begin
      out_ent   <= rate_tag[MUL_LAT-1][MEAN_TAG_W-1-:ENT_W];
      out_state <= rate_tag[MUL_LAT-1][31:0];
      out_mult  <= cfg_adagrad ? rate : cfg_lr;
      out_shift <= 7'd0;
    end
  end

endmodule
