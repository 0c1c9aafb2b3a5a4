// Walk over the requests of a merge region, one request per step.
module ldm_dfb_merge_walk #(
    parameter integer ROW_TRACK = 0  // keep the row and element of each request's first element
) (
    input wire clk,
    input wire rst_n,

    // REGION
    input wire        start,
    // Only a walk that keeps rows reads the first row
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [15:0] start_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] start_off,   // start_row * STRIDE
    input wire [ 7:0] start_elem,
    input wire [ 7:0] dim,
    input wire [15:0] stride,
    input wire [20:0] count,
    input wire        packed_rows,  // STRIDE is 2 x dim, valid from the cycle after start

    // CURRENT REQUEST
    input  wire        step,
    output reg         active,
    output wire [15:0] row,      // row of the request's first element
    output wire [ 7:0] lead,     // element of the request's first element within its row
    output wire        settled,  // row and lead are valid
    output reg  [31:0] offset,   // byte offset of the request from row 0
    output wire [ 7:0] elems,    // 1 to 128
    output reg  [20:0] index     // region index of the request's first element
);

  localparam [7:0] RUN_ELEMS = 8'd128;

  reg  [31:0] row_off;  // start of the row of a row part
  reg  [ 7:0] elem;  // first element of the next row part
  reg  [20:0] left;

  wire [ 7:0] room = packed_rows ? RUN_ELEMS : dim - elem;

  assign elems = ({13'd0, room} < left) ? room : left[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active  <= 1'b0;
      row_off <= 32'd0;
      offset  <= 32'd0;
      elem    <= 8'd0;
      left    <= 21'd0;
      index   <= 21'd0;
    end else if (start) begin
      active  <= 1'b1;
      row_off <= start_off;
      offset  <= start_off + {23'd0, start_elem, 1'b0};
      elem    <= start_elem;
      left    <= count;
      index   <= 21'd0;
    end else if (step && active) begin
      active <= (left != {13'd0, elems});
      left   <= left - {13'd0, elems};
      index  <= index + {13'd0, elems};
      if (packed_rows) begin
        offset <= offset + {23'd0, elems, 1'b0};
      end else begin
        row_off <= row_off + {16'd0, stride};
        offset  <= row_off + {16'd0, stride};
        elem    <= 8'd0;
      end
    end
  end

  // ROW OF EACH REQUEST
  // A packed request moves the element on by up to 128, and the row catches
  // up by one dim a cycle. That takes at most 17 cycles, and the write side
  // steps once per request, which is at least 32 words apart.
  generate
    if (ROW_TRACK != 0) begin : g_rows
      reg  [15:0] row_q;
      reg  [ 8:0] lead_q;
      wire        carry = packed_rows && (lead_q >= {1'b0, dim});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q  <= 16'd0;
          lead_q <= 9'd0;
        end else if (start) begin
          row_q  <= start_row;
          lead_q <= {1'b0, start_elem};
        end else if (step && active) begin
          if (packed_rows) begin
            lead_q <= lead_q + {1'b0, elems};
          end else begin
            row_q  <= row_q + 16'd1;
            lead_q <= 9'd0;
          end
        end else if (carry) begin
          row_q  <= row_q + 16'd1;
          lead_q <= lead_q - {1'b0, dim};
        end
      end

      assign row     = row_q;
      assign lead    = lead_q[7:0];
      assign settled = !carry;
    end else begin : g_no_rows
      assign row     = 16'd0;
      assign lead    = 8'd0;
      assign settled = 1'b1;
    end
  endgenerate

endmodule
