#ifndef LDM_REGS_H
#define LDM_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define LDM_REG_ID          0x000u
#define LDM_REG_BUILD       0x004u
#define LDM_REG_CTRL        0x008u
#define LDM_REG_STATUS      0x00Cu
#define LDM_REG_IRQ_STATUS  0x010u
#define LDM_REG_IRQ_ENABLE  0x014u
#define LDM_REG_CMD_BASE    0x020u
#define LDM_REG_CMD_SIZE    0x024u
#define LDM_REG_CMD_PROD    0x028u
#define LDM_REG_CMD_CONS    0x02Cu
#define LDM_REG_TDESC_BASE  0x030u
#define LDM_REG_UPQ_BASE    0x040u
#define LDM_REG_UPQ_SLOT    0x044u
#define LDM_REG_UPQ_COUNT   0x048u
#define LDM_REG_UPQ_PROD    0x04Cu
#define LDM_REG_UPQ_CONS    0x050u
#define LDM_REG_UPQ_PADDR   0x054u
#define LDM_REG_ERR_CODE    0x060u
#define LDM_REG_ERR_TAG     0x064u
#define LDM_REG_ERR_ADDR    0x068u
#define LDM_REG_ERR_COUNT   0x06Cu

#define LDM_ID_VALUE        0x4C444D31u

/* BUILD */
#define LDM_BUILD_LB            (1u << 0)
#define LDM_BUILD_LANES_SHIFT   4
#define LDM_BUILD_LANES_MASK    (0xFu << 4)
#define LDM_BUILD_BUS_SHIFT     8
#define LDM_BUILD_BUS_MASK      (0xFFu << 8)
#define LDM_BUILD_VER_SHIFT     16
#define LDM_BUILD_VER_MASK      (0xFFu << 16)

/* CTRL */
#define LDM_CTRL_ENABLE     (1u << 0)
#define LDM_CTRL_ABORT      (1u << 1)   /* write one, reads zero */
#define LDM_CTRL_RESUME     (1u << 2)   /* write one, reads zero */
#define LDM_CTRL_FLUSH_END  (1u << 3)   /* LB, write one, reads zero */

/* STATUS */
#define LDM_STATUS_BUSY     (1u << 0)
#define LDM_STATUS_HALTED   (1u << 1)
#define LDM_STATUS_QSTOP    (1u << 2)
#define LDM_STATUS_FENCE    (1u << 3)
#define LDM_STATUS_SLOTS    (1u << 4)
#define LDM_STATUS_FLUSH    (1u << 5)   /* LB, always zero in LQ */
#define LDM_STATUS_OP_SHIFT 8
#define LDM_STATUS_OP_MASK  (0xFu << 8)

/* IRQ_STATUS AND IRQ_ENABLE */
#define LDM_IRQ_DONE        (1u << 0)
#define LDM_IRQ_ERROR       (1u << 1)

/* RING AND UPLOAD QUEUE FIELDS */
#define LDM_CMD_BASE_MASK   0xFFFFFFC0u
#define LDM_CMD_SIZE_MASK   0xFu
#define LDM_CMD_INDEX_MASK  0xFFFFu
#define LDM_TDESC_BASE_MASK 0xFFFFFFC0u
#define LDM_UPQ_BASE_MASK   0xFFFFFFF8u
#define LDM_UPQ_SLOT_MASK   0x00001FF8u
#define LDM_UPQ_COUNT_MASK  0xFu
#define LDM_UPQ_INDEX_MASK  0xFFFFu
#define LDM_UPQ_PADDR_MASK  0xFFFFFFFCu

/* ERR_CODE */
#define LDM_ERR_CODE_MASK       0xFFu
#define LDM_ERR_OP_SHIFT        8
#define LDM_ERR_OP_MASK         (0xFu << 8)
#define LDM_ERR_INDEX_SHIFT     16
#define LDM_ERR_INDEX_MASK      (0xFFFFu << 16)

/* ERR_TAG */
#define LDM_ERR_TAG_BUS         (1u << 31)
#define LDM_ERR_TAG_WRITE       (1u << 30)
#define LDM_ERR_TAG_CLIENT_SHIFT 24
#define LDM_ERR_TAG_CLIENT_MASK (0xFu << 24)
#define LDM_ERR_TAG_ITEM_MASK   0x00FFFFFFu

#define LDM_ERR_COUNT_MASK      0xFFFFu

/* OPCODES */
#define LDM_OP_GATHER       1u
#define LDM_OP_BACKWARD     2u
#define LDM_OP_UPDATE       3u
#define LDM_OP_SELECT_PACK  4u
#define LDM_OP_FENCE        5u
#define LDM_OP_MERGE        6u

/* POOLING MODES */
#define LDM_POOL_SUM        0u
#define LDM_POOL_MEAN       1u
#define LDM_POOL_WEIGHTED   2u

/* STATUS CODES */
#define LDM_ST_OK               0x00u
#define LDM_ST_BAD_OPCODE       0x01u
#define LDM_ST_BAD_FIELD        0x02u
#define LDM_ST_BAD_TABLE        0x03u
#define LDM_ST_INDEX_RANGE      0x04u
#define LDM_ST_BAG_TOO_LONG     0x05u
#define LDM_ST_TABLE_MISMATCH   0x06u
#define LDM_ST_READ_ERROR       0x07u
#define LDM_ST_WRITE_ERROR      0x08u
#define LDM_ST_ABORTED          0x09u
#define LDM_ST_FENCE_TIMEOUT    0x0Au
#define LDM_ST_STREAM_ERROR     0x0Bu
#define LDM_ST_UNSUPPORTED      0x0Cu
#define LDM_ST_BAD_PACKET       0x0Du

/* CLIENTS IN ERR_TAG */
#define LDM_RC_CMD      0u  /* descriptors and FENCE polls */
#define LDM_RC_BAG      1u  /* offsets, indices and weights */
#define LDM_RC_ROW      2u  /* gather rows */
#define LDM_RC_GRAD     3u  /* pooled gradients (LQ) */
#define LDM_RC_OROW     4u  /* optimizer rows */
#define LDM_RC_OSTATE   5u  /* optimizer state words */
#define LDM_RC_CUR      6u  /* current rows */
#define LDM_RC_SNAP     7u  /* snapshot rows */
#define LDM_RC_RES      8u  /* residuals */
#define LDM_RC_DNL      9u  /* downlink packets */
#define LDM_RC_NOISE    10u /* SELECT_PACK noise block */

#define LDM_WC_CMD      0u  /* status blocks */
#define LDM_WC_POOL     1u  /* pooled vectors (LQ) */
#define LDM_WC_OROW     2u  /* optimizer rows */
#define LDM_WC_OSTATE   3u  /* optimizer state words */
#define LDM_WC_RES      4u  /* residual-out, delta pass */
#define LDM_WC_PKT      5u  /* packets and residual corrections */
#define LDM_WC_UPQ      6u  /* upload ring producer index */
#define LDM_WC_MTAB     7u  /* merged table rows */
#define LDM_WC_MSNAP    8u  /* SNAP_OUT rows */

/* JOB DESCRIPTOR */
#define LDM_DESC_WORDS  16
#define LDM_DESC_BYTES  64

#define LDM_JD_CTRL     0
#define LDM_JD_USER     1
#define LDM_JD_ITEM     12
#define LDM_JD_COUNT    13
#define LDM_JD_LOOKUP   14
#define LDM_JD_STATUS   15

/* Control word */
#define LDM_CTRL_OP_MASK        0xFu
#define LDM_CTRL_TABLE_SHIFT    4
#define LDM_CTRL_TABLE_MASK     (0x7u << 4)
#define LDM_CTRL_IRQ            (1u << 7)
#define LDM_CTRL_POOL_SHIFT     8
#define LDM_CTRL_POOL_MASK      (0x3u << 8)
#define LDM_CTRL_FMT_RAW        (1u << 10)
#define LDM_CTRL_WAIT           (1u << 11)
#define LDM_CTRL_CLIP           (1u << 12)  /* SELECT_PACK, refused with BAD_FIELD until built */
#define LDM_CTRL_NOISE          (1u << 13)  /* SELECT_PACK, refused with BAD_FIELD until built */
#define LDM_CTRL_RESERVED_MASK  0xFFFFC000u

/* GATHER and BACKWARD words */
#define LDM_JD_BAGS     2   /* [15:0] bag count B */
#define LDM_JD_START    3   /* [15:0] first bag, [20:16] first lookup (BACKWARD) */
#define LDM_JD_OFFSETS  4
#define LDM_JD_INDICES  5
#define LDM_JD_WEIGHTS  6
#define LDM_JD_POOLED   7
#define LDM_JD_SEED     8

#define LDM_START_BAG_MASK      0xFFFFu
#define LDM_START_LOOKUP_SHIFT  16
#define LDM_START_LOOKUP_MASK   (0x1Fu << 16)

/* SELECT_PACK words */
#define LDM_JD_SP_FIRST     2   /* [22:0] first flat element */
#define LDM_JD_SP_COUNT     3   /* [20:0] element count N */
#define LDM_JD_SP_K         4   /* [14:0] k */
#define LDM_JD_SP_RES_IN    5
#define LDM_JD_SP_RES_OUT   6
#define LDM_JD_SP_ROUND     7
#define LDM_JD_SP_PAYLOAD   8   /* [10:0] payload bytes, 64 to 1024 */

#define LDM_SP_FIRST_MASK   0x007FFFFFu
#define LDM_SP_COUNT_MASK   0x001FFFFFu
#define LDM_SP_K_MASK       0x00007FFFu
#define LDM_SP_PAYLOAD_MASK 0x000007FFu
#define LDM_SP_COUNT_MAX    (1u << 20)
#define LDM_SP_K_MAX        16384u
#define LDM_SP_PAYLOAD_MIN  64u
#define LDM_SP_PAYLOAD_MAX  1024u
#define LDM_SP_SLOT_EXTRA   24u     /* UPQ_SLOT must hold header, payload and CRC */

/* SELECT_PACK option words (CLIP and NOISE) */
#define LDM_JD_SP_CLIP_NORM     9   /* C: LQ unsigned, LB binary32 */
#define LDM_JD_SP_NOISE_BLOCK   10  /* noise block, 8-byte aligned */
#define LDM_JD_SP_GRID          11  /* G: LQ 0 to 24, LB -126 to 127 */

#define LDM_SP_GRID_MAX_LQ      24
#define LDM_SP_GRID_MIN_LB      (-126)
#define LDM_SP_GRID_MAX_LB      127
#define LDM_SP_NOISE_MAG        128u        /* C + 128 * 2^G must stay sendable */
#define LDM_SP_INT8_MAX_MAG     4161536u    /* 127 * 2^15 */
#define LDM_SP_RAW_MAX_LQ       32767u
#define LDM_SP_RAW_MAX_LB       0x7F7Fu     /* largest finite bfloat16 */
#define LDM_SP_GRID_SPAN_LB     23          /* LB: C / 2^G below 2^23 */

/* Noise block */
#define LDM_NB_BYTES        1048u
#define LDM_NB_ALIGN        8u
#define LDM_NB_KEY          0u
#define LDM_NB_KEY_BYTES    16u
#define LDM_NB_NONCE        16u
#define LDM_NB_NONCE_BYTES  8u
#define LDM_NB_ALIAS        24u     /* entry e at 24 + 8 * e */
#define LDM_NB_ENTRIES      128u
#define LDM_NB_ENTRY_BYTES  8u
#define LDM_NB_THRESH_MASK  0x0000FFFFFFFFFFFFull   /* T_e = W_e[47:0] */
#define LDM_NB_ALIAS_SHIFT  48
#define LDM_NB_ALIAS_MASK   (0x7Full << 48)         /* A_e = W_e[54:48] */

/* Counter block bytes and sample fields of a big-endian output half H */
#define LDM_CB_NONCE        0   /* bytes 0 to 7 */
#define LDM_CB_TABLE        8
#define LDM_CB_PAIR         12  /* bytes 12 to 15, pair number j, big-endian */
#define LDM_NS_ENTRY_SHIFT  57  /* e = H[63:57] */
#define LDM_NS_SIGN_SHIFT   56  /* s = H[56] */
#define LDM_NS_U_MASK       0x0000FFFFFFFFFFFFull   /* u = H[47:0] */

/* SELECT_PACK status word 14 */
#define LDM_SP_NAN_MASK     0x001FFFFFu
#define LDM_SP_PASSES_SHIFT 24
#define LDM_SP_PASSES_MASK  (0x7u << 24)

/* MERGE words */
#define LDM_JD_MG_FIRST     2   /* [22:0] first flat element */
#define LDM_JD_MG_COUNT     3   /* [20:0] element count N */
#define LDM_JD_MG_PACKETS   4   /* [20:0] packet count P */
#define LDM_JD_MG_PKT_BASE  5   /* slot 0, 8-byte aligned */
#define LDM_JD_MG_PKT_STEP  6   /* [15:0] slot stride, multiple of 8, at least 32 */
#define LDM_JD_MG_ROUND     7
#define LDM_JD_MG_SNAP_OUT  8   /* new snapshot row 0, table stride */

#define LDM_MG_FIRST_MASK   0x007FFFFFu
#define LDM_MG_COUNT_MASK   0x001FFFFFu
#define LDM_MG_PACKETS_MASK 0x001FFFFFu
#define LDM_MG_STEP_MASK    0x0000FFFFu
#define LDM_MG_COUNT_MAX    (1u << 20)
#define LDM_MG_PACKETS_MAX  (1u << 20)
#define LDM_MG_STEP_MIN     32u
#define LDM_MG_READ_MAX     1048u   /* bytes of a slot that each pass reads at most */

/* MERGE reason codes in status word 14 (BAD_PACKET) */
#define LDM_BP_MAGIC        0x01u
#define LDM_BP_VERSION      0x02u
#define LDM_BP_TABLE        0x03u
#define LDM_BP_FORMAT       0x04u
#define LDM_BP_ROUND        0x05u
#define LDM_BP_REGION       0x06u
#define LDM_BP_SEQ          0x07u
#define LDM_BP_ENTRIES      0x08u
#define LDM_BP_LENGTH       0x09u
#define LDM_BP_SCALE        0x0Au
#define LDM_BP_CRC          0x0Bu
#define LDM_BP_DELTA        0x0Cu
#define LDM_BP_PAYLOAD      0x0Du
#define LDM_BP_ORDER        0x0Eu
#define LDM_BP_RANGE        0x0Fu

/* FENCE words */
#define LDM_JD_FN_ADDR      2
#define LDM_JD_FN_MASK      3
#define LDM_JD_FN_VALUE     4
#define LDM_JD_FN_INTERVAL  5   /* [23:0] cycles between reads */
#define LDM_JD_FN_LIMIT     6   /* [23:0] reads, zero for no limit */
#define LDM_FN_COUNT_MASK   0x00FFFFFFu

/* Status word (descriptor word 15) */
#define LDM_STW_CODE_MASK   0xFFu
#define LDM_STW_OP_SHIFT    8
#define LDM_STW_OP_MASK     (0xFu << 8)
#define LDM_STW_DONE        (1u << 31)

/* TABLE DESCRIPTOR */
#define LDM_TD_BASE     0
#define LDM_TD_ROWS     1   /* [16:0] 1 to 65,536 */
#define LDM_TD_SHAPE    2
#define LDM_TD_STRIDE   3   /* [15:0] bytes between rows */
#define LDM_TD_SNAP     4
#define LDM_TD_STATE    5
#define LDM_TD_LR       6
#define LDM_TD_EPS      7
#define LDM_TD_OPTCFG   8

#define LDM_TD_ROWS_MASK    0x1FFFFu
#define LDM_TD_DIM_MASK     0xFFu
#define LDM_TD_FRAC_SHIFT   8
#define LDM_TD_FRAC_MASK    (0xFu << 8)
#define LDM_TD_OPT_SHIFT    12
#define LDM_TD_OPT_MASK     (0x3u << 12)
#define LDM_TD_STRIDE_MASK  0xFFFFu

#define LDM_OPT_SGD         0u
#define LDM_OPT_ADAGRAD     1u

#define LDM_MAX_TABLES  8
#define LDM_MIN_DIM     8
#define LDM_MAX_DIM     128
#define LDM_MAX_BAG     32

struct ldm_desc {
    uint32_t word[LDM_DESC_WORDS];
};

struct ldm_tdesc {
    uint32_t word[LDM_DESC_WORDS];
};

#endif
