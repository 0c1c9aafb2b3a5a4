// Cover points of the LQ top level: resets alone and in mid-traffic, and accesses right after reset.
module ldm_lq_top_cov (
    input wire clk,
    input wire rst_n,
    input wire core_rst_n,

    input wire       PSEL,
    input wire       PENABLE,
    input wire       PREADY,
    input wire [1:0] HTRANS,
    input wire       HREADY,
    input wire       QACTIVE
);

  // A reset counts once software has used the block, which leaves out the
  // power-on reset from the random initial state.
  reg used;

  initial used = 1'b0;

  always @(posedge clk) begin
    if (PSEL && PENABLE && PREADY) used <= 1'b1;
  end

  // AHB data phase outstanding
  reg data_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_phase <= 1'b0;
    else if (HREADY) data_phase <= HTRANS[1];
  end

  // These points look at the reset itself, so none of them is disabled by it.
  c_reset_idle :
  cover property (@(posedge clk) used && !rst_n && $past(rst_n) && !$past(QACTIVE));
  c_reset_mid_job :
  cover property (@(posedge clk) used && !rst_n && $past(rst_n) && $past(QACTIVE));
  c_reset_mid_burst :
  cover property (@(posedge clk) used && !rst_n && $past(rst_n) && $past(data_phase));
  c_reset_first_access :
  cover property (@(posedge clk) rst_n && !$past(rst_n) && PSEL);
  c_reset_access_waits :
  cover property (@(posedge clk) rst_n && !core_rst_n && PSEL && PENABLE && !PREADY);

endmodule

bind ldm_lq_top ldm_lq_top_cov u_ldm_lq_top_cov (.*);
