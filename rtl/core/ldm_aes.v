// AES-128 encryption pipeline with a tag per block, stalled as a whole behind its output.
module ldm_aes #(
    parameter integer BLOCK_CYCLES = 2,
    parameter integer TAG_W        = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire         key_load,
    input  wire [127:0] key,
    output wire         key_ready,

    input  wire             in_valid,
    output wire             in_ready,
    input  wire [    127:0] in_block,
    input  wire [TAG_W-1:0] in_tag,

    output wire             out_valid,
    input  wire             out_ready,
    output wire [    127:0] out_block,
    output wire [TAG_W-1:0] out_tag,

    input  wire flush,
    output wire busy
);

  localparam integer BLOCK_W = 128;
  localparam integer ROUNDS = 10;
  localparam integer STAGES = ROUNDS / BLOCK_CYCLES;
  localparam integer PHASE_W = (BLOCK_CYCLES > 1) ? $clog2(BLOCK_CYCLES) : 1;
  localparam integer PHASES_BEFORE_LAST = BLOCK_CYCLES - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASES_BEFORE_LAST[PHASE_W-1:0];

  // KEY EXPANSION
  wire [(ROUNDS+1)*BLOCK_W-1:0] round_keys;
  wire key_busy;

  ldm_aes_key u_key (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_load  (key_load),
      .key       (key),
      .key_ready (key_ready),
      .key_busy  (key_busy),
      .round_keys(round_keys)
  );

  // PHASE AND STALL
  // Every stage applies its first round in phase 0, taking the block of the
  // stage before it, and its further rounds to its own block in the later
  // phases. The whole pipeline holds while the output is held.
  reg [PHASE_W-1:0] phase;
  reg [STAGES-1:0] stage_valid;
  reg [STAGES*BLOCK_W-1:0] stage_data;
  reg [STAGES*TAG_W-1:0] stage_tag;

  wire phase_load = (phase == {PHASE_W{1'b0}});
  wire last_valid = stage_valid[STAGES-1];

  assign out_valid = last_valid && phase_load;
  assign out_block = stage_data[(STAGES-1)*BLOCK_W+:BLOCK_W];
  assign out_tag   = stage_tag[(STAGES-1)*TAG_W+:TAG_W];

  wire advance = !out_valid || out_ready;

  // No block enters with a key load or a flush in the same cycle, so every
  // accepted block is encrypted under complete round keys and survives until
  // the next flush.
  assign in_ready = key_ready && !key_load && !flush && phase_load && advance;

  wire accept = in_valid && in_ready;

  assign busy = key_busy || (|stage_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= {PHASE_W{1'b0}};
    end else if (flush) begin
      phase <= {PHASE_W{1'b0}};
    end else if (advance) begin
      phase <= (phase == PHASE_LAST) ? {PHASE_W{1'b0}} : phase + 1'b1;
    end
  end

  // INPUT WHITENING
  wire [BLOCK_W-1:0] whitened = in_block ^ round_keys[0+:BLOCK_W];

  // ROUND STAGES
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire [BLOCK_W-1:0] upstream_data;
      wire [  TAG_W-1:0] upstream_tag;
      wire               upstream_valid;

      if (stage == 0) begin : g_first
        assign upstream_data  = whitened;
        assign upstream_tag   = in_tag;
        assign upstream_valid = accept;
      end else begin : g_next
        assign upstream_data  = stage_data[(stage-1)*BLOCK_W+:BLOCK_W];
        assign upstream_tag   = stage_tag[(stage-1)*TAG_W+:TAG_W];
        assign upstream_valid = stage_valid[stage-1];
      end

      wire [BLOCK_W-1:0] own_data = stage_data[stage*BLOCK_W+:BLOCK_W];
      wire [BLOCK_W-1:0] round_in = phase_load ? upstream_data : own_data;

      // Round stage * BLOCK_CYCLES + phase + 1 of the block
      wire [BLOCK_W-1:0] round_key;
      if (BLOCK_CYCLES == 1) begin : g_fixed_key
        assign round_key = round_keys[(stage+1)*BLOCK_W+:BLOCK_W];
      end else begin : g_phase_key
        assign round_key = round_keys[(stage*BLOCK_CYCLES+phase+1)*BLOCK_W+:BLOCK_W];
      end

      wire last_round = (stage == STAGES - 1) && (phase == PHASE_LAST);
      wire [BLOCK_W-1:0] round_out;

      ldm_aes_round u_round (
          .state_in  (round_in),
          .round_key (round_key),
          .last_round(last_round),
          .state_out (round_out)
      );

      // Control
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid[stage] <= 1'b0;
        end else if (flush) begin
          stage_valid[stage] <= 1'b0;
        end else if (advance && phase_load) begin
          stage_valid[stage] <= upstream_valid;
        end
      end

      // Datapath
      // The block is written only when one is there, so an empty stage keeps
      // its bits still.
      wire load_block = advance && phase_load && upstream_valid;
      wire step_block = advance && !phase_load && stage_valid[stage];

      always @(posedge clk) begin
        if (load_block || step_block) begin
          stage_data[stage*BLOCK_W+:BLOCK_W] <= round_out;
        end
        if (load_block) begin
          stage_tag[stage*TAG_W+:TAG_W] <= upstream_tag;
        end
      end
    end
  endgenerate

endmodule
