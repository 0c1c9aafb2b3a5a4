// Cover points of a top-level reset: alone, in mid-traffic, and accesses right after it.
module ldm_reset_cov (
    input wire clk,
    input wire rst_n,
    input wire core_rst_n,

    input wire cfg_done,     // register access completed
    input wire cfg_request,  // register access offered
    input wire cfg_wait,     // register access offered and not taken
    input wire bus_open,     // memory burst or data phase outstanding
    input wire qactive
);

  // A reset counts once software has used the block, which leaves out the
  // power-on reset from the random initial state.
  reg used;

  initial used = 1'b0;

  always @(posedge clk) begin
    if (cfg_done) used <= 1'b1;
  end

  // These points look at the reset itself, so none of them is disabled by it.
  c_reset_idle :
  cover property (@(posedge clk) used && !rst_n && $past(rst_n) && !$past(qactive));
  c_reset_mid_job :
  cover property (@(posedge clk) used && !rst_n && $past(rst_n) && $past(qactive));
  c_reset_mid_burst :
  cover property (@(posedge clk) used && !rst_n && $past(rst_n) && $past(bus_open));
  c_reset_first_access :
  cover property (@(posedge clk) rst_n && !$past(rst_n) && cfg_request);
  c_reset_access_waits :
  cover property (@(posedge clk) rst_n && !core_rst_n && cfg_wait);

endmodule
