// Descriptor field checks in the specified order, giving the first failing code.
module ldm_cmd_check #(
    parameter integer POOLED_OUT = 1,  // pooled vectors go to memory (LQ)
    parameter integer INT_OPTIMIZER = 1,  // fixed-point optimizer fields LR and OPTCFG (LQ)
    parameter [15:0] JOBS = 16'h007E  // one bit per opcode that the build implements
) (
    // The checks read a few fields of each descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [511:0] desc,
    input  wire [511:0] tdesc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 12:0] upq_slot,  // upload ring slot bytes
    output reg  [  7:0] code
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  // CONTROL WORD
  wire [31:0] ctrl = desc[LDM_JD_CTRL*32+:32];
  wire [3:0] op = ctrl[LDM_CTRL_OP_LSB+:LDM_CTRL_OP_W];
  wire [1:0] pool = ctrl[LDM_CTRL_POOL_LSB+:LDM_CTRL_POOL_W];
  wire wait_word = ctrl[LDM_CTRL_WAIT];

  wire op_known = (op >= LDM_OP_GATHER) && (op <= LDM_OP_MERGE);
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

  // BACKWARD WORDS
  // START may equal B only with no first lookup, because bag B does not exist.
  wire        backward_bad = (start[15:0] > bags[15:0]) ||
      ((start[15:0] == bags[15:0]) && (start[20:16] != 5'd0)) || (bags[31:16] != 16'd0) ||
      (offsets_low != 2'd0) || (indices_low != 2'd0) ||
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

  // OPTIMIZER FIELDS
  localparam [31:0] OPTCFG_USED = 32'h0000_1F3F;  // S [5:0] and Q [12:8]

  wire [LDM_TD_OPT_W-1:0] optimizer = tdesc[LDM_TD_SHAPE*32+LDM_TD_OPT_LSB+:LDM_TD_OPT_W];
  wire [1:0] state_low = tdesc[LDM_TD_STATE*32+:2];
  wire [15:0] lr_high = tdesc[LDM_TD_LR*32+16+:16];
  wire [31:0] optcfg = tdesc[LDM_TD_OPTCFG*32+:32];

  wire optimizer_bad = (optimizer > LDM_OPT_ADAGRAD) ||
      ((optimizer == LDM_OPT_ADAGRAD) && (state_low != 2'd0)) ||
      ((INT_OPTIMIZER != 0) && ((lr_high != 16'd0) || ((optcfg & ~OPTCFG_USED) != 32'd0)));
  wire train_table_bad = table_bad || optimizer_bad;

  // SELECT_PACK WORDS
  localparam [20:0] MAX_COUNT = 21'h10_0000;
  localparam [14:0] MAX_K = 15'd16384;
  localparam [10:0] MIN_PAYLOAD = 11'd64;
  localparam [10:0] MAX_PAYLOAD = 11'd1024;
  localparam [12:0] PACKET_EXTRA = 13'd24;  // header and CRC

  wire [31:0] sp_first_word = desc[LDM_JD_SP_FIRST*32+:32];
  wire [31:0] sp_count_word = desc[LDM_JD_SP_COUNT*32+:32];
  wire [31:0] sp_k_word = desc[LDM_JD_SP_K*32+:32];
  wire [31:0] sp_payload_word = desc[LDM_JD_SP_PAYLOAD*32+:32];
  wire [1:0] sp_res_in_low = desc[LDM_JD_SP_RES_IN*32+:2];
  wire [1:0] sp_res_out_low = desc[LDM_JD_SP_RES_OUT*32+:2];
  wire [22:0] sp_first = sp_first_word[22:0];
  wire [20:0] sp_count = sp_count_word[20:0];
  wire [10:0] sp_payload = sp_payload_word[10:0];

  wire        sp_reserved_bad = (sp_first_word[31:23] != 9'd0) ||
      (sp_count_word[31:21] != 11'd0) || (sp_k_word[31:15] != 17'd0) ||
      (sp_payload_word[31:11] != 21'd0);
  wire sp_count_bad = (sp_count == 21'd0) || (sp_count > MAX_COUNT);
  wire sp_k_bad = (sp_k_word[14:0] > MAX_K);
  wire sp_align_bad = (sp_res_in_low != 2'd0) || (sp_res_out_low != 2'd0);
  wire sp_payload_bad = (sp_payload < MIN_PAYLOAD) || (sp_payload > MAX_PAYLOAD);
  wire sp_slot_bad = (upq_slot < PACKET_EXTRA + {2'd0, sp_payload});
  wire        select_bad = sp_reserved_bad || sp_count_bad || sp_k_bad || sp_align_bad ||
      sp_payload_bad || sp_slot_bad;

  // MERGE names its region in the same two words as SELECT_PACK.
  wire snap_odd = tdesc[LDM_TD_SNAP*32];
  wire [24:0] table_elems = {8'd0, rows} * {17'd0, dim};
  wire [24:0] region_end = {2'd0, sp_first} + {4'd0, sp_count};
  wire region_bad = (region_end > table_elems);

  // MERGE WORDS
  localparam [15:0] MIN_SLOT = 16'd32;

  wire [8:0] mg_first_high = desc[LDM_JD_MG_FIRST*32+23+:9];
  wire [31:0] mg_count_word = desc[LDM_JD_MG_COUNT*32+:32];
  wire [31:0] mg_packets_word = desc[LDM_JD_MG_PACKETS*32+:32];
  wire [31:0] mg_slot_word = desc[LDM_JD_MG_PKT_STEP*32+:32];
  wire [2:0] mg_base_low = desc[LDM_JD_MG_PKT_BASE*32+:3];
  wire mg_snap_out_odd = desc[LDM_JD_MG_SNAP_OUT*32];
  wire [20:0] mg_count = mg_count_word[20:0];
  wire [15:0] mg_slot = mg_slot_word[15:0];

  wire mg_reserved_bad = (mg_first_high != 9'd0) || (mg_count_word[31:21] != 11'd0) ||
      (mg_packets_word[31:21] != 11'd0) || (mg_slot_word[31:16] != 16'd0);
  wire mg_count_bad = (mg_count == 21'd0) || (mg_count > MAX_COUNT);
  wire mg_packets_bad = (mg_packets_word[20:0] > MAX_COUNT);
  wire mg_slot_bad = (mg_slot[2:0] != 3'd0) || (mg_slot < MIN_SLOT);
  wire merge_bad = mg_reserved_bad || mg_count_bad || mg_packets_bad || (mg_base_low != 3'd0) ||
      mg_slot_bad || mg_snap_out_odd;

  // FENCE WORDS
  wire [1:0] fence_addr_low = desc[LDM_JD_FN_ADDR*32+:2];
  wire fence_bad = wait_word && (fence_addr_low != 2'd0);

  // VERDICT
  always @(*) begin
    if (!op_known) begin
      code = LDM_ST_BAD_OPCODE;
    end else if (ctrl_bad) begin
      code = LDM_ST_BAD_FIELD;
    end else if (!JOBS[op]) begin
      code = LDM_ST_UNSUPPORTED;
    end else if (op == LDM_OP_GATHER) begin
      if (gather_bad) begin
        code = LDM_ST_BAD_FIELD;
      end else if (table_bad) begin
        code = LDM_ST_BAD_TABLE;
      end else begin
        code = LDM_ST_OK;
      end
    end else if (op == LDM_OP_BACKWARD) begin
      if (backward_bad) begin
        code = LDM_ST_BAD_FIELD;
      end else if (train_table_bad) begin
        code = LDM_ST_BAD_TABLE;
      end else begin
        code = LDM_ST_OK;
      end
    end else if (op == LDM_OP_UPDATE) begin
      code = train_table_bad ? LDM_ST_BAD_TABLE : LDM_ST_OK;
    end else if (op == LDM_OP_SELECT_PACK) begin
      if (select_bad) begin
        code = LDM_ST_BAD_FIELD;
      end else if (table_bad || snap_odd) begin
        code = LDM_ST_BAD_TABLE;
      end else if (region_bad) begin
        code = LDM_ST_INDEX_RANGE;
      end else begin
        code = LDM_ST_OK;
      end
    end else if (op == LDM_OP_MERGE) begin
      if (merge_bad) begin
        code = LDM_ST_BAD_FIELD;
      end else if (table_bad || snap_odd) begin
        code = LDM_ST_BAD_TABLE;
      end else if (region_bad) begin
        code = LDM_ST_INDEX_RANGE;
      end else begin
        code = LDM_ST_OK;
      end
    end else begin
      code = fence_bad ? LDM_ST_BAD_FIELD : LDM_ST_OK;
    end
  end

endmodule
