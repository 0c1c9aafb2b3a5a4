// Reset synchronizer with asynchronous assertion and release on the second clock edge.
module ldm_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_out
);

  reg [1:0] stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= 2'b00;
    end else begin
      stage <= {stage[0], 1'b1};
    end
  end

  assign rst_n_out = stage[1];

endmodule
