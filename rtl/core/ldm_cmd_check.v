// Descriptor field checks in the specified order, giving the first failing code.
module ldm_cmd_check #(
    parameter integer POOLED_OUT = 1  // pooled vectors go to memory (LQ)
) (
    // The checks read a few fields of each descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [511:0] desc,
    input  wire [511:0] tdesc,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [  7:0] code
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  // CONTROL WORD
  wire [31:0] ctrl = desc[LDM_JD_CTRL*32+:32];
  wire [3:0] op = ctrl[LDM_CTRL_OP_LSB+:LDM_CTRL_OP_W];
  wire [1:0] pool = ctrl[LDM_CTRL_POOL_LSB+:LDM_CTRL_POOL_W];
  wire wait_word = ctrl[LDM_CTRL_WAIT];

  wire op_known = (op >= LDM_OP_GATHER) && (op <= LDM_OP_FENCE);
  wire ctrl_bad = ((ctrl & ~LDM_CTRL_USED_MASK) != 32'd0) || (pool == 2'd3);

  // GATHER WORDS
  wire [31:0] bags = desc[LDM_JD_BAGS*32+:32];
  wire [20:0] start = desc[LDM_JD_START*32+:21];
  wire [1:0] offsets_low = desc[LDM_JD_OFFSETS*32+:2];
  wire [1:0] indices_low = desc[LDM_JD_INDICES*32+:2];
  wire weights_odd = desc[LDM_JD_WEIGHTS*32];
  wire [1:0] pooled_low = desc[LDM_JD_POOLED*32+:2];

  wire gather_bad = (start[15:0] > bags[15:0]) || (start[20:16] != 5'd0) ||
      (bags[31:16] != 16'd0) || (offsets_low != 2'd0) || (indices_low != 2'd0) ||
      ((pool == LDM_POOL_WEIGHTED) && weights_odd) ||
      ((POOLED_OUT != 0) && (pooled_low != 2'd0));

  // TABLE DESCRIPTOR
  localparam [16:0] MAX_ROWS = LDM_MAX_ROWS[16:0];
  localparam [7:0] MIN_DIM = LDM_MIN_DIM[7:0];
  localparam [7:0] MAX_DIM = LDM_MAX_DIM[7:0];

  wire        base_odd = tdesc[LDM_TD_BASE*32];
  wire [16:0] rows = tdesc[LDM_TD_ROWS*32+:17];
  wire [ 7:0] dim = tdesc[LDM_TD_SHAPE*32+LDM_TD_DIM_LSB+:LDM_TD_DIM_W];
  wire [15:0] stride = tdesc[LDM_TD_STRIDE*32+:16];

  wire        rows_bad = (rows == 17'd0) || (rows > MAX_ROWS);
  wire        dim_bad = (dim < MIN_DIM) || (dim > MAX_DIM);
  wire        stride_bad = stride[0] || (stride < {7'd0, dim, 1'b0});
  wire        table_bad = base_odd || rows_bad || dim_bad || stride_bad;

  // FENCE WORDS
  wire [ 1:0] fence_addr_low = desc[LDM_JD_FN_ADDR*32+:2];
  wire        fence_bad = wait_word && (fence_addr_low != 2'd0);

  // VERDICT
  always @(*) begin
    if (!op_known) begin
      code = LDM_ST_BAD_OPCODE;
    end else if (ctrl_bad) begin
      code = LDM_ST_BAD_FIELD;
    end else if (op == LDM_OP_GATHER) begin
      if (gather_bad) begin
        code = LDM_ST_BAD_FIELD;
      end else if (table_bad) begin
        code = LDM_ST_BAD_TABLE;
      end else begin
        code = LDM_ST_OK;
      end
    end else if (op == LDM_OP_FENCE) begin
      code = fence_bad ? LDM_ST_BAD_FIELD : LDM_ST_OK;
    end else begin
      code = LDM_ST_UNSUPPORTED;
    end
  end

endmodule
