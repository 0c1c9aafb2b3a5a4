// Cover points of the top-k selector: passes used, boundary bin and k against the non-zero count.
module ldm_topk_cov (
    input wire clk,
    input wire rst_n,

    input wire [ 3:0] state,
    input wire [ 1:0] cur_pass,
    input wire [14:0] cfg_k,
    input wire [20:0] nonzero,
    input wire [20:0] found_above,
    input wire [20:0] found_count,
    input wire        topk_done,
    input wire        topk_fail,
    input wire [ 2:0] topk_passes
);

  localparam [3:0] T_PICK = 4'd4;
  localparam [3:0] T_DECIDE = 4'd6;

  wire done_ok = topk_done && !topk_fail;
  wire [20:0] k_wide = {6'd0, cfg_k};

  c_topk_passes_1 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && (topk_passes == 3'd1));
  c_topk_passes_2 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && (topk_passes == 3'd2));
  c_topk_passes_3 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && (topk_passes == 3'd3));
  c_topk_passes_4 :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && (topk_passes == 3'd4));
  c_topk_bin_holds_all :
  cover property (@(posedge clk) disable iff (!rst_n) (state == T_DECIDE) && (cur_pass == 2'd0) &&
                  (found_above == 21'd0) && (found_count == nonzero) && (nonzero > 21'd1));
  c_topk_k_zero :
  cover property (@(posedge clk) disable iff (!rst_n) (state == T_PICK) && (cfg_k == 15'd0));
  c_topk_k_above_nonzero :
  cover property (@(posedge clk) disable iff (!rst_n) (state == T_PICK) && (cur_pass == 2'd0) &&
                  (nonzero != 21'd0) && (k_wide > nonzero));

endmodule

bind ldm_topk ldm_topk_cov u_ldm_topk_cov (.*);
