// Job and table descriptor layouts (word numbers within 64 bytes)

localparam integer LDM_DESC_WORDS = 16;
localparam integer LDM_DESC_BYTES = 64;

// JOB DESCRIPTOR WORDS
localparam integer LDM_JD_CTRL     = 0;
localparam integer LDM_JD_USER     = 1;
localparam integer LDM_JD_ST_ITEM  = 12;
localparam integer LDM_JD_ST_COUNT = 13;
localparam integer LDM_JD_ST_LOOKUP = 14;
localparam integer LDM_JD_STATUS   = 15;
localparam integer LDM_JD_ST_FIRST = 12;  // status block, four words

// GATHER and BACKWARD
localparam integer LDM_JD_BAGS     = 2;   // [15:0] bag count B
localparam integer LDM_JD_START    = 3;   // [15:0] first bag, [20:16] first lookup
localparam integer LDM_JD_OFFSETS  = 4;
localparam integer LDM_JD_INDICES  = 5;
localparam integer LDM_JD_WEIGHTS  = 6;
localparam integer LDM_JD_POOLED   = 7;   // pooled out (GATHER) or gradient in (BACKWARD), LQ
localparam integer LDM_JD_SEED     = 8;   // BACKWARD and UPDATE

// SELECT_PACK
localparam integer LDM_JD_SP_FIRST   = 2;  // [22:0] first flat element
localparam integer LDM_JD_SP_COUNT   = 3;  // [20:0] element count N
localparam integer LDM_JD_SP_K       = 4;  // [14:0] k
localparam integer LDM_JD_SP_RES_IN  = 5;
localparam integer LDM_JD_SP_RES_OUT = 6;
localparam integer LDM_JD_SP_ROUND   = 7;
localparam integer LDM_JD_SP_PAYLOAD = 8;  // [10:0] payload bytes, 64 to 1024
localparam integer LDM_JD_SP_CLIP_NORM   = 9;   // C, with CLIP
localparam integer LDM_JD_SP_NOISE_BLOCK = 10;  // noise block, 8-byte aligned, with NOISE
localparam integer LDM_JD_SP_GRID        = 11;  // G, with NOISE

// SELECT_PACK OPTION LIMITS
localparam integer LDM_SP_GRID_MAX_LQ  = 24;
localparam integer LDM_SP_GRID_MIN_LB  = -126;
localparam integer LDM_SP_GRID_MAX_LB  = 127;
localparam integer LDM_SP_NOISE_MAG    = 128;      // C + 128 * 2^G is checked
localparam [31:0]  LDM_SP_INT8_MAX_MAG = 32'd4161536;  // 127 * 2^15
localparam [31:0]  LDM_SP_RAW_MAX_LQ   = 32'd32767;
localparam [15:0]  LDM_SP_RAW_MAX_LB   = 16'h7F7F;  // largest finite bfloat16
localparam integer LDM_SP_GRID_SPAN_LB = 23;       // C / 2^G below 2^23

// NOISE BLOCK (byte offsets)
localparam integer LDM_NB_BYTES       = 1048;
localparam integer LDM_NB_ALIGN       = 8;
localparam integer LDM_NB_KEY         = 0;
localparam integer LDM_NB_KEY_BYTES   = 16;
localparam integer LDM_NB_NONCE       = 16;
localparam integer LDM_NB_NONCE_BYTES = 8;
localparam integer LDM_NB_ALIAS       = 24;   // entry e at 24 + 8e
localparam integer LDM_NB_ENTRIES     = 128;
localparam integer LDM_NB_ENTRY_BYTES = 8;
localparam integer LDM_NB_REQ_BYTES   = 256;  // read requests from the block start

// ALIAS ENTRY W_e, LITTLE-ENDIAN
localparam integer LDM_NB_THRESH_LSB = 0;
localparam integer LDM_NB_THRESH_W   = 48;
localparam integer LDM_NB_ALIAS_LSB  = 48;
localparam integer LDM_NB_ALIAS_W    = 7;

// COUNTER BLOCK, FIPS-197 BYTE NUMBERS
localparam integer LDM_CB_NONCE    = 0;   // bytes 0 to 7
localparam integer LDM_CB_TABLE    = 8;
localparam integer LDM_CB_PAIR     = 12;  // bytes 12 to 15, big-endian pair number j

// SAMPLE HALF H, BIG-ENDIAN
localparam integer LDM_NS_ENTRY_LSB = 57;
localparam integer LDM_NS_ENTRY_W   = 7;
localparam integer LDM_NS_SIGN      = 56;
localparam integer LDM_NS_U_LSB     = 0;
localparam integer LDM_NS_U_W       = 48;

// MERGE
localparam integer LDM_JD_MG_FIRST    = 2;  // [22:0] first flat element
localparam integer LDM_JD_MG_COUNT    = 3;  // [20:0] element count N
localparam integer LDM_JD_MG_PACKETS  = 4;  // [20:0] packet count P
localparam integer LDM_JD_MG_PKT_BASE = 5;  // packet 0, 8-byte aligned
localparam integer LDM_JD_MG_PKT_STEP = 6;  // [15:0] slot stride, multiple of 8, at least 32
localparam integer LDM_JD_MG_ROUND    = 7;
localparam integer LDM_JD_MG_SNAP_OUT = 8;  // new snapshot row 0, table stride

// FENCE
localparam integer LDM_JD_FN_ADDR     = 2;
localparam integer LDM_JD_FN_MASK     = 3;
localparam integer LDM_JD_FN_VALUE    = 4;
localparam integer LDM_JD_FN_INTERVAL = 5;  // [23:0] cycles between reads
localparam integer LDM_JD_FN_LIMIT    = 6;  // [23:0] reads, zero for no limit

// CTRL WORD FIELDS
localparam integer LDM_CTRL_OP_LSB    = 0;
localparam integer LDM_CTRL_OP_W      = 4;
localparam integer LDM_CTRL_TABLE_LSB = 4;
localparam integer LDM_CTRL_TABLE_W   = 3;
localparam integer LDM_CTRL_IRQ       = 7;
localparam integer LDM_CTRL_POOL_LSB  = 8;
localparam integer LDM_CTRL_POOL_W    = 2;
localparam integer LDM_CTRL_FMT       = 10;  // SELECT_PACK: 0 INT8, 1 raw 16-bit
localparam integer LDM_CTRL_WAIT      = 11;  // FENCE: wait on a memory word
localparam integer LDM_CTRL_CLIP      = 12;  // SELECT_PACK row clipping
localparam integer LDM_CTRL_NOISE     = 13;  // SELECT_PACK noise
// CLIP and NOISE stay out of the mask, so the check refuses them until the
// clipping and noise path is built.
localparam [31:0]  LDM_CTRL_USED_MASK = 32'h0000_0FFF;

// STATUS WORD FIELDS
localparam integer LDM_STW_CODE_LSB = 0;
localparam integer LDM_STW_CODE_W   = 8;
localparam integer LDM_STW_OP_LSB   = 8;
localparam integer LDM_STW_DONE     = 31;

// TABLE DESCRIPTOR WORDS
localparam integer LDM_TD_BASE   = 0;
localparam integer LDM_TD_ROWS   = 1;   // [16:0] 1 to 65536
localparam integer LDM_TD_SHAPE  = 2;   // [7:0] dim, [11:8] fraction bits, [13:12] optimizer
localparam integer LDM_TD_STRIDE = 3;   // [15:0] bytes between rows
localparam integer LDM_TD_SNAP   = 4;
localparam integer LDM_TD_STATE  = 5;
localparam integer LDM_TD_LR     = 6;
localparam integer LDM_TD_EPS    = 7;
localparam integer LDM_TD_OPTCFG = 8;   // LQ optimizer shifts

localparam integer LDM_TD_DIM_LSB  = 0;
localparam integer LDM_TD_DIM_W    = 8;
localparam integer LDM_TD_FRAC_LSB = 8;
localparam integer LDM_TD_FRAC_W   = 4;
localparam integer LDM_TD_OPT_LSB  = 12;
localparam integer LDM_TD_OPT_W    = 2;

localparam [1:0] LDM_OPT_SGD     = 2'd0;
localparam [1:0] LDM_OPT_ADAGRAD = 2'd1;
