// Flop FIFO with a registered ready on the input and registered valid and data on the output.
module ldm_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2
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

  localparam integer PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CW = $clog2(DEPTH + 1);
  localparam integer LAST = DEPTH - 1;
  localparam [PW-1:0] LAST_SLOT = LAST[PW-1:0];
  localparam [CW-1:0] FULL = DEPTH[CW-1:0];

  reg  [WIDTH-1:0] storage                                                         [0:DEPTH-1];
  reg  [   PW-1:0] wr_ptr;
  reg  [   PW-1:0] rd_ptr;
  reg  [   CW-1:0] count;

  wire             push = in_valid & in_ready;
  wire             pop = out_valid & out_ready;
  wire [   CW-1:0] count_after_pop = count - {{(CW - 1) {1'b0}}, pop};
  wire [   CW-1:0] count_next = count_after_pop + {{(CW - 1) {1'b0}}, push};
  wire [   PW-1:0] wr_ptr_inc = (wr_ptr == LAST_SLOT) ? {PW{1'b0}} : wr_ptr + 1'b1;
  wire [   PW-1:0] rd_ptr_inc = (rd_ptr == LAST_SLOT) ? {PW{1'b0}} : rd_ptr + 1'b1;
  wire [   PW-1:0] rd_ptr_next = pop ? rd_ptr_inc : rd_ptr;

  // STORAGE
  always @(posedge clk) begin
    if (push) storage[wr_ptr] <= in_data;
  end

  // POINTERS AND FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= {PW{1'b0}};
      rd_ptr    <= {PW{1'b0}};
      count     <= {CW{1'b0}};
      in_ready  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr_inc;
      rd_ptr    <= rd_ptr_next;
      count     <= count_next;
      in_ready  <= (count_next != FULL);
      out_valid <= (count_next != {CW{1'b0}});
    end
  end

  // OUTPUT REGISTER
  // The head comes straight from the input when the FIFO is empty after this cycle's pop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data <= {WIDTH{1'b0}};
    end else if (count_after_pop == {CW{1'b0}}) begin
      if (push) out_data <= in_data;
    end else begin
      out_data <= storage[rd_ptr_next];
    end
  end

endmodule
