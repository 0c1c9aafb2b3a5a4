// Register offsets and fields (APB and AXI4-Lite share this map)

localparam integer LDM_RA_W = 12;  // register address bits

// OFFSETS
localparam [11:0] LDM_REG_ID         = 12'h000;
localparam [11:0] LDM_REG_BUILD      = 12'h004;
localparam [11:0] LDM_REG_CTRL       = 12'h008;
localparam [11:0] LDM_REG_STATUS     = 12'h00C;
localparam [11:0] LDM_REG_IRQ_STATUS = 12'h010;
localparam [11:0] LDM_REG_IRQ_ENABLE = 12'h014;
localparam [11:0] LDM_REG_CMD_BASE   = 12'h020;
localparam [11:0] LDM_REG_CMD_SIZE   = 12'h024;
localparam [11:0] LDM_REG_CMD_PROD   = 12'h028;
localparam [11:0] LDM_REG_CMD_CONS   = 12'h02C;
localparam [11:0] LDM_REG_TDESC_BASE = 12'h030;
localparam [11:0] LDM_REG_UPQ_BASE   = 12'h040;
localparam [11:0] LDM_REG_UPQ_SLOT   = 12'h044;
localparam [11:0] LDM_REG_UPQ_COUNT  = 12'h048;
localparam [11:0] LDM_REG_UPQ_PROD   = 12'h04C;
localparam [11:0] LDM_REG_UPQ_CONS   = 12'h050;
localparam [11:0] LDM_REG_UPQ_PADDR  = 12'h054;
localparam [11:0] LDM_REG_ERR_CODE   = 12'h060;
localparam [11:0] LDM_REG_ERR_TAG    = 12'h064;
localparam [11:0] LDM_REG_ERR_ADDR   = 12'h068;
localparam [11:0] LDM_REG_ERR_COUNT  = 12'h06C;

// CTRL
localparam integer LDM_CTRL_ENABLE = 0;
localparam integer LDM_CTRL_ABORT  = 1;  // write one, reads zero
localparam integer LDM_CTRL_RESUME = 2;  // write one, reads zero
localparam integer LDM_CTRL_FLUSH_END = 3;  // LB, write one, reads zero

// STATUS
localparam integer LDM_STAT_BUSY    = 0;
localparam integer LDM_STAT_HALTED  = 1;
localparam integer LDM_STAT_QSTOP   = 2;
localparam integer LDM_STAT_FENCE   = 3;
localparam integer LDM_STAT_SLOTS   = 4;
localparam integer LDM_STAT_FLUSH   = 5;   // LB, gradient stream being dropped
localparam integer LDM_STAT_OP_LSB  = 8;   // [11:8] running opcode

// IRQ_STATUS and IRQ_ENABLE
localparam integer LDM_IRQ_DONE  = 0;
localparam integer LDM_IRQ_ERROR = 1;

// FIELD WIDTHS
localparam integer LDM_RING_IDX_W  = 16;
localparam integer LDM_RING_LOG_W  = 4;   // log2 of the entry count
