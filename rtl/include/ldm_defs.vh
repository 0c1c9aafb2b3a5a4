// Opcodes, status codes, client numbers and build constants

// OPCODES
localparam [3:0] LDM_OP_GATHER      = 4'd1;
localparam [3:0] LDM_OP_BACKWARD    = 4'd2;
localparam [3:0] LDM_OP_UPDATE      = 4'd3;
localparam [3:0] LDM_OP_SELECT_PACK = 4'd4;
localparam [3:0] LDM_OP_FENCE       = 4'd5;
localparam [3:0] LDM_OP_MERGE       = 4'd6;

// POOLING MODES
localparam [1:0] LDM_POOL_SUM      = 2'd0;
localparam [1:0] LDM_POOL_MEAN     = 2'd1;
localparam [1:0] LDM_POOL_WEIGHTED = 2'd2;

// STATUS CODES
localparam [7:0] LDM_ST_OK             = 8'h00;
localparam [7:0] LDM_ST_BAD_OPCODE     = 8'h01;
localparam [7:0] LDM_ST_BAD_FIELD      = 8'h02;
localparam [7:0] LDM_ST_BAD_TABLE      = 8'h03;
localparam [7:0] LDM_ST_INDEX_RANGE    = 8'h04;
localparam [7:0] LDM_ST_BAG_TOO_LONG   = 8'h05;
localparam [7:0] LDM_ST_TABLE_MISMATCH = 8'h06;
localparam [7:0] LDM_ST_READ_ERROR     = 8'h07;
localparam [7:0] LDM_ST_WRITE_ERROR    = 8'h08;
localparam [7:0] LDM_ST_ABORTED        = 8'h09;
localparam [7:0] LDM_ST_FENCE_TIMEOUT  = 8'h0A;
localparam [7:0] LDM_ST_STREAM_ERROR   = 8'h0B;
localparam [7:0] LDM_ST_UNSUPPORTED    = 8'h0C;
localparam [7:0] LDM_ST_BAD_PACKET     = 8'h0D;

// MERGE REASON CODES, STATUS WORD 14
// Check pass, in the order of the checks
localparam [7:0] LDM_BP_MAGIC   = 8'h01;
localparam [7:0] LDM_BP_VERSION = 8'h02;
localparam [7:0] LDM_BP_TABLE   = 8'h03;
localparam [7:0] LDM_BP_FORMAT  = 8'h04;
localparam [7:0] LDM_BP_ROUND   = 8'h05;
localparam [7:0] LDM_BP_REGION  = 8'h06;
localparam [7:0] LDM_BP_SEQ     = 8'h07;
localparam [7:0] LDM_BP_ENTRIES = 8'h08;
localparam [7:0] LDM_BP_LENGTH  = 8'h09;
localparam [7:0] LDM_BP_SCALE   = 8'h0A;
localparam [7:0] LDM_BP_CRC     = 8'h0B;
// Merge pass
localparam [7:0] LDM_BP_DELTA   = 8'h0C;  // delta longer than three bytes
localparam [7:0] LDM_BP_PAYLOAD = 8'h0D;  // entries do not end exactly at LENGTH
localparam [7:0] LDM_BP_ORDER   = 8'h0E;  // region index not above the one before
localparam [7:0] LDM_BP_RANGE   = 8'h0F;  // region index not below N

// READ CLIENTS
localparam integer LDM_RC_CMD    = 0;  // descriptors, table descriptors, fence polls
localparam integer LDM_RC_BAG    = 1;  // offsets, indices, weights
localparam integer LDM_RC_ROW    = 2;  // gather rows
localparam integer LDM_RC_GRAD   = 3;  // pooled gradients (LQ)
localparam integer LDM_RC_OROW   = 4;  // optimizer rows
localparam integer LDM_RC_OSTATE = 5;  // optimizer state words
localparam integer LDM_RC_CUR    = 6;  // current rows
localparam integer LDM_RC_SNAP   = 7;  // snapshot rows
localparam integer LDM_RC_RES    = 8;  // residuals
localparam integer LDM_RC_DNL    = 9;  // downlink packets
localparam integer LDM_NRC       = 10;
// The noise block client is not connected yet, so LDM_NRC does not count it.
localparam integer LDM_RC_NOISE  = 10;  // SELECT_PACK noise block
localparam [7:0]   LDM_ERR_TAG_NOISE = 8'h8A;  // ERR_TAG[31:24] of a noise block read error

// WRITE CLIENTS
localparam integer LDM_WC_CMD    = 0;  // status words
localparam integer LDM_WC_POOL   = 1;  // pooled vectors (LQ)
localparam integer LDM_WC_OROW   = 2;  // optimizer rows
localparam integer LDM_WC_OSTATE = 3;  // optimizer state words
localparam integer LDM_WC_RES    = 4;  // residual-out from the delta pass
localparam integer LDM_WC_PKT    = 5;  // packets and residual corrections
localparam integer LDM_WC_UPQ    = 6;  // upload ring producer index
localparam integer LDM_WC_MTAB   = 7;  // merged table rows
localparam integer LDM_WC_MSNAP  = 8;  // SNAP_OUT rows
localparam integer LDM_NWC       = 9;

// CHANNEL WIDTHS
localparam integer LDM_AW     = 32;  // byte address
localparam integer LDM_LENW   = 9;   // request length in bytes, 1 to 256
localparam integer LDM_ITEMW  = 24;  // row, lookup, bag or element number
localparam integer LDM_CLIW   = 4;   // client number in a tag
localparam integer LDM_TAGW   = LDM_CLIW + LDM_ITEMW;
localparam integer LDM_IDW    = 3;   // memory port ID, one per reorder slot
localparam integer LDM_BLENW  = 4;   // memory port burst length minus one
localparam integer LDM_NHAZ   = 8;   // hazard entries of the write engine
localparam integer LDM_MAXREQ = 256; // largest client request in bytes

// ELEMENT FORMATS
localparam integer LDM_FMT_INT16 = 0;
localparam integer LDM_FMT_BF16  = 1;

// TABLE LIMITS
localparam integer LDM_MAX_TABLES = 8;
localparam integer LDM_MAX_ROWS   = 65536;
localparam integer LDM_MIN_DIM    = 8;
localparam integer LDM_MAX_DIM    = 128;
localparam integer LDM_MAX_BAG    = 32;

// IDENTIFICATION
localparam [31:0] LDM_ID_VALUE   = 32'h4C444D31;  // "LDM1"
localparam [7:0]  LDM_VERSION    = 8'h01;

// PACKET FORMAT
localparam [7:0] LDM_PKT_MAGIC     = 8'h4C;
localparam [7:0] LDM_PKT_VERSION   = 8'h01;
localparam integer LDM_PKT_HEADER  = 20;    // header bytes
localparam integer LDM_PKT_CRC     = 4;     // CRC bytes after the payload
localparam integer LDM_PKT_MAX_PAY = 1024;  // largest payload
localparam integer LDM_PKT_MAX_ENT = 512;   // most entries in a packet
