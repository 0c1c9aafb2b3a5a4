// Formal properties of the register slice, bound into ldm_skid_buffer.
module ldm_skid_buffer_fv #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             spare_valid,
    input logic [WIDTH-1:0] spare_data
);

  // RESET
  logic start = 1'b1;
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    start    <= 1'b0;
    checking <= !start;
  end

  always_comb begin
    if (start) assume (!rst_n);
    else assume (rst_n);
  end

  // CHOSEN BEAT
  // One beat is chosen at the input, and the output must give it unchanged at
  // the same position, so no beat is lost, added, changed or reordered.
  wire              push = in_valid && in_ready;
  wire              pop = out_valid && out_ready;
  logic             pick;  // left undriven, so any beat may be chosen
  logic             picked;
  logic             done;
  logic [      5:0] picked_at;
  logic [WIDTH-1:0] picked_data;
  logic [      5:0] in_count;
  logic [      5:0] out_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked    <= 1'b0;
      done      <= 1'b0;
      in_count  <= '0;
      out_count <= '0;
    end else begin
      in_count  <= in_count + 6'(push);
      out_count <= out_count + 6'(pop);
      if (push && pick && !picked) begin
        picked      <= 1'b1;
        picked_at   <= in_count;
        picked_data <= in_data;
      end
      if (pop && picked && out_count == picked_at) done <= 1'b1;
    end
  end

  // PROPERTIES
  logic             out_wait_q;
  logic [WIDTH-1:0] out_data_q;

  always_ff @(posedge clk) begin
    out_wait_q <= out_valid && !out_ready;
    out_data_q <= out_data;
  end

  always_comb begin
    if (checking) begin
      if (out_wait_q) ap_out_hold : assert (out_valid && out_data == out_data_q);
      if (out_valid) ap_out_has_input : assert (out_count != in_count);
      if (pop && picked && !done && out_count == picked_at) ap_in_order : assert (out_data == picked_data);
    end
  end

  // INDUCTION INVARIANTS
  wire [1:0] level = 2'(out_valid) + 2'(spare_valid);
  wire [5:0] ahead = picked_at - out_count;

  always_comb begin
    if (!start) begin
      ap_inv_spare : assert (!spare_valid || out_valid);
      ap_inv_ready : assert (!in_ready || !spare_valid);
      ap_inv_level : assert (in_count - out_count == 6'(level));
      if (picked && !done) begin
        ap_inv_held : assert (ahead < 6'(level));
        ap_inv_place : assert (picked_data == (ahead == 6'd0 ? out_data : spare_data));
      end
    end
  end

endmodule

bind ldm_skid_buffer ldm_skid_buffer_fv #(.WIDTH(WIDTH)) u_skid_buffer_fv (.*);
