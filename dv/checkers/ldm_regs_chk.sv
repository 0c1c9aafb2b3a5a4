// Assertions on the register port, the access rules and the interrupt flops.
module ldm_regs_chk (
    input wire clk,
    input wire rst_n,
    input wire rg_valid,
    input wire rg_done,
    input wire rg_err,
    input wire cfg_enable,
    input wire [31:0] cfg_cmd_base,
    input wire [3:0] cfg_cmd_log,
    input wire [31:0] cfg_tdesc_base,
    input wire [31:0] cfg_upq_base,
    input wire [12:0] cfg_upq_slot,
    input wire [3:0] cfg_upq_log,
    input wire [31:0] cfg_upq_paddr,
    input wire cfg_abort,
    input wire cfg_resume,
    input wire cfg_doorbell,
    input wire st_busy,
    input wire st_halted,
    input wire irq_set_done,
    input wire irq_set_error,
    input wire irq_done,
    input wire irq_error,
    input wire irq_pending,
    input wire regs_busy,
    input wire [1:0] irq_status,
    input wire [1:0] irq_enable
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

  wire config_open = !st_busy && (!cfg_enable || st_halted);

  // REGISTER PORT
  a_done_after_valid :
  assert property (@(posedge clk) disable iff (!past_valid) rg_valid |=> rg_done);
  a_done_only_after_valid :
  assert property (@(posedge clk) disable iff (!past_valid) rg_done |-> $past(rg_valid));
  a_err_with_done :
  assert property (@(posedge clk) disable iff (!past_valid) rg_err |-> rg_done);

  // ACCESS RULES
  a_ring_config_open :
  assert property (@(posedge clk) disable iff (!past_valid) (cfg_cmd_base != $past(
      cfg_cmd_base
  )) || (cfg_cmd_log != $past(
      cfg_cmd_log
  )) || (cfg_tdesc_base != $past(
      cfg_tdesc_base
  )) |-> $past(
      config_open && rg_valid
  ));
  a_upload_config_open :
  assert property (@(posedge clk) disable iff (!past_valid) (cfg_upq_base != $past(
      cfg_upq_base
  )) || (cfg_upq_slot != $past(
      cfg_upq_slot
  )) || (cfg_upq_log != $past(
      cfg_upq_log
  )) || (cfg_upq_paddr != $past(
      cfg_upq_paddr
  )) |-> $past(
      config_open && rg_valid
  ));

  // COMMAND PULSES
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!past_valid) cfg_abort |=> !cfg_abort);
  a_resume_pulse :
  assert property (@(posedge clk) disable iff (!past_valid) cfg_resume |=> !cfg_resume);
  a_doorbell_pulse :
  assert property (@(posedge clk) disable iff (!past_valid) cfg_doorbell |=> !cfg_doorbell);
  a_pulses_clocked :
  assert property (@(posedge clk) disable iff (!past_valid)
      cfg_abort || cfg_resume || cfg_doorbell || irq_set_done || irq_set_error || rg_done
      |-> regs_busy);

  // INTERRUPTS
  a_set_done_wins :
  assert property (@(posedge clk) disable iff (!past_valid) irq_set_done |=> irq_status[0]);
  a_set_error_wins :
  assert property (@(posedge clk) disable iff (!past_valid) irq_set_error |=> irq_status[1]);
  a_irq_done_flop :
  assert property (@(posedge clk) disable iff (!past_valid)
      irq_done == (irq_status[0] && irq_enable[0]));
  a_irq_error_flop :
  assert property (@(posedge clk) disable iff (!past_valid)
      irq_error == (irq_status[1] && irq_enable[1]));
  a_irq_pending :
  assert property (@(posedge clk) disable iff (!past_valid) irq_pending == (irq_done || irq_error));
  // Sampled on the falling edge, after the asynchronous reset has settled.
  /* verilator lint_off SYNCASYNCNET */
  a_irq_reset :
  assert property (@(negedge clk) !rst_n && reset_seen |-> !irq_done && !irq_error);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ldm_regs ldm_regs_chk u_ldm_regs_chk (.*);
