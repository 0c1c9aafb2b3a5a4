// Cover points of the deduplicator: hits, full sets, evictions and victims in write-back.
module ldm_idx_dedup_cov (
    input wire clk,
    input wire rst_n,

    input wire        run_hit,
    input wire        run_alloc,
    input wire        run_evict,
    input wire        fill_alloc,
    input wire [ 1:0] a_state,
    input wire [ 5:0] a_set,
    input wire [15:0] a_victim,
    input wire [62:0] a_tok,
    input wire [ 1:0] cfg_sets,
    input wire        t2_look,
    input wire [ 3:0] t2_vmask,
    input wire        sf_valid,
    input wire        head_valid,
    input wire        head_end,
    input wire        head_nop,
    input wire [ 5:0] head_set,
    input wire [62:0] q_head,

    input wire        so_valid,
    input wire        so_ready,
    input wire        so_kind,
    input wire        so_end,
    input wire [ 7:0] so_slot,
    input wire [15:0] so_bag,
    input wire [ 4:0] so_pos
);

  localparam [1:0] A_WAIT = 2'd1;
  localparam [1:0] SETS_64 = 2'd0;
  localparam [1:0] SETS_32 = 2'd1;
  localparam [1:0] SETS_16 = 2'd2;

  wire [15:0] a_row = a_tok[15:0];
  wire [15:0] head_row = q_head[15:0];
  wire        head_lookup = head_valid && !head_end && !head_nop;
  wire        waiting = (a_state == A_WAIT);

  // REPEATS WITHIN A BAG
  // Length of the run of contributions of one bag to one slot.
  wire        contrib = so_valid && so_ready && !so_kind && !so_end;
  reg  [ 7:0] run_slot;
  reg  [15:0] run_bag;
  reg  [ 5:0] run_length;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_slot   <= 8'd0;
      run_bag    <= 16'd0;
      run_length <= 6'd0;
    end else if (contrib) begin
      run_slot <= so_slot;
      run_bag  <= so_bag;
      if ((so_slot == run_slot) && (so_bag == run_bag) && (so_pos != 5'd0)) run_length <= run_length + 6'd1;
      else run_length <= 6'd1;
    end
  end

  // EVICTED ROW LOOKED UP AGAIN
  reg        victim_known;
  reg [15:0] last_victim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_known <= 1'b0;
      last_victim  <= 16'd0;
    end else if (run_evict) begin
      victim_known <= 1'b1;
      last_victim  <= a_victim;
    end
  end

  c_dedup_hit :
  cover property (@(posedge clk) disable iff (!rst_n) run_hit);
  c_dedup_row_32_in_bag :
  cover property (@(posedge clk) disable iff (!rst_n) contrib && (run_length == 6'd31) && (so_slot == run_slot) &&
                  (so_bag == run_bag) && (so_pos == 5'd31));
  c_dedup_full_set :
  cover property (@(posedge clk) disable iff (!rst_n) t2_look && (t2_vmask == 4'hF));
  c_dedup_evict :
  cover property (@(posedge clk) disable iff (!rst_n) run_evict);
  c_dedup_evict_sets64 :
  cover property (@(posedge clk) disable iff (!rst_n) run_evict && (cfg_sets == SETS_64));
  c_dedup_evict_sets32 :
  cover property (@(posedge clk) disable iff (!rst_n) run_evict && (cfg_sets == SETS_32));
  c_dedup_evict_sets16 :
  cover property (@(posedge clk) disable iff (!rst_n) run_evict && (cfg_sets == SETS_16));
  c_dedup_victim_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && !sf_valid);
  c_dedup_victim_set_wanted :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && head_lookup && (head_set == a_set));
  c_dedup_victim_row_wanted :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && head_lookup && (head_row == a_victim));
  c_dedup_evicted_row_back :
  cover property (@(posedge clk) disable iff (!rst_n) (run_alloc || fill_alloc) && victim_known &&
                  (a_row == last_victim));

endmodule

bind ldm_idx_dedup ldm_idx_dedup_cov u_ldm_idx_dedup_cov (.*);
