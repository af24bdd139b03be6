/* Erromango allreduce engine: register map, command, completion and header layouts */
#ifndef ERM_REGS_H
#define ERM_REGS_H

#include <stdint.h>

/* global registers */
#define ERM_REG_ID              0x0000u /* RO, reads ERM_ID_VALUE */
#define ERM_REG_BUILD           0x0004u /* RO, bit 0 set in the AI build */
#define ERM_REG_STATUS          0x0008u /* RO */
#define ERM_REG_CONTROL         0x000Cu /* RW */
#define ERM_REG_WATCHDOG_LIMIT  0x0010u /* RW, bits 31:0, cycles without progress, 0 disables */
#define ERM_REG_DRAIN_QUIET     0x0014u /* RW, bits 31:0, cycles */
#define ERM_REG_RETRY_HOLDOFF   0x0018u /* RW, bits 15:0, cycles */
#define ERM_REG_COMM_ID         0x0020u /* RW, bits 9:0 */
#define ERM_REG_COMM_CMD        0x0024u /* WO, bits 1:0 */
#define ERM_REG_COMM_STATUS     0x0028u /* RO */
#define ERM_REG_STAGE_NRANKS    0x0030u /* RW, bits 12:0, 1 to 4096 */
#define ERM_REG_STAGE_RANK      0x0034u /* RW, bits 11:0 */
#define ERM_REG_STAGE_CHUNK     0x0038u /* RW, bits 2:0, chunk bytes = 1024 << code */
#define ERM_REG_STAGE_WINDOW    0x003Cu /* RW, bits 5:0, 2 to 32 buffers */
#define ERM_REG_STAGE_HD_THRESH 0x0040u /* RW, bits 31:0, bytes */
#define ERM_REG_STAGE_QUOTA     0x0044u /* RW, bits 6:0, pool blocks of 1 KiB */
#define ERM_REG_STAGE_HANDLE(i) (0x0048u + 4u * ((i) >> 1)) /* handle 2k in 15:0, 2k+1 in 31:16 */
#define ERM_REG_CNT_SEL         0x0080u /* RW, communicator in 9:0, counter in 19:16 */
#define ERM_REG_CNT_DATA        0x0084u /* RO, value of the selected counter */
#define ERM_REG_FREE_COUNT      0x0090u /* RO, free pages in 8:0, free pool blocks in 22:16 */
#define ERM_REG_HOST_ERR_STATUS 0x00A0u /* RW, first host memory error, any write clears */
#define ERM_REG_HOST_ERR_ADDR_LO 0x00A4u /* RO, burst address bits 31:0 */
#define ERM_REG_HOST_ERR_ADDR_HI 0x00A8u /* RO, burst address bits 63:32 */
#define ERM_REG_HOST_ERR_COUNT  0x00ACu /* RO, bursts answered with an error */
#define ERM_REG_CPL_DROP_COUNT  0x00B0u /* RO, completions dropped by queues in error */

/* ERM_REG_STATUS fields */
#define ERM_STATUS_INIT_DONE    (1u << 0)
#define ERM_STATUS_IDLE         (1u << 1)
#define ERM_STATUS_QUIESCED     (1u << 2)
#define ERM_STATUS_COMM_BUSY    (1u << 3)
#define ERM_STATUS_HOST_ERROR   (1u << 4)
#define ERM_STATUS_LIVE_SHIFT   8u
#define ERM_STATUS_LIVE_MASK    0x7Fu

/* ERM_REG_FREE_COUNT fields */
#define ERM_FREE_PAGES_SHIFT    0u
#define ERM_FREE_PAGES_MASK     0x1FFu
#define ERM_FREE_BLOCKS_SHIFT   16u
#define ERM_FREE_BLOCKS_MASK    0x7Fu

/* ERM_REG_HOST_ERR_STATUS fields */
#define ERM_HOST_ERR_VALID      (1u << 0)
#define ERM_HOST_ERR_WRITE      (1u << 1)
#define ERM_HOST_ERR_DECERR     (1u << 2)
#define ERM_HOST_ERR_MORE       (1u << 3)
#define ERM_HOST_ERR_CLIENT_SHIFT 4u
#define ERM_HOST_ERR_CLIENT_MASK  0x7u
#define ERM_HOST_ERR_INDEX_SHIFT  8u
#define ERM_HOST_ERR_INDEX_MASK   0xFu

/* HOST_ERR_STATUS clients */
#define ERM_ERR_CLIENT_FETCH    0u
#define ERM_ERR_CLIENT_LOAD     1u
#define ERM_ERR_CLIENT_SEND     2u
#define ERM_ERR_CLIENT_WB       3u
#define ERM_ERR_CLIENT_HOSTWR   4u
#define ERM_ERR_CLIENT_CPL      5u

/* ERM_REG_CONTROL fields */
#define ERM_CONTROL_QUIESCE     (1u << 0)

/* ERM_REG_COMM_CMD operations */
#define ERM_COMM_CMD_SHADOW     1u
#define ERM_COMM_CMD_DESTROY    2u

/* ERM_REG_COMM_STATUS fields */
#define ERM_COMM_STATUS_BUSY    (1u << 0)
#define ERM_COMM_STATUS_ERROR   (1u << 1)

/* submission rings, 16 of them */
#define ERM_SQ_BASE(r)          (0x1000u + 0x20u * (r))
#define ERM_SQ_BASE_LO          0x00u /* RW, 64-byte aligned */
#define ERM_SQ_BASE_HI          0x04u /* RW */
#define ERM_SQ_SIZE             0x08u /* RW, log2 of entries, 1 to 16 */
#define ERM_SQ_WEIGHT           0x0Cu /* RW, bits 7:0, 0 counts as 1 */
#define ERM_SQ_CTRL             0x10u /* RW, bit 0 enable */
#define ERM_SQ_TAIL             0x14u /* RW doorbell, bits 15:0 */
#define ERM_SQ_HEAD             0x18u /* RO, bits 15:0 */
#define ERM_SQ_STATUS           0x1Cu /* RO, bit 0 error, cleared by writing 1 to SQ_CTRL */

/* completion queues, 16 of them */
#define ERM_CQ_BASE(q)          (0x2000u + 0x20u * (q))
#define ERM_CQ_BASE_LO          0x00u /* RW, 16-byte aligned */
#define ERM_CQ_BASE_HI          0x04u /* RW */
#define ERM_CQ_SIZE             0x08u /* RW, log2 of entries, 1 to 16 */
#define ERM_CQ_MOD              0x0Cu /* RW, count in 7:0, timer cycles in 31:16 */
#define ERM_CQ_CTRL             0x10u /* RW, bit 0 enable, bit 1 interrupt enable */
#define ERM_CQ_HEAD             0x14u /* RW doorbell, bits 15:0 */
#define ERM_CQ_TAIL             0x18u /* RO, bits 15:0 */
#define ERM_CQ_STATUS           0x1Cu /* RO, bit 0 error, cleared by disabling the queue */

#define ERM_RING_CTRL_ENABLE    (1u << 0)
#define ERM_CQ_CTRL_IRQ_ENABLE  (1u << 1)
#define ERM_SQ_STATUS_ERROR     (1u << 0)
#define ERM_CQ_STATUS_ERROR     (1u << 0)

#define ERM_ID_VALUE            0x45524D01u

/* command opcodes */
#define ERM_OPC_NOP             0x00u
#define ERM_OPC_ALLREDUCE       0x01u
#define ERM_OPC_BARRIER         0x02u
#define ERM_OPC_COMMIT          0x03u

/* datatypes */
#define ERM_DT_FP64             0x0u
#define ERM_DT_FP32             0x1u
#define ERM_DT_FP16             0x2u
#define ERM_DT_BF16             0x3u
#define ERM_DT_INT32            0x4u
#define ERM_DT_UINT32           0x5u
#define ERM_DT_INT64            0x6u
#define ERM_DT_UINT64           0x7u

/* operations */
#define ERM_OP_SUM              0x0u
#define ERM_OP_MIN              0x1u
#define ERM_OP_MAX              0x2u
#define ERM_OP_BAND             0x3u
#define ERM_OP_BOR              0x4u
#define ERM_OP_BXOR             0x5u
#define ERM_OP_LAND             0x6u
#define ERM_OP_LOR              0x7u
#define ERM_OP_LXOR             0x8u
#define ERM_OP_MINLOC           0x9u
#define ERM_OP_MAXLOC           0xAu

/* completion status */
#define ERM_ST_OK               0x00u
#define ERM_ST_UNSUPPORTED      0x01u
#define ERM_ST_BAD_COMMAND      0x02u
#define ERM_ST_INVALID_COMM     0x03u
#define ERM_ST_GEN_BUSY         0x04u
#define ERM_ST_ABORT_DESTROY    0x05u
#define ERM_ST_ABORT_WATCHDOG   0x06u
#define ERM_ST_PEER_ABORT       0x07u
#define ERM_ST_MISMATCH         0x08u
#define ERM_ST_HOST_ERROR       0x09u

/* counters: 0 to 7 per communicator, 8 to 11 global */
#define ERM_CNT_STALE_DROP      0u
#define ERM_CNT_DUPLICATE       1u
#define ERM_CNT_RETRY_SENT      2u
#define ERM_CNT_RETRY_RCVD      3u
#define ERM_CNT_POOL_ADMIT      4u
#define ERM_CNT_COMPLETION      5u
#define ERM_CNT_ABORT           6u
#define ERM_CNT_SEQ_DROP        7u
#define ERM_CNT_INVALID_COMM    8u
#define ERM_CNT_MALFORMED       9u
#define ERM_CNT_POOL_FULL       10u
#define ERM_CNT_EARLY_ABORT_DROP 11u

/* packet types */
#define ERM_PKT_DATA            0x01u
#define ERM_PKT_RETRY           0x02u
#define ERM_PKT_ABORT           0x03u

/* 64-byte command, little-endian */
struct erm_cmd {
    uint8_t  opcode;
    uint8_t  dtype_op;   /* datatype in 3:0, operation in 7:4 */
    uint8_t  flags;      /* bit 0 flush to zero */
    uint8_t  cq;         /* completion queue in 3:0 */
    uint16_t comm;       /* 9:0 */
    uint8_t  new_gen;    /* COMMIT only */
    uint8_t  reserved0;
    uint32_t length;     /* bytes */
    uint32_t reserved1;
    uint64_t src_addr;
    uint64_t dst_addr;
    uint64_t user_tag;
    uint8_t  reserved2[24];
};

/* 16-byte completion entry, little-endian */
struct erm_cpl {
    uint64_t user_tag;
    uint16_t seq;
    uint8_t  status;
    uint8_t  gen;
    uint16_t sq_head;
    uint8_t  ring;       /* 3:0 */
    uint8_t  phase;      /* bit 7 */
};

/* packet header, the first bytes of the 128-byte header beat */
struct erm_hdr {
    uint8_t  type;
    uint8_t  flags;      /* bit 0 resend, bit 1 flush to zero */
    uint16_t comm;       /* 9:0 */
    uint8_t  gen;
    uint8_t  step;       /* 5:0 */
    uint16_t seq;
    uint16_t chunk;
    uint8_t  dtype_op;   /* datatype in 3:0, operation in 7:4 */
    uint8_t  reason;     /* abort packets: status of the abort */
    uint16_t src_rank;   /* 11:0 */
    uint32_t payload_bytes;
} __attribute__((packed));

#endif
