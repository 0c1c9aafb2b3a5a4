// Reset cover points of the LQ top level, on its APB and AHB ports.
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

  // AHB data phase outstanding
  reg data_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_phase <= 1'b0;
    else if (HREADY) data_phase <= HTRANS[1];
  end

  ldm_reset_cov u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .core_rst_n (core_rst_n),
      .cfg_done   (PSEL && PENABLE && PREADY),
      .cfg_request(PSEL),
      .cfg_wait   (PSEL && PENABLE && !PREADY),
      .bus_open   (data_phase),
      .qactive    (QACTIVE)
  );

endmodule

bind ldm_lq_top ldm_lq_top_cov u_ldm_lq_top_cov (.*);
