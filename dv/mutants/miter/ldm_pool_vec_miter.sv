// Miter of the pooled-vector read-out against a mutated copy, for bags of 1 to 32 lookups.
module ldm_pool_vec_miter #(
    parameter int LANES  = 4,
    parameter int ADDR_W = 5
) (
    input logic                clk,
    input logic                rst_n,
    input logic                go,
    input logic [         7:0] cfg_dim,
    input logic                cfg_mean,
    input logic                drain,
    input logic                flush,
    input logic                rec_valid,
    input logic [        15:0] rec_bag,
    input logic [         5:0] rec_count,
    input logic                rec_buf,
    input logic                rec_empty,
    input logic [LANES*32-1:0] rd_data,
    input logic                vec_ready,
    input logic                vec_busy
);

  localparam int PIPE = 8;  // read to queue push, as in the unit
  localparam int DAT_W = LANES * 32 + 17;

  // BOTH COPIES
  logic                rec_pop           [2];
  logic [         1:0] buf_free          [2];
  logic [   LANES-1:0] rd_en             [2];
  logic                rd_buf            [2];
  logic [  ADDR_W-1:0] rd_addr           [2];
  logic                vec_valid         [2];
  logic [LANES*32-1:0] vec_data          [2];
  logic                vec_last          [2];
  logic [        15:0] vec_bag           [2];
  logic                bag_sent          [2];
  logic                out_idle          [2];

  ldm_pool_vec #(
      .LANES (LANES),
      .ADDR_W(ADDR_W)
  ) u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (go),
      .cfg_dim  (cfg_dim),
      .cfg_mean (cfg_mean),
      .drain    (drain),
      .flush    (flush),
      .rec_valid(rec_valid),
      .rec_bag  (rec_bag),
      .rec_count(rec_count),
      .rec_buf  (rec_buf),
      .rec_empty(rec_empty),
      .rec_pop  (rec_pop[0]),
      .buf_free (buf_free[0]),
      .rd_en    (rd_en[0]),
      .rd_buf   (rd_buf[0]),
      .rd_addr  (rd_addr[0]),
      .rd_data  (rd_data),
      .vec_valid(vec_valid[0]),
      .vec_ready(vec_ready),
      .vec_data (vec_data[0]),
      .vec_last (vec_last[0]),
      .vec_bag  (vec_bag[0]),
      .vec_busy (vec_busy),
      .bag_sent (bag_sent[0]),
      .out_idle (out_idle[0])
  );

  ldm_pool_vec_mutant #(
      .LANES (LANES),
      .ADDR_W(ADDR_W)
  ) u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (go),
      .cfg_dim  (cfg_dim),
      .cfg_mean (cfg_mean),
      .drain    (drain),
      .flush    (flush),
      .rec_valid(rec_valid),
      .rec_bag  (rec_bag),
      .rec_count(rec_count),
      .rec_buf  (rec_buf),
      .rec_empty(rec_empty),
      .rec_pop  (rec_pop[1]),
      .buf_free (buf_free[1]),
      .rd_en    (rd_en[1]),
      .rd_buf   (rd_buf[1]),
      .rd_addr  (rd_addr[1]),
      .rd_data  (rd_data),
      .vec_valid(vec_valid[1]),
      .vec_ready(vec_ready),
      .vec_data (vec_data[1]),
      .vec_last (vec_last[1]),
      .vec_bag  (vec_bag[1]),
      .vec_busy (vec_busy),
      .bag_sent (bag_sent[1]),
      .out_idle (out_idle[1])
  );

  // ENVIRONMENT
  // The first cycle is in reset. Every bag that is not empty holds 1 to 32
  // lookups, which ldm_pool_vec_chk asserts in simulation (a_bag_count).
  logic start = 1'b1;

  always_ff @(posedge clk) start <= 1'b0;

  always_comb begin
    if (start) assume (!rst_n);
    if (rec_valid && !rec_empty) assume (rec_count >= 6'd1 && rec_count <= 6'd32);
  end

  // CUT UNITS
  // The multiplier results and the data queue outputs are cut, and are the
  // same in both copies. Their inputs are asserted equal below, so both
  // copies would compute the same values.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_cut
    always_comb assume (u_gold.g_elem[lane].product == u_gate.g_elem[lane].product);
  end

  always_comb begin
    assume (u_gold.dat_head == u_gate.dat_head);
    assume (u_gold.dat_count == u_gate.dat_count);
    assume (u_gold.dat_empty == u_gate.dat_empty);
    assume (u_gold.dat_full == u_gate.dat_full);
  end

  // EQUAL STATE
  // Every register agrees, except the reciprocal of a bag that is not scaled.
  always_comb begin
    if (!start) begin
      ap_state : assert (u_gold.state == u_gate.state && u_gold.dropping == u_gate.dropping);
      ap_bag : assert (u_gold.cur_bag == u_gate.cur_bag && u_gold.cur_buf == u_gate.cur_buf &&
          u_gold.cur_empty == u_gate.cur_empty && u_gold.cur_scale == u_gate.cur_scale);
      ap_recip : assert (!u_gold.cur_scale || u_gold.cur_recip == u_gate.cur_recip);
      ap_beat : assert (u_gold.rd_beat == u_gate.rd_beat && u_gold.buf_free == u_gate.buf_free);
      ap_pipe : assert (u_gold.p_valid == u_gate.p_valid);
    end
  end

  // QUEUE AND MULTIPLIER INPUTS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_mul_in
    wire gold_valid = u_gold.p_valid[2] && u_gold.ctl_scale[LANES+1] && u_gold.ctl_scale[lane];
    wire gate_valid = u_gate.p_valid[2] && u_gate.ctl_scale[LANES+1] && u_gate.ctl_scale[lane];

    always_comb begin
      if (!start) begin
        ap_mul_valid : assert (gold_valid == gate_valid);
        if (gold_valid) begin
          ap_mul_operands : assert (u_gold.g_elem[lane].acc_s2 == u_gate.g_elem[lane].acc_s2 &&
              u_gold.recip_p[2] == u_gate.recip_p[2]);
        end
      end
    end
  end

  wire [DAT_W-1:0] gold_push = {u_gold.ctl_out[LANES], u_gold.bag_p[PIPE-1], u_gold.value};
  wire [DAT_W-1:0] gate_push = {u_gate.ctl_out[LANES], u_gate.bag_p[PIPE-1], u_gate.value};

  always_comb begin
    if (!start) begin
      ap_queue_push : assert (u_gold.p_valid[PIPE-1] == u_gate.p_valid[PIPE-1] &&
          (!u_gold.p_valid[PIPE-1] || gold_push == gate_push));
    end
  end

  // OUTPUTS
  always_comb begin
    if (!start) begin
      ap_out_records : assert (rec_pop[0] == rec_pop[1] && buf_free[0] == buf_free[1]);
      ap_out_reads : assert (rd_en[0] == rd_en[1] && rd_buf[0] == rd_buf[1] &&
          rd_addr[0] == rd_addr[1]);
      ap_out_stream : assert (vec_valid[0] == vec_valid[1] && vec_data[0] == vec_data[1] &&
          vec_last[0] == vec_last[1] && vec_bag[0] == vec_bag[1] && bag_sent[0] == bag_sent[1]);
      ap_out_idle : assert (out_idle[0] == out_idle[1]);
    end
  end

endmodule
