// Cover points of the Q-channel: the accept and a denial for each busy reason.
module ldm_pwr_cov (
    input wire clk,
    input wire rst_n,

    input wire job_active,
    input wire cmd_busy,
    input wire st_pending,
    input wire gather_busy,
    input wire wr_busy,
    input wire bus_busy,
    input wire slots_busy,
    input wire st_halted,
    input wire irq_pending,
    input wire qaccept_n,
    input wire qdeny
);

  // The answer is registered, so its reason is the state of the cycle before.

  c_q_accept :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n));
  c_q_deny_job :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && $past(job_active));
  c_q_deny_doorbell :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && $past(st_pending && !job_active));
  c_q_deny_bursts :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && $past(bus_busy || gather_busy || wr_busy));
  c_q_deny_slots :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && $past(slots_busy));
  c_q_deny_halted :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && $past(st_halted));
  c_q_deny_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) && $past(irq_pending));

endmodule

bind ldm_pwr ldm_pwr_cov u_ldm_pwr_cov (.*);
