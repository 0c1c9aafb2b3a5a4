// Walk over the row parts of a merge region, one part per step.
module ldm_dfb_merge_walk (
    input wire clk,
    input wire rst_n,

    // REGION
    input wire        start,
    input wire [15:0] start_row,
    input wire [31:0] start_off,   // start_row * STRIDE
    input wire [ 7:0] start_elem,
    input wire [ 7:0] dim,
    input wire [15:0] stride,
    input wire [20:0] count,

    // CURRENT PART
    input  wire        step,
    output reg         active,
    output reg  [15:0] row,
    output wire [31:0] offset,  // byte offset of the part from row 0
    output wire [ 7:0] elems,   // 1 to dim
    output reg  [20:0] index    // region index of the part's first element
);

  reg  [31:0] row_off;
  reg  [ 7:0] elem;
  reg  [20:0] left;

  wire [ 7:0] room = dim - elem;

  assign elems  = ({13'd0, room} < left) ? room : left[7:0];
  assign offset = row_off + {23'd0, elem, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active  <= 1'b0;
      row     <= 16'd0;
      row_off <= 32'd0;
      elem    <= 8'd0;
      left    <= 21'd0;
      index   <= 21'd0;
    end else if (start) begin
      active  <= 1'b1;
      row     <= start_row;
      row_off <= start_off;
      elem    <= start_elem;
      left    <= count;
      index   <= 21'd0;
    end else if (step && active) begin
      active  <= (left != {13'd0, elems});
      row     <= row + 16'd1;
      row_off <= row_off + {16'd0, stride};
      elem    <= 8'd0;
      left    <= left - {13'd0, elems};
      index   <= index + {13'd0, elems};
    end
  end

endmodule
