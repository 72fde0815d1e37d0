#ifndef GYB_L2_REGS_H
#define GYB_L2_REGS_H

/* Identity */
#define GYB_L2_ID                      0x000u
#define GYB_L2_ID_VALUE                0x47594C32u
#define GYB_L2_VERSION                 0x004u
#define GYB_L2_VERSION_VALUE           0x00010000u
#define GYB_L2_VERSION_MINOR_SHIFT     0u
#define GYB_L2_VERSION_MINOR_MASK      0x0000FFFFu
#define GYB_L2_VERSION_MAJOR_SHIFT     16u
#define GYB_L2_VERSION_MAJOR_MASK      0xFFFF0000u

/* Status */
#define GYB_L2_STATUS                  0x008u
#define GYB_L2_STATUS_INIT_DONE_SHIFT  0u
#define GYB_L2_STATUS_INIT_DONE_MASK   0x00000001u

/* Commands (write 1 to act, reads 0) */
#define GYB_L2_CMD                              0x010u
#define GYB_L2_CMD_RELEASE_RD_ORPHANS_SHIFT     0u
#define GYB_L2_CMD_RELEASE_RD_ORPHANS_MASK      0x00000001u
#define GYB_L2_CMD_RELEASE_WR_HOLDS_SHIFT       1u
#define GYB_L2_CMD_RELEASE_WR_HOLDS_MASK        0x00000002u
#define GYB_L2_CMD_CLEAR_STATS_SHIFT            2u
#define GYB_L2_CMD_CLEAR_STATS_MASK             0x00000004u
#define GYB_L2_CMD_CLEAR_EVENTS_SHIFT           3u
#define GYB_L2_CMD_CLEAR_EVENTS_MASK            0x00000008u

/* Timeouts in cycles, 0 disables */
#define GYB_L2_RD_TIMEOUT              0x014u
#define GYB_L2_WR_TIMEOUT              0x018u
#define GYB_L2_TIMEOUT_CYCLES_SHIFT    0u
#define GYB_L2_TIMEOUT_CYCLES_MASK     0x0000FFFFu
#define GYB_L2_TIMEOUT_RESET           4096u

/* Pool and commit */
#define GYB_L2_POOL_ID                 0x020u
#define GYB_L2_POOL_ID_ACTIVE          0x024u
#define GYB_L2_POOL_ID_SHIFT           0u
#define GYB_L2_POOL_ID_MASK            0x00000007u

#define GYB_L2_COMMIT                  0x028u
#define GYB_L2_COMMIT_GO_SHIFT         0u
#define GYB_L2_COMMIT_GO_MASK          0x00000001u

#define GYB_L2_COMMIT_STATUS                      0x02Cu
#define GYB_L2_COMMIT_STATUS_OK_SHIFT             0u
#define GYB_L2_COMMIT_STATUS_OK_MASK              0x00000001u
#define GYB_L2_COMMIT_STATUS_ERR_SIZE_SHIFT       1u
#define GYB_L2_COMMIT_STATUS_ERR_SIZE_MASK        0x00000002u
#define GYB_L2_COMMIT_STATUS_ERR_OVERLAP_SHIFT    2u
#define GYB_L2_COMMIT_STATUS_ERR_OVERLAP_MASK     0x00000004u
#define GYB_L2_COMMIT_STATUS_ERR_MSHR_SUM_SHIFT   3u
#define GYB_L2_COMMIT_STATUS_ERR_MSHR_SUM_MASK    0x00000008u
#define GYB_L2_COMMIT_STATUS_ERR_WB_SUM_SHIFT     4u
#define GYB_L2_COMMIT_STATUS_ERR_WB_SUM_MASK      0x00000010u
#define GYB_L2_COMMIT_STATUS_SIZE_PARTS_SHIFT     8u
#define GYB_L2_COMMIT_STATUS_SIZE_PARTS_MASK      0x0000FF00u
#define GYB_L2_COMMIT_STATUS_OVERLAP_PARTS_SHIFT  16u
#define GYB_L2_COMMIT_STATUS_OVERLAP_PARTS_MASK   0x00FF0000u

/* Miss handling state, one bit per MSHR */
#define GYB_L2_MSHR_BUSY               0x030u
#define GYB_L2_MSHR_UNUSABLE           0x034u

/* Event counters, 32 bits, wrapping */
#define GYB_L2_RD_TIMEOUT_CNT          0x040u
#define GYB_L2_RD_ERROR_CNT            0x044u
#define GYB_L2_WR_TIMEOUT_CNT          0x048u
#define GYB_L2_WR_ERROR_CNT            0x04Cu

/* Partition tables, eight entries of four words */
#define GYB_L2_NUM_PARTS               8u
#define GYB_L2_PART_SHADOW_BASE        0x100u
#define GYB_L2_PART_ACTIVE_BASE        0x180u
#define GYB_L2_PART_STRIDE             0x10u

#define GYB_L2_PART_REGION(p)          (GYB_L2_PART_SHADOW_BASE + GYB_L2_PART_STRIDE * (p) + 0x0u)
#define GYB_L2_PART_WAYS(p)            (GYB_L2_PART_SHADOW_BASE + GYB_L2_PART_STRIDE * (p) + 0x4u)
#define GYB_L2_PART_RSV(p)             (GYB_L2_PART_SHADOW_BASE + GYB_L2_PART_STRIDE * (p) + 0x8u)
#define GYB_L2_PART_REG(p)             (GYB_L2_PART_SHADOW_BASE + GYB_L2_PART_STRIDE * (p) + 0xCu)
#define GYB_L2_PART_ACTIVE_REGION(p)   (GYB_L2_PART_ACTIVE_BASE + GYB_L2_PART_STRIDE * (p) + 0x0u)
#define GYB_L2_PART_ACTIVE_WAYS(p)     (GYB_L2_PART_ACTIVE_BASE + GYB_L2_PART_STRIDE * (p) + 0x4u)
#define GYB_L2_PART_ACTIVE_RSV(p)      (GYB_L2_PART_ACTIVE_BASE + GYB_L2_PART_STRIDE * (p) + 0x8u)
#define GYB_L2_PART_ACTIVE_REG(p)      (GYB_L2_PART_ACTIVE_BASE + GYB_L2_PART_STRIDE * (p) + 0xCu)

#define GYB_L2_PART_REGION_BASE_SHIFT    0u
#define GYB_L2_PART_REGION_BASE_MASK     0x000000FFu
#define GYB_L2_PART_REGION_SIZE_SHIFT    8u
#define GYB_L2_PART_REGION_SIZE_MASK     0x00000F00u
#define GYB_L2_PART_REGION_SIZE_MAX      8u
#define GYB_L2_PART_REGION_POOLED_SHIFT  16u
#define GYB_L2_PART_REGION_POOLED_MASK   0x00010000u
#define GYB_L2_PART_WAYS_MASK_SHIFT      0u
#define GYB_L2_PART_WAYS_MASK_MASK       0x0000FFFFu
#define GYB_L2_PART_RSV_MSHR_SHIFT       0u
#define GYB_L2_PART_RSV_MSHR_MASK        0x0000001Fu
#define GYB_L2_PART_RSV_MSHR_SUM_MAX     31u
#define GYB_L2_PART_RSV_WB_SHIFT         8u
#define GYB_L2_PART_RSV_WB_MASK          0x00000F00u
#define GYB_L2_PART_RSV_WB_SUM_MAX       14u
#define GYB_L2_PART_REG_RATE_SHIFT       0u
#define GYB_L2_PART_REG_RATE_MASK        0x000000FFu
#define GYB_L2_PART_REG_BURST_SHIFT      8u
#define GYB_L2_PART_REG_BURST_MASK       0x0000FF00u
#define GYB_L2_PART_REG_MIN_SHIFT        16u
#define GYB_L2_PART_REG_MIN_MASK         0x00FF0000u

/* Statistics: 48-bit counters per partition, low word read first latches the high word */
#define GYB_L2_STAT_BASE               0x200u
#define GYB_L2_STAT_STRIDE             0x20u
#define GYB_L2_STAT_HIT_LO(p)          (GYB_L2_STAT_BASE + GYB_L2_STAT_STRIDE * (p) + 0x00u)
#define GYB_L2_STAT_HIT_HI(p)          (GYB_L2_STAT_BASE + GYB_L2_STAT_STRIDE * (p) + 0x04u)
#define GYB_L2_STAT_MISS_LO(p)         (GYB_L2_STAT_BASE + GYB_L2_STAT_STRIDE * (p) + 0x08u)
#define GYB_L2_STAT_MISS_HI(p)         (GYB_L2_STAT_BASE + GYB_L2_STAT_STRIDE * (p) + 0x0Cu)
#define GYB_L2_STAT_EVICT_LO(p)        (GYB_L2_STAT_BASE + GYB_L2_STAT_STRIDE * (p) + 0x10u)
#define GYB_L2_STAT_EVICT_HI(p)        (GYB_L2_STAT_BASE + GYB_L2_STAT_STRIDE * (p) + 0x14u)
#define GYB_L2_STAT_HI_SHIFT           0u
#define GYB_L2_STAT_HI_MASK            0x0000FFFFu

/* Maintenance engine; writes while MAINT_STATUS.BUSY answer PSLVERR */
#define GYB_L2_MAINT_BASE              0x300u
#define GYB_L2_MAINT_END               0x3FFu
#define GYB_L2_MAINT_CMD               0x300u
#define GYB_L2_MAINT_CMD_OP_SHIFT      0u
#define GYB_L2_MAINT_CMD_OP_MASK       0x00000003u
#define GYB_L2_MAINT_CMD_SCOPE_SHIFT   2u
#define GYB_L2_MAINT_CMD_SCOPE_MASK    0x0000000Cu
#define GYB_L2_MAINT_OP_CLEAN          0u
#define GYB_L2_MAINT_OP_INVAL          1u
#define GYB_L2_MAINT_OP_CLEANINV       2u
#define GYB_L2_MAINT_SCOPE_ADDR        0u
#define GYB_L2_MAINT_SCOPE_PART        1u
#define GYB_L2_MAINT_SCOPE_WAY         2u
#define GYB_L2_MAINT_SCOPE_RETIRE      3u
#define GYB_L2_MAINT_OP_RETIRE         0u
#define GYB_L2_MAINT_OP_RESTORE        1u
#define GYB_L2_MAINT_CMD_VALUE(scope, op) \
    ((((scope) << GYB_L2_MAINT_CMD_SCOPE_SHIFT) & GYB_L2_MAINT_CMD_SCOPE_MASK) | \
     (((op) << GYB_L2_MAINT_CMD_OP_SHIFT) & GYB_L2_MAINT_CMD_OP_MASK))
#define GYB_L2_MAINT_CMD_RETIRE \
    GYB_L2_MAINT_CMD_VALUE(GYB_L2_MAINT_SCOPE_RETIRE, GYB_L2_MAINT_OP_RETIRE)
#define GYB_L2_MAINT_CMD_RESTORE \
    GYB_L2_MAINT_CMD_VALUE(GYB_L2_MAINT_SCOPE_RETIRE, GYB_L2_MAINT_OP_RESTORE)

#define GYB_L2_MAINT_ADDR_LO           0x304u
#define GYB_L2_MAINT_ADDR_LO_MASK      0xFFFFFFC0u
#define GYB_L2_MAINT_ADDR_HI           0x308u
#define GYB_L2_MAINT_ADDR_HI_MASK      0x000000FFu
#define GYB_L2_MAINT_PART              0x30Cu
#define GYB_L2_MAINT_PART_MASK         0x00000007u
#define GYB_L2_MAINT_WAY               0x310u
#define GYB_L2_MAINT_WAY_MASK          0x0000000Fu
#define GYB_L2_MAINT_BANKS             0x314u
#define GYB_L2_MAINT_BANKS_MASK        0x0000000Fu
#define GYB_L2_MAINT_BANKS_RESET       0x0000000Fu

#define GYB_L2_MAINT_STATUS            0x318u
#define GYB_L2_MAINT_STATUS_BUSY_SHIFT    0u
#define GYB_L2_MAINT_STATUS_BUSY_MASK     0x00000001u
#define GYB_L2_MAINT_STATUS_DONE_SHIFT    1u
#define GYB_L2_MAINT_STATUS_DONE_MASK     0x00000002u
#define GYB_L2_MAINT_STATUS_ERROR_SHIFT   2u
#define GYB_L2_MAINT_STATUS_ERROR_MASK    0x00000004u
#define GYB_L2_MAINT_STATUS_COMMIT_SHIFT  3u
#define GYB_L2_MAINT_STATUS_COMMIT_MASK   0x00000008u

#define GYB_L2_MAINT_WB_COUNT          0x31Cu
#define GYB_L2_MAINT_WB_COUNT_MASK     0x0000FFFFu

/* Retired ways, one word per bank */
#define GYB_L2_RETIRED_BASE            0x320u
#define GYB_L2_RETIRED(b)              (GYB_L2_RETIRED_BASE + 4u * (b))
#define GYB_L2_RETIRED_MASK            0x0000FFFFu

/* Reserved range: reads return 0, writes answer PSLVERR */
#define GYB_L2_MAINT_RSVD_BASE         0x330u

/* Interrupts and error unit */
#define GYB_L2_ERROR_BASE              0x400u
#define GYB_L2_ERROR_END               0x5FFu

/* Interrupts, in the error unit range */
#define GYB_L2_IRQ_STATUS              0x400u
#define GYB_L2_IRQ_ENABLE              0x404u
#define GYB_L2_IRQ_CE_SHIFT            0u
#define GYB_L2_IRQ_CE_MASK             0x00000001u
#define GYB_L2_IRQ_UE_EVT_SHIFT        1u
#define GYB_L2_IRQ_UE_EVT_MASK         0x00000002u
#define GYB_L2_IRQ_RD_ERROR_SHIFT      8u
#define GYB_L2_IRQ_RD_ERROR_MASK       0x00000100u
#define GYB_L2_IRQ_RD_TIMEOUT_SHIFT    9u
#define GYB_L2_IRQ_RD_TIMEOUT_MASK     0x00000200u
#define GYB_L2_IRQ_WR_ERROR_SHIFT      10u
#define GYB_L2_IRQ_WR_ERROR_MASK       0x00000400u
#define GYB_L2_IRQ_WR_TIMEOUT_SHIFT    11u
#define GYB_L2_IRQ_WR_TIMEOUT_MASK     0x00000800u
#define GYB_L2_IRQ_UE_MASK             0x00000F02u

/* Error counters and log */
#define GYB_L2_SCRUB_INTERVAL          0x408u
#define GYB_L2_SCRUB_INTERVAL_MASK     0x0000FFFFu
#define GYB_L2_SCRUB_INTERVAL_RESET    64u
#define GYB_L2_CE_COUNT                0x40Cu
#define GYB_L2_UE_COUNT                0x410u
#define GYB_L2_LOG_STATUS              0x414u
#define GYB_L2_LOG_STATUS_COUNT_SHIFT     0u
#define GYB_L2_LOG_STATUS_COUNT_MASK      0x0000000Fu
#define GYB_L2_LOG_STATUS_OVERFLOW_SHIFT  16u
#define GYB_L2_LOG_STATUS_OVERFLOW_MASK   0xFFFF0000u
#define GYB_L2_LOG_DEPTH               8u
#define GYB_L2_LOG_POP                 0x418u
#define GYB_L2_LOG_POP_CLEAR_OVERFLOW_MASK 0x80000000u
#define GYB_L2_LOG_HEAD0               0x41Cu
#define GYB_L2_LOG_HEAD0_KIND_SHIFT    0u
#define GYB_L2_LOG_HEAD0_KIND_MASK     0x0000000Fu
#define GYB_L2_LOG_HEAD0_BANK_SHIFT    4u
#define GYB_L2_LOG_HEAD0_BANK_MASK     0x00000030u
#define GYB_L2_LOG_HEAD0_WAY_SHIFT     8u
#define GYB_L2_LOG_HEAD0_WAY_MASK      0x00000F00u
#define GYB_L2_LOG_HEAD0_WORD_SHIFT    12u
#define GYB_L2_LOG_HEAD0_WORD_MASK     0x0000F000u
#define GYB_L2_LOG_HEAD0_PART_SHIFT    16u
#define GYB_L2_LOG_HEAD0_PART_MASK     0x00070000u
#define GYB_L2_LOG_HEAD0_PART_UNKNOWN_SHIFT 19u
#define GYB_L2_LOG_HEAD0_PART_UNKNOWN_MASK  0x00080000u
#define GYB_L2_LOG_HEAD0_SET_SHIFT     24u
#define GYB_L2_LOG_HEAD0_SET_MASK      0xFF000000u
#define GYB_L2_LOG_ADDR_LO             0x420u
#define GYB_L2_LOG_ADDR_LO_MASK        0xFFFFFFC0u
#define GYB_L2_LOG_ADDR_HI             0x424u
#define GYB_L2_LOG_ADDR_HI_MASK        0x000000FFu
#define GYB_L2_LOG_SYNDROME            0x428u
#define GYB_L2_LOG_SYNDROME_MASK       0x0000007Fu

/* Error kinds in LOG_HEAD0.KIND */
#define GYB_L2_ERR_TAG_CE              1u
#define GYB_L2_ERR_TAG_UE              2u
#define GYB_L2_ERR_TAG_LOST            3u
#define GYB_L2_ERR_DATA_CE             4u
#define GYB_L2_ERR_DATA_UE             5u
#define GYB_L2_ERR_DATA_INVAL          6u
#define GYB_L2_ERR_DATA_POISON         7u
#define GYB_L2_ERR_WB_POISON           8u
#define GYB_L2_ERR_FILL_RESP           9u
#define GYB_L2_ERR_FILL_POISON         10u
#define GYB_L2_ERR_RD_TIMEOUT          11u
#define GYB_L2_ERR_WR_RESP             12u
#define GYB_L2_ERR_WR_TIMEOUT          13u

/* Injection; INJ_CMD START while BUSY answers PSLVERR */
#define GYB_L2_INJ_LOC                 0x430u
#define GYB_L2_INJ_LOC_BANK_SHIFT      0u
#define GYB_L2_INJ_LOC_BANK_MASK       0x00000003u
#define GYB_L2_INJ_LOC_WAY_SHIFT       8u
#define GYB_L2_INJ_LOC_WAY_MASK        0x00000F00u
#define GYB_L2_INJ_LOC_WORD_SHIFT      12u
#define GYB_L2_INJ_LOC_WORD_MASK       0x0000F000u
#define GYB_L2_INJ_LOC_SET_SHIFT       16u
#define GYB_L2_INJ_LOC_SET_MASK        0x00FF0000u
#define GYB_L2_INJ_LOC_TARGET_TAG_MASK 0x01000000u
#define GYB_L2_INJ_FLIP_LO             0x434u
#define GYB_L2_INJ_FLIP_HI             0x438u
#define GYB_L2_INJ_FLIP_HI_MASK        0x00003FFFu
#define GYB_L2_INJ_CMD                 0x43Cu
#define GYB_L2_INJ_CMD_START_MASK      0x00000001u
#define GYB_L2_INJ_CMD_BUSY_MASK       0x00000001u

/* Retirement threshold and correction counters */
#define GYB_L2_RETIRE_THRESH           0x440u
#define GYB_L2_RETIRE_THRESH_MASK      0x0000FFFFu
#define GYB_L2_CORR_COUNT(b, w)        (0x500u + 4u * (16u * (b) + (w)))
#define GYB_L2_CORR_COUNT_MASK         0x0000FFFFu

/* Lost-line records */
#define GYB_L2_LOST_CLEAR              0x444u
#define GYB_L2_LOST_CLEAR_BANKS_MASK   0x0000000Fu
#define GYB_L2_LOST_STATUS             0x448u
#define GYB_L2_LOST_STATUS_VALID_MASK(b)    (0xFu << (4u * (b)))
#define GYB_L2_LOST_STATUS_REC_VALID_MASK(b, r) (0x1u << (4u * (b) + (r)))
#define GYB_L2_LOST_STATUS_OVERFLOW_MASK(b) (0x10000u << (b))
#define GYB_L2_LOST_REC(b, r)          (0x480u + 4u * (4u * (b) + (r)))
#define GYB_L2_LOST_REC_IDX_SHIFT      0u
#define GYB_L2_LOST_REC_IDX_MASK       0x000000FFu
#define GYB_L2_LOST_REC_MASK_SHIFT     8u
#define GYB_L2_LOST_REC_MASK_MASK      0x0000FF00u
#define GYB_L2_LOST_REC_VALID_MASK     0x80000000u

/* Exact lost-line records and write holds; LOST_EXACT holds byte address [39:8] */
#define GYB_L2_LOST_EXACT_STATUS       0x44Cu
#define GYB_L2_LOST_EXACT_VALID_MASK(b, r)  (0x1u << (4u * (b) + (r)))
#define GYB_L2_HOLD_STATUS             0x450u
#define GYB_L2_HOLD_STATUS_HELD_MASK   0x0000FFFFu
#define GYB_L2_HOLD_STATUS_BUSY_MASK   0x00010000u
#define GYB_L2_HOLD_STATUS_REFUSED_MASK 0x00020000u
#define GYB_L2_HOLD_STATUS_ORPHANS_SHIFT 18u
#define GYB_L2_HOLD_STATUS_ORPHANS_MASK 0x007C0000u
#define GYB_L2_LOST_EXACT(b, r)        (0x4C0u + 4u * (4u * (b) + (r)))

/* Hsiao SECDED of tag entries and data words; a syndrome XORs the flipped bits' columns */
#define GYB_L2_SECDED_CHECK_BITS       7u
#define GYB_L2_SECDED_TAG_DATA_BITS    39u
#define GYB_L2_SECDED_WORD_DATA_BITS   32u
#define GYB_L2_SECDED_CHECK_COLUMN(i)  (1u << (i))

/* Check column of data bit j, for j below GYB_L2_SECDED_TAG_DATA_BITS */
static const unsigned char gyb_l2_secded_data_column[GYB_L2_SECDED_TAG_DATA_BITS] = {
    0x07u, 0x0Bu, 0x0Du, 0x0Eu, 0x13u, 0x15u, 0x16u, 0x19u,
    0x1Au, 0x1Cu, 0x23u, 0x25u, 0x26u, 0x29u, 0x2Au, 0x2Cu,
    0x31u, 0x32u, 0x34u, 0x38u, 0x43u, 0x45u, 0x46u, 0x49u,
    0x4Au, 0x4Cu, 0x51u, 0x52u, 0x54u, 0x58u, 0x61u, 0x62u,
    0x64u, 0x68u, 0x70u, 0x1Fu, 0x2Fu, 0x37u, 0x3Bu
};

#endif
