/* Moulins-QEC register map, stream fields and codes. */
#ifndef MQ_REGS_H
#define MQ_REGS_H

/* Register byte addresses */
#define MQ_REG_ID                0x000u
#define MQ_REG_BUILD             0x004u
#define MQ_REG_CTRL              0x008u
#define MQ_REG_STATUS            0x00Cu
#define MQ_REG_IRQ_ENABLE        0x010u
#define MQ_REG_IRQ_STATUS        0x014u
#define MQ_REG_DISTANCE          0x020u
#define MQ_REG_ROUNDS            0x024u
#define MQ_REG_BASIS             0x028u
#define MQ_REG_BACKLOG_LIMIT     0x02Cu
#define MQ_REG_MERGE_CFG         0x030u
#define MQ_REG_WATCHDOG          0x034u
#define MQ_REG_WEIGHT_ADDR       0x040u
#define MQ_REG_WEIGHT_DATA       0x044u
#define MQ_REG_FRAME_SELECT      0x048u
#define MQ_REG_FRAME_DATA        0x04Cu
#define MQ_REG_CNT_ROUNDS        0x080u
#define MQ_REG_CNT_DEFECTS       0x084u
#define MQ_REG_CNT_WINDOWS       0x088u
#define MQ_REG_MAX_WINDOW_CYCLES 0x08Cu
#define MQ_REG_CNT_ERRORS        0x090u
#define MQ_REG_CNT_FALLBACK      0x094u
#define MQ_REG_CNT_ABORTS        0x098u

/* Reset values */
#define MQ_ID_VALUE              0x4D510100u
#define MQ_DISTANCE_RESET        3u
#define MQ_ROUNDS_RESET          6u
#define MQ_BACKLOG_LIMIT_RESET   3u
#define MQ_WATCHDOG_RESET        0x00040000u
#define MQ_WEIGHT_DATA_RESET     2u
#define MQ_WATCHDOG_MIN          1024u

/* BUILD */
#define MQ_BUILD_D_MAX_SHIFT     0
#define MQ_BUILD_D_MAX_MASK      0x000000FFu
#define MQ_BUILD_LSX_SHIFT       8
#define MQ_BUILD_LSX_MASK        0x00000100u

/* CTRL */
#define MQ_CTRL_SOFT_RESET_SHIFT     0
#define MQ_CTRL_SOFT_RESET_MASK      0x00000001u
#define MQ_CTRL_CLEAR_COUNTERS_SHIFT 1
#define MQ_CTRL_CLEAR_COUNTERS_MASK  0x00000002u

/* STATUS */
#define MQ_STATUS_BUSY_SHIFT            0
#define MQ_STATUS_BUSY_MASK             0x00000001u
#define MQ_STATUS_HIST_FULL_SHIFT       1
#define MQ_STATUS_HIST_FULL_MASK        0x00000002u
#define MQ_STATUS_BACKLOG_HIGH_SHIFT    2
#define MQ_STATUS_BACKLOG_HIGH_MASK     0x00000004u
#define MQ_STATUS_INIT_BUSY_SHIFT       3
#define MQ_STATUS_INIT_BUSY_MASK        0x00000008u
#define MQ_STATUS_ABORTING_SHIFT        4
#define MQ_STATUS_ABORTING_MASK         0x00000010u
#define MQ_STATUS_SOFT_RESET_BUSY_SHIFT 5
#define MQ_STATUS_SOFT_RESET_BUSY_MASK  0x00000020u

/* IRQ_ENABLE and IRQ_STATUS */
#define MQ_IRQ_BACKLOG_SHIFT         0
#define MQ_IRQ_BACKLOG_MASK          0x00000001u
#define MQ_IRQ_DONE_SHIFT            1
#define MQ_IRQ_DONE_MASK             0x00000002u
#define MQ_IRQ_ERROR_SHIFT           2
#define MQ_IRQ_ERROR_MASK            0x00000004u
#define MQ_IRQ_SOFT_RESET_DONE_SHIFT 3
#define MQ_IRQ_SOFT_RESET_DONE_MASK  0x00000008u
#define MQ_IRQ_ALL_MASK              0x0000000Fu

/* DISTANCE, ROUNDS, BASIS, BACKLOG_LIMIT, MERGE_CFG, WATCHDOG */
#define MQ_DISTANCE_SHIFT        0
#define MQ_DISTANCE_MASK         0x0000003Fu
#define MQ_ROUNDS_SHIFT          0
#define MQ_ROUNDS_MASK           0x0000FFFFu
#define MQ_BASIS_SHIFT           0
#define MQ_BASIS_MASK            0x00000001u
#define MQ_BASIS_X               0u
#define MQ_BASIS_Z               1u
#define MQ_BACKLOG_LIMIT_SHIFT   0
#define MQ_BACKLOG_LIMIT_MASK    0x0000003Fu
#define MQ_MERGE_CFG_XX_SHIFT    0
#define MQ_MERGE_CFG_XX_MASK     0x00000001u
#define MQ_MERGE_CFG_TWO_PATCHES_SHIFT 1
#define MQ_MERGE_CFG_TWO_PATCHES_MASK  0x00000002u
#define MQ_WATCHDOG_SHIFT        0
#define MQ_WATCHDOG_MASK         0x00FFFFFFu

/* WEIGHT_ADDR */
#define MQ_WEIGHT_ADDR_LOW_SHIFT   0 /* b or s */
#define MQ_WEIGHT_ADDR_LOW_MASK    0x0000001Fu
#define MQ_WEIGHT_ADDR_HIGH_SHIFT  5 /* a or u */
#define MQ_WEIGHT_ADDR_HIGH_MASK   0x000003E0u
#define MQ_WEIGHT_ADDR_KIND_SHIFT  10
#define MQ_WEIGHT_ADDR_KIND_MASK   0x00000C00u
#define MQ_WEIGHT_ADDR_CLASS_SHIFT 12
#define MQ_WEIGHT_ADDR_CLASS_MASK  0x00003000u
#define MQ_WEIGHT_ADDR_TYPE_SHIFT  14
#define MQ_WEIGHT_ADDR_TYPE_MASK   0x00004000u
#define MQ_WEIGHT_DATA_SHIFT       0
#define MQ_WEIGHT_DATA_MASK        0x0000000Fu

/* FRAME_SELECT and FRAME_DATA, 16 data qubits per group */
#define MQ_FRAME_SELECT_GROUP_SHIFT 0
#define MQ_FRAME_SELECT_GROUP_MASK  0x0000001Fu
#define MQ_FRAME_DATA_X_SHIFT       0 /* bit k: qubit 16 GROUP + k, X graph */
#define MQ_FRAME_DATA_X_MASK        0x0000FFFFu
#define MQ_FRAME_DATA_Z_SHIFT       16
#define MQ_FRAME_DATA_Z_MASK        0xFFFF0000u
#define MQ_FRAME_GROUP_QUBITS       16u
#define MQ_FRAME_GROUPS(qubits)     (((qubits) + 15u) / 16u)

#define MQ_WEIGHT_KIND_SPACE 0u
#define MQ_WEIGHT_KIND_TIME  1u
#define MQ_WEIGHT_KIND_DIAG  2u
#define MQ_CLASS_FIRST       0u
#define MQ_CLASS_BULK        1u
#define MQ_CLASS_FINAL       2u
#define MQ_TYPE_X            0u
#define MQ_TYPE_Z            1u

#define MQ_WEIGHT_ADDR(type, cls, kind, high, low)                                \
  ((((unsigned)(type) << MQ_WEIGHT_ADDR_TYPE_SHIFT) & MQ_WEIGHT_ADDR_TYPE_MASK) | \
   (((unsigned)(cls) << MQ_WEIGHT_ADDR_CLASS_SHIFT) & MQ_WEIGHT_ADDR_CLASS_MASK) | \
   (((unsigned)(kind) << MQ_WEIGHT_ADDR_KIND_SHIFT) & MQ_WEIGHT_ADDR_KIND_MASK) |  \
   (((unsigned)(high) << MQ_WEIGHT_ADDR_HIGH_SHIFT) & MQ_WEIGHT_ADDR_HIGH_MASK) |  \
   (((unsigned)(low) << MQ_WEIGHT_ADDR_LOW_SHIFT) & MQ_WEIGHT_ADDR_LOW_MASK))

/* Ingress header beat */
#define MQ_IN_KIND_SHIFT   0
#define MQ_IN_KIND_MASK    0x000000000000000FULL
#define MQ_IN_ROUND_SHIFT  8
#define MQ_IN_ROUND_MASK   0x0000000000FFFF00ULL

#define MQ_KIND_FIRST 0u
#define MQ_KIND_BULK  1u
#define MQ_KIND_FINAL 2u
#define MQ_KIND_MERGE 3u
#define MQ_KIND_SPLIT 4u
#define MQ_KIND_ABORT 5u

/* Record header beat */
#define MQ_REC_KIND_SHIFT    0
#define MQ_REC_KIND_MASK     0x000000000000000FULL
#define MQ_REC_TYPE_SHIFT    4
#define MQ_REC_TYPE_MASK     0x0000000000000010ULL
#define MQ_REC_PATCH_SHIFT   5 /* LOGICAL in two-patch mode, 0 A, 1 B */
#define MQ_REC_PATCH_MASK    0x0000000000000020ULL
#define MQ_REC_ROUND_SHIFT   8
#define MQ_REC_ROUND_MASK    0x0000000000FFFF00ULL
#define MQ_REC_CODE_SHIFT    24
#define MQ_REC_CODE_MASK     0x00000000FF000000ULL
#define MQ_REC_SEQ_SHIFT     32
#define MQ_REC_SEQ_MASK      0x0000FFFF00000000ULL
#define MQ_REC_OUTCOME_SHIFT 48
#define MQ_REC_OUTCOME_MASK  0x0001000000000000ULL
#define MQ_REC_RAW_SHIFT     49
#define MQ_REC_RAW_MASK      0x0002000000000000ULL
#define MQ_REC_CORR_SHIFT    50
#define MQ_REC_CORR_MASK     0x0004000000000000ULL

#define MQ_REC_FRAME   1u
#define MQ_REC_LOGICAL 2u
#define MQ_REC_ABORT   3u
#define MQ_REC_ERROR   4u
#define MQ_REC_MERGED  5u

/* Error codes */
#define MQ_ERR_EARLY_TLAST 1u
#define MQ_ERR_LATE_TLAST  2u
#define MQ_ERR_BAD_KIND    3u
#define MQ_ERR_BAD_ROUND   4u
#define MQ_ERR_NO_FIRST    5u
#define MQ_ERR_WATCHDOG    6u
#define MQ_ERR_BAD_MERGE   7u

/* Beats per packet at distance d */
#define MQ_STAB_BEATS(d) (((d) * (d) - 1u + 31u) / 32u)
#define MQ_DATA_BEATS(d) (((d) * (d) + 63u) / 64u)

/* Two-patch mode: the SPLIT packet has one strip beat more than MQ_TP_STAB_BEATS */
#define MQ_TP_STAB_BEATS(d)    ((2u * (d) * (d) + (d) - 1u + 31u) / 32u)
#define MQ_TP_READOUT_BEATS(d) ((2u * (d) * (d) + 63u) / 64u)
#define MQ_TP_FRAME_BEATS(d)   ((2u * (d) * (d) + (d) + 63u) / 64u)

#endif /* MQ_REGS_H */
