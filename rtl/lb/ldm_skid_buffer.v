// Two-entry register slice that moves a beat every cycle with ready, valid and data from flops.
module ldm_skid_buffer #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output reg              in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  reg              spare_valid;
  reg  [WIDTH-1:0] spare_data;

  wire             push = in_valid && in_ready;
  wire             load = out_ready || !out_valid;
  wire             spare_valid_next = load ? 1'b0 : (spare_valid || push);

  // CONTROL
  // The input is refused during reset and while the spare entry is full, so a
  // beat that arrives while the output stalls always has a place.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
      in_ready    <= 1'b0;
    end else begin
      if (load) out_valid <= spare_valid || push;
      spare_valid <= spare_valid_next;
      in_ready    <= !spare_valid_next;
    end
  end

  // OUTPUT ENTRY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data <= {WIDTH{1'b0}};
    end else if (load && spare_valid) begin
      out_data <= spare_data;
    end else if (load && push) begin
      out_data <= in_data;
    end
  end

  // SPARE ENTRY
  // Loaded in every cycle that it is empty, so its enable is a flop and waits
  // for neither in_valid nor out_ready. The copy only counts when a push finds
  // the output entry stalled.
  always @(posedge clk) begin
    if (!spare_valid) spare_data <= in_data;
  end

endmodule
