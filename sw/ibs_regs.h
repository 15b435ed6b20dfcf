/* Ironbridge-Sort registers and memory formats */

#ifndef IBS_REGS_H
#define IBS_REGS_H

#include <stdint.h>

/* Register offsets on the AXI4-Lite port */
#define IBS_REG_ID              0x000u
#define IBS_REG_CONFIG          0x004u
#define IBS_REG_CTRL            0x008u
#define IBS_REG_STATUS          0x00Cu
#define IBS_REG_IRQ_STATUS      0x010u
#define IBS_REG_IRQ_ENABLE      0x014u
#define IBS_REG_TIMEOUT         0x018u
#define IBS_REG_SQ_BASE_LO      0x020u
#define IBS_REG_SQ_BASE_HI      0x024u
#define IBS_REG_SQ_SIZE         0x028u
#define IBS_REG_SQ_HEAD         0x02Cu
#define IBS_REG_SQ_TAIL         0x030u
#define IBS_REG_CQ_BASE_LO      0x040u
#define IBS_REG_CQ_BASE_HI      0x044u
#define IBS_REG_CQ_SIZE         0x048u
#define IBS_REG_CQ_HEAD         0x04Cu
#define IBS_REG_CQ_TAIL         0x050u
#define IBS_REG_EQ_BASE_LO      0x060u
#define IBS_REG_EQ_BASE_HI      0x064u
#define IBS_REG_EQ_SIZE         0x068u
#define IBS_REG_EQ_HEAD         0x06Cu
#define IBS_REG_EQ_TAIL         0x070u
#define IBS_REG_CKPT_INFO       0x080u
#define IBS_REG_RF_STATUS       0x084u

/* Error counters, cleared by any write */
#define IBS_REG_ECC_PAY_CORR    0x100u
#define IBS_REG_ECC_PAY_UNCORR  0x104u
#define IBS_REG_ECC_KEY_CORR    0x108u
#define IBS_REG_ECC_KEY_UNCORR  0x10Cu
#define IBS_REG_RD_RETRY        0x110u
#define IBS_REG_RD_SLVERR       0x114u
#define IBS_REG_RD_DECERR       0x118u
#define IBS_REG_RD_TIMEOUT      0x11Cu
#define IBS_REG_RD_STRAY        0x120u
#define IBS_REG_WR_ERR          0x124u
#define IBS_REG_WR_TIMEOUT      0x128u
#define IBS_REG_WR_STRAY        0x12Cu
#define IBS_REG_IN_ORDER        0x130u
#define IBS_REG_OUT_ORDER       0x134u
#define IBS_REG_ERR_DROPPED     0x138u
#define IBS_REG_STATE_CORR      0x13Cu
#define IBS_REG_STATE_UNCORR    0x140u
#define IBS_REG_TREE_PARITY     0x144u
#define IBS_REG_CKPT_CORR       0x148u
#define IBS_REG_CKPT_UNCORR     0x14Cu
#define IBS_REG_TREE_TABLE      0x150u
#define IBS_REG_FREE_CORR       0x154u
#define IBS_REG_ORDER_CORR      0x158u
#define IBS_REG_OUT_CORR        0x15Cu
#define IBS_REG_OFFSET_CORR     0x160u

/* Performance counters, cleared by any write */
#define IBS_REG_JOBS_DONE       0x180u
#define IBS_REG_JOBS_FAILED     0x184u
#define IBS_REG_BUSY_CYCLES_LO  0x188u
#define IBS_REG_BUSY_CYCLES_HI  0x18Cu
#define IBS_REG_OUT_ENTRIES_LO  0x190u
#define IBS_REG_OUT_ENTRIES_HI  0x194u
#define IBS_REG_PRED_HOLD       0x198u
#define IBS_REG_RD_BEATS        0x19Cu
#define IBS_REG_FIRST_WRITE     0x1A0u
#define IBS_REG_TREE_DEFER      0x1A4u
#define IBS_REG_CKPT_WRITTEN    0x1A8u
#define IBS_REG_CKPT_CYCLES     0x1ACu
#define IBS_REG_RF_TILES        0x1B0u

/* Register values and fields */
#define IBS_ID_VALUE            0x49425331u

#define IBS_CONFIG_LEVELS(v)        ((v) & 0xFu)
#define IBS_CONFIG_DEEP_LEVELS(v)   (((v) >> 4) & 0xFu)
#define IBS_CONFIG_KEY_W(v)         (((v) >> 8) & 0xFFu)
#define IBS_CONFIG_AXI_ID_W(v)      (((v) >> 16) & 0xFFu)

#define IBS_CTRL_ENABLE             (1u << 0)
#define IBS_CTRL_ABORT              (1u << 1)
#define IBS_CTRL_PREEMPT            (1u << 2)

#define IBS_STATUS_BUSY             (1u << 0)
#define IBS_STATUS_DRAINING         (1u << 1)
#define IBS_STATUS_CQ_FULL_WAIT     (1u << 2)
#define IBS_STATUS_WR_IDS_RETIRED   (1u << 3)
#define IBS_STATUS_OPCODE(v)        (((v) >> 8) & 0xFFu)
#define IBS_STATUS_TAG(v)           (((v) >> 16) & 0xFFFFu)

#define IBS_CKPT_INFO_WRITTEN       (1u << 0)
#define IBS_CKPT_INFO_STANDS        (1u << 1)
#define IBS_CKPT_INFO_LOADING       (1u << 2)
#define IBS_CKPT_INFO_WRITING       (1u << 3)

#define IBS_RF_STATUS_ACTIVE        (1u << 0)
#define IBS_RF_STATUS_TILES(v)      (((v) >> 16) & 0xFFFFu)

#define IBS_IRQ_CQ                  (1u << 0)
#define IBS_IRQ_EQ                  (1u << 1)
#define IBS_IRQ_EQ_DROP             (1u << 2)

#define IBS_TIMEOUT_RESET           0x00100000u
#define IBS_RING_BASE_LO_MASK       0xFFFFFFC0u
#define IBS_RING_BASE_HI_MASK       0x0000FFFFu
#define IBS_RING_SIZE_MASK          0xFu
#define IBS_RING_INDEX_MASK         0xFFFFu
#define IBS_RING_SLOT_BYTES         64u

/* Job opcodes */
#define IBS_OP_MERGE                1u
#define IBS_OP_RUNFORM              2u
#define IBS_OP_RESUME               3u

/* Entry sizes */
#define IBS_ESZ_16                  0u
#define IBS_ESZ_32                  1u
#define IBS_ESZ_64                  2u

/* Key column descriptor */
#define IBS_COL_OFFSET(v)           ((uint32_t)(v) & 0x3Fu)
#define IBS_COL_TYPE(v)             (((uint32_t)(v) & 0x7u) << 6)
#define IBS_COL_WIDTH(bytes)        ((((uint32_t)(bytes) - 1u) & 0x7u) << 9)
#define IBS_COL_DESC                (1u << 12)
#define IBS_COL_NULL_EN             (1u << 13)
#define IBS_COL_NULLS_LAST          (1u << 14)
#define IBS_COL_NULL_OFFSET(v)      (((uint32_t)(v) & 0x3Fu) << 15)
#define IBS_COL_NULL_BIT(v)         (((uint32_t)(v) & 0x7u) << 21)

#define IBS_COL_UINT                0u
#define IBS_COL_SINT                1u
#define IBS_COL_F32                 2u
#define IBS_COL_F64                 3u
#define IBS_COL_BYTES               4u

/* Record status */
#define IBS_ST_GOOD                 0u
#define IBS_ST_FAILED               1u
#define IBS_ST_ABORTED              2u
#define IBS_ST_PREEMPTED            3u

/* Record flags */
#define IBS_REC_CKPT_WRITTEN        (1u << 0)
#define IBS_REC_CKPT_STANDS         (1u << 1)

/* Units */
#define IBS_UNIT_NONE               0u
#define IBS_UNIT_JOB                1u
#define IBS_UNIT_READ               2u
#define IBS_UNIT_STAGING            3u
#define IBS_UNIT_TREE               4u
#define IBS_UNIT_OUT                5u
#define IBS_UNIT_WRITE              6u
#define IBS_UNIT_INTEGRITY          7u
#define IBS_UNIT_CKPT               8u
#define IBS_UNIT_RUNFORM            9u
#define IBS_UNIT_CSR                10u

/* Error codes */
#define IBS_ERR_NONE                0x00u
#define IBS_ERR_DESC_BAD            0x01u
#define IBS_ERR_RUN_BAD             0x02u
#define IBS_ERR_CKPT_BAD            0x03u
#define IBS_ERR_UNSUPPORTED         0x04u
#define IBS_ERR_ABORTED             0x05u
#define IBS_ERR_PREEMPTED           0x06u
#define IBS_ERR_RD_SLVERR           0x10u
#define IBS_ERR_RD_DECERR           0x11u
#define IBS_ERR_RD_TIMEOUT          0x12u
#define IBS_ERR_STATE_ECC           0x13u
#define IBS_ERR_PAY_ECC             0x20u
#define IBS_ERR_KEY_ECC             0x21u
#define IBS_ERR_FREE_ECC            0x22u
#define IBS_ERR_LINE_LOST           0x23u
#define IBS_ERR_FCST_PARITY         0x24u
#define IBS_ERR_FCST_PICK           0x25u
#define IBS_ERR_TREE_PARITY         0x30u
#define IBS_ERR_TREE_TABLE          0x31u
#define IBS_ERR_WR_RESP             0x40u
#define IBS_ERR_WR_TIMEOUT          0x41u
#define IBS_ERR_IN_ORDER            0x50u
#define IBS_ERR_OUT_ORDER           0x51u
#define IBS_ERR_COUNT               0x52u
#define IBS_ERR_CHECKSUM            0x53u
#define IBS_ERR_ORDER_ECC           0x54u
#define IBS_ERR_OUT_ECC             0x55u
#define IBS_ERR_OFFSET_ECC          0x56u
#define IBS_ERR_CKPT_ECC            0x60u
#define IBS_ERR_RF_ECC              0x70u

/* Checkpoint area */
#define IBS_CKPT_MAGIC              0x49425343u
#define IBS_CKPT_HDR_BYTES          256u
#define IBS_CKPT_VALID              (1u << 0)
#define IBS_CKPT_LAST_PAIR          (1u << 1)

/* Memory formats, little-endian and packed as laid out in memory */
struct ibs_desc {
    uint8_t opcode;
    uint8_t entry_size;
    uint16_t tag;
    uint16_t num_runs;
    uint8_t num_cols;
    uint8_t flags;
    uint64_t src_addr;
    uint64_t out_addr;
    uint64_t ckpt_addr;
    uint32_t col[4];
    uint64_t num_entries;
    uint64_t table_out_addr;
};

struct ibs_run_entry {
    uint64_t base;
    uint32_t length;
    uint32_t reserved;
};

struct ibs_record {
    uint16_t tag;
    uint8_t opcode;
    uint8_t status;
    uint8_t unit;
    uint8_t code;
    uint8_t flags;
    uint8_t reserved0;
    uint32_t run;
    uint32_t offset;
    uint64_t out_count;
    uint64_t out_sum;
    uint64_t in_count;
    uint64_t in_sum;
    uint64_t cycles;
    uint64_t reserved1;
};

struct ibs_ckpt_header {
    struct ibs_desc desc;
    uint32_t magic;
    uint32_t flags;
    uint64_t out_count;
    uint64_t out_sum;
    uint64_t in_count;
    uint64_t in_sum;
    uint32_t last_run;
    uint32_t tiles_done;
    uint8_t last_key[32];
    uint8_t reserved[0x100 - 0x90];
};

/* Every field sits at its natural alignment, so no packing attribute is needed */
#ifdef __cplusplus
#define IBS_STATIC_ASSERT static_assert
#else
#define IBS_STATIC_ASSERT _Static_assert
#endif

IBS_STATIC_ASSERT(sizeof(struct ibs_desc) == 64, "descriptor is one 64-byte slot");
IBS_STATIC_ASSERT(sizeof(struct ibs_run_entry) == 16, "run-table entry is 16 bytes");
IBS_STATIC_ASSERT(sizeof(struct ibs_record) == 64, "record is one 64-byte slot");
IBS_STATIC_ASSERT(sizeof(struct ibs_ckpt_header) == IBS_CKPT_HDR_BYTES, "checkpoint header");

#endif /* IBS_REGS_H */
