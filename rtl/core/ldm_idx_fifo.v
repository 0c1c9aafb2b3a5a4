// Flop FIFO taking up to PUSH entries per cycle and giving one.
module ldm_idx_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 8,  // power of two
    parameter integer PUSH = 1,
    parameter integer HEAD_FLOP = 0,  // head from a register instead of the read mux
    parameter integer CNTW = $clog2(DEPTH) + 1,
    parameter integer PUSHW = $clog2(PUSH + 1)
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  clear,
    input  wire [     PUSHW-1:0] push_count,
    input  wire [PUSH*WIDTH-1:0] push_data,
    input  wire                  pop,
    output wire [     WIDTH-1:0] head,
    output reg  [      CNTW-1:0] count,
    output wire                  empty,
    output wire                  full
);

  localparam integer AW = $clog2(DEPTH);

  wire [ CNTW-1:0] push_wide = {{(CNTW - PUSHW) {1'b0}}, push_count};

  reg  [WIDTH-1:0] mem                                               [0:DEPTH-1];
  reg  [   AW-1:0] wr_ptr;
  reg  [   AW-1:0] rd_ptr;

  assign empty = (count == 0);
  assign full  = (count == DEPTH[CNTW-1:0]);

  // STORAGE
  integer k;
  always @(posedge clk) begin
    for (k = 0; k < PUSH; k = k + 1) begin
      if (k < push_count) mem[wr_ptr+k[AW-1:0]] <= push_data[k*WIDTH+:WIDTH];
    end
  end

  // HEAD
  generate
    if (HEAD_FLOP != 0) begin : g_head_flop
      // The register holds the entry at the read pointer as the queue stands
      // after each edge. It loads the first entry pushed into an empty queue
      // and the second entry on a pop.
      reg  [WIDTH-1:0] head_q;
      wire [   AW-1:0] rd_next = rd_ptr + 1'b1;
      wire             drained = pop ? (count == {{(CNTW - 1) {1'b0}}, 1'b1}) : empty;

      always @(posedge clk) begin
        if (drained) begin
          if (push_count != {PUSHW{1'b0}}) head_q <= push_data[WIDTH-1:0];
        end else if (pop) begin
          head_q <= mem[rd_next];
        end
      end

      assign head = head_q;
    end else begin : g_head_mux
      assign head = mem[rd_ptr];
    end
  endgenerate

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {AW{1'b0}};
      rd_ptr <= {AW{1'b0}};
      count  <= {CNTW{1'b0}};
    end else if (clear) begin
      wr_ptr <= {AW{1'b0}};
      rd_ptr <= {AW{1'b0}};
      count  <= {CNTW{1'b0}};
    end else begin
      wr_ptr <= wr_ptr + push_wide[AW-1:0];
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + push_wide - {{(CNTW - 1) {1'b0}}, pop};
    end
  end

endmodule
