// Assertions on the APB slave and its register-port side.
module ldm_apb_slv_chk (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pready,
    input wire pslverr,
    input wire rg_sel,
    input wire rg_valid,
    input wire rg_done,
    input wire issued
);

  // Properties run from the second clock edge after a reset has been seen.
  // The simulation starts from random state, and a gated clock may have had
  // no edge during the reset itself, so earlier samples mean nothing.
  reg reset_seen;
  reg past_valid;

  initial begin
    reset_seen = 1'b0;
    past_valid = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
    end else begin
      past_valid <= reset_seen;
    end
  end

  // APB
  // Sampled on the falling edge, after the asynchronous reset has settled.
  /* verilator lint_off SYNCASYNCNET */
  a_no_ready_in_reset :
  assert property (@(negedge clk) !rst_n && reset_seen |-> !pready);
  /* verilator lint_on SYNCASYNCNET */
  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!past_valid) pready |-> psel && penable);

  // REGISTER PORT
  a_sel_follows :
  assert property (@(posedge clk) rg_sel == psel);
  a_valid_pulse :
  assert property (@(posedge clk) disable iff (!past_valid) rg_valid |=> !rg_valid);
  a_valid_selected :
  assert property (@(posedge clk) disable iff (!past_valid) rg_valid |-> psel);
  a_one_access :
  assert property (@(posedge clk) disable iff (!past_valid) rg_valid |-> !$past(issued));
  a_done_owed :
  assert property (@(posedge clk) disable iff (!past_valid) rg_done |-> issued);

endmodule

bind ldm_apb_slv ldm_apb_slv_chk u_ldm_apb_slv_chk (.*);
