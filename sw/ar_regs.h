/* Araucaria-FIB registers, following the register map of the interface specification */
#ifndef AR_REGS_H
#define AR_REGS_H

/* Offsets */
#define AR_REG_ID              0x000u
#define AR_REG_VERSION         0x004u
#define AR_REG_CTRL            0x008u
#define AR_REG_STATUS          0x00Cu
#define AR_REG_IRQ_STATUS      0x010u
#define AR_REG_IRQ_ENABLE      0x014u
#define AR_REG_COMP_COUNT      0x020u
#define AR_REG_COMP_LO         0x024u
#define AR_REG_COMP_HI         0x028u
#define AR_REG_UPD_ERR_COUNT   0x030u
#define AR_REG_UPD_ERR_CODE    0x034u
#define AR_REG_UPD_ERR_HDR_LO  0x038u
#define AR_REG_UPD_ERR_HDR_HI  0x03Cu
#define AR_REG_ECC_SBE_COUNT   0x040u
#define AR_REG_ECC_DBE_COUNT   0x044u
#define AR_REG_ECC_LOG         0x048u
#define AR_REG_ECC_LOST        0x04Cu
#define AR_REG_KICK_BOUND      0x050u
#define AR_REG_SCRUB_INTERVAL  0x054u
#define AR_REG_STASH_USED      0x058u
#define AR_REG_IND_CTRL        0x060u
#define AR_REG_IND_STATUS      0x064u
#define AR_REG_IND_DATA(i)     (0x080u + 4u * (unsigned)(i))
#define AR_IND_DATA_WORDS      16u
#define AR_REG_FO_COUNT        0x0C0u
#define AR_REG_FO_OVERFLOW     0x0C4u
#define AR_REG_FO_LO           0x0C8u
#define AR_REG_FO_HI           0x0CCu
#define AR_REG_LIVE_WORD(w)    (0x400u + 4u * (unsigned)(w))
#define AR_LIVE_WORDS          128u

/* Counter snapshots, 48 bits each as a low and a high word; they wrap */
#define AR_NUM_LANES               2u
#define AR_COUNTER_HI_MASK         0x0000FFFFu

/* Lane counters, block A */
#define AR_REG_LANE(lane)          (0x100u + 0x40u * (unsigned)(lane))
#define AR_LANE_KEYS_ACCEPTED      0x00u
#define AR_LANE_RESULTS_TAKEN      0x08u
#define AR_LANE_WAVE_SLOTS         0x10u
#define AR_LANE_DEFAULT_ANSWERS    0x18u
#define AR_LANE_ERROR_PUNTS        0x20u
#define AR_REG_LANE_LO(lane, cnt)  (AR_REG_LANE(lane) + (cnt))
#define AR_REG_LANE_HI(lane, cnt)  (AR_REG_LANE(lane) + (cnt) + 4u)
#define AR_LANE_HI_MASK            AR_COUNTER_HI_MASK

/* Lane counters, block B */
#define AR_REG_LANE_B(lane)          (0x200u + 0x80u * (unsigned)(lane))
#define AR_LANE_CPU_RECEIVE          0x00u
#define AR_LANE_CPU_ACL              0x08u
#define AR_LANE_CPU_BOTH_DOWN        0x10u
#define AR_LANE_CPU_DEFAULT          0x18u
#define AR_LANE_CPU_OTHER            0x20u
#define AR_LANE_ECC_SBE              0x28u
#define AR_LANE_ECC_DBE              0x30u
#define AR_LANE_EM_HITS              0x38u
#define AR_LANE_STASH_HITS           0x40u
#define AR_LANE_ACL_HITS             0x48u
#define AR_LANE_FAILOVERS            0x50u
#define AR_LANE_SCRUB_PASSES         0x58u
#define AR_LANE_RPF_CHECKED          0x60u
#define AR_LANE_RPF_FAILED           0x68u
#define AR_REG_LANE_B_LO(lane, cnt)  (AR_REG_LANE_B(lane) + (cnt))
#define AR_REG_LANE_B_HI(lane, cnt)  (AR_REG_LANE_B(lane) + (cnt) + 4u)

/* Shared counters */
#define AR_REG_SHARED           0x300u
#define AR_SHARED_INSERTS       0x00u
#define AR_SHARED_INSERT_FAILS  0x08u
#define AR_SHARED_DELETES       0x10u
#define AR_REG_SHARED_LO(cnt)   (AR_REG_SHARED + (cnt))
#define AR_REG_SHARED_HI(cnt)   (AR_REG_SHARED + (cnt) + 4u)

/* Fixed values */
#define AR_ID_VALUE       0x41524642u
#define AR_VERSION_VALUE  0x00010100u

/* CTRL */
#define AR_CTRL_SNAPSHOT  (1u << 0)
#define AR_CTRL_CLEAR     (1u << 1)

/* STATUS */
#define AR_STATUS_INIT_DONE  (1u << 0)
#define AR_STATUS_COMP_READY (1u << 1)
#define AR_STATUS_IND_BUSY   (1u << 2)
#define AR_STATUS_FO_READY   (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define AR_IRQ_COMPLETION    (1u << 0)
#define AR_IRQ_UPD_ERROR     (1u << 1)
#define AR_IRQ_ECC_DBE       (1u << 2)
#define AR_IRQ_ECC_SBE       (1u << 3)
#define AR_IRQ_FO_NOT_EMPTY  (1u << 4)
#define AR_IRQ_FO_OVERFLOW   (1u << 5)
#define AR_IRQ_INSERT_FAIL   (1u << 6)
#define AR_IRQ_ALL           0x0000007Fu

/* COMP_COUNT */
#define AR_COMP_COUNT_MASK  0x0000001Fu
#define AR_COMP_FIFO_DEPTH  16u

/* Completion record, COMP_LO */
#define AR_COMP_LO_EPOCH_MASK      0x0000FFFFu
#define AR_COMP_LO_EPOCH_SHIFT     0
#define AR_COMP_LO_MALFORMED_MASK  0x000F0000u
#define AR_COMP_LO_MALFORMED_SHIFT 16
#define AR_COMP_LO_STATUS_MASK     0x00F00000u
#define AR_COMP_LO_STATUS_SHIFT    20
#define AR_COMP_LO_WRITES_MASK     0x1F000000u
#define AR_COMP_LO_WRITES_SHIFT    24
#define AR_COMP_LO_EM_DBE          0x20000000u
#define AR_COMP_LO_EM_REPAIR_ALONE 0x40000000u
#define AR_COMP_STATUS_APPLIED     0u
#define AR_COMP_STATUS_ABORTED     1u

/* Completion record, COMP_HI */
#define AR_COMP_HI_INSERT_OK_MASK     0x000000FFu
#define AR_COMP_HI_INSERT_OK_SHIFT    0
#define AR_COMP_HI_INSERT_FAIL_MASK   0x0000FF00u
#define AR_COMP_HI_INSERT_FAIL_SHIFT  8
#define AR_COMP_HI_DELETES_MASK       0x00FF0000u
#define AR_COMP_HI_DELETES_SHIFT      16
#define AR_COMP_HI_UNSUPPORTED_MASK   0xFF000000u
#define AR_COMP_HI_UNSUPPORTED_SHIFT  24

/* UPD_ERR_CODE */
#define AR_UPD_ERR_CODE_MASK         0x0000000Fu
#define AR_UPD_ERR_UNKNOWN_KIND      1u
#define AR_UPD_ERR_BAD_TABLE         2u
#define AR_UPD_ERR_ADDR_RANGE        3u
#define AR_UPD_ERR_BAD_LENGTH        4u
#define AR_UPD_ERR_EARLY_TLAST       5u
#define AR_UPD_ERR_MISSING_TLAST     6u
#define AR_UPD_ERR_COMMIT_TOO_LONG   7u
#define AR_UPD_ERR_COMMIT_BAD_PART   8u

/* ECC_LOG, and IND_CTRL with the same field positions */
#define AR_ECC_LOG_VALID        (1u << 31)
#define AR_ECC_LOG_LANE         (1u << 30)
#define AR_ECC_LOG_TABLE_MASK   0x3E000000u
#define AR_ECC_LOG_TABLE_SHIFT  25
#define AR_ECC_LOG_ADDR_MASK    0x000FFFFFu

/* ECC_LOST, cleared with ECC_LOG */
#define AR_ECC_LOST_MASK        0x0000FFFFu

#define AR_IND_CTRL_START       (1u << 31)
#define AR_IND_CTRL_BUSY        (1u << 31)
#define AR_IND_CTRL_LANE        (1u << 30)
#define AR_IND_CTRL_TABLE_MASK  0x3E000000u
#define AR_IND_CTRL_TABLE_SHIFT 25
#define AR_IND_CTRL_CLEAR       (1u << 24)
#define AR_IND_CTRL_ADDR_MASK   0x000FFFFFu

/* IND_STATUS */
#define AR_IND_STATUS_VALID  (1u << 0)
#define AR_IND_STATUS_SBE    (1u << 1)
#define AR_IND_STATUS_DBE    (1u << 2)

/* KICK_BOUND and SCRUB_INTERVAL */
#define AR_KICK_BOUND_MASK       0x000000FFu
#define AR_KICK_BOUND_RESET      10u
#define AR_SCRUB_INTERVAL_MASK   0x0000FFFFu
#define AR_SCRUB_INTERVAL_RESET  256u

/* STASH_USED */
#define AR_STASH_USED_MASK  0x0000007Fu

/* Failover log: FO_COUNT, FO_OVERFLOW, FO_LO; FO_HI is the stamp */
#define AR_FO_COUNT_MASK        0x0000007Fu
#define AR_FO_DEPTH             64u
#define AR_FO_OVERFLOW_MASK     0x0000FFFFu
#define AR_FO_OVERFLOW_CLEAR    (1u << 31)
#define AR_FO_LO_VALID          (1u << 31)
#define AR_FO_LO_STATE          (1u << 12)
#define AR_FO_LO_INDEX_MASK     0x00000FFFu

/* Table ids, in the table field of update headers, IND_CTRL and ECC_LOG */
#define AR_TBL_VRF_BIND     0u
#define AR_TBL_PORT_BIND    1u
#define AR_TBL_PROFILE      2u
#define AR_TBL_ROOT4        3u
#define AR_TBL_ROOT6        4u
#define AR_TBL_COL(c)       (5u + (unsigned)(c))
#define AR_TBL_CARVE        13u
#define AR_TBL_EM           14u
#define AR_TBL_STASH        15u
#define AR_TBL_ACL_ROOT     16u
#define AR_TBL_ACL_RULE     17u
#define AR_TBL_ACL_COUNT    18u
#define AR_TBL_RESULT_CFG   19u
#define AR_TBL_PATH         20u
#define AR_TBL_GROUP        21u
#define AR_TBL_MEMBER       22u
#define AR_TBL_PAIR         23u
#define AR_TBL_ADJ          24u
#define AR_TBL_FRR_CFG      25u
#define AR_TBL_EM_LIMIT     26u
#define AR_TBL_RPF_ROOT4    27u
#define AR_TBL_RPF_ROOT6    28u
#define AR_TBL_RPF_MAP      29u
#define AR_TBL_RPF_SET      30u

/* Carve map word (table 13), column c + 1: two owner bits per bank */
#define AR_CARVE_OWNER_SHIFT(bank)  (2u * (unsigned)(bank))
#define AR_CARVE_OWNER_MASK(bank)   (3u << AR_CARVE_OWNER_SHIFT(bank))
#define AR_CARVE_OWNER_LPM          0u
#define AR_CARVE_OWNER_ACL          1u
#define AR_CARVE_OWNER_RPF          2u
#define AR_CARVE_OWNER_NONE         3u

/* Profile word 0 (table 2, word 0), reverse-path fields as bit positions of the 512-bit word */
#define AR_PROF0_RPF_OFFSET_LSB         467u
#define AR_PROF0_RPF_OFFSET_WIDTH       6u
#define AR_PROF0_RPF_MODE_LSB           473u
#define AR_PROF0_RPF_MODE_WIDTH         2u
#define AR_PROF0_RPF_ALLOW_DEFAULT_BIT  475u
#define AR_PROF0_RPF_ACTION_LSB         476u
#define AR_PROF0_RPF_ACTION_WIDTH       2u
#define AR_PROF0_RPF_QUEUE_LSB          478u
#define AR_PROF0_RPF_QUEUE_WIDTH        4u
#define AR_RPF_MODE_OFF                 0u
#define AR_RPF_MODE_LOOSE               1u
#define AR_RPF_MODE_STRICT              2u
#define AR_RPF_ACTION_DROP              0u
#define AR_RPF_ACTION_PUNT              1u
#define AR_RPF_ACTION_MARK              2u

/* RPF map entry (table 29) */
#define AR_RPF_MAP_SET_MASK   0x00000FFFu
#define AR_RPF_MAP_SET_SHIFT  0
#define AR_RPF_MAP_DEFAULT    (1u << 12)
#define AR_RPF_MAP_VALID      (1u << 13)

/* Result reasons (res_reason) */
#define AR_RSN_NONE           0u
#define AR_RSN_DEFAULT        1u
#define AR_RSN_ROUTE_DROP     2u
#define AR_RSN_RECEIVE        3u
#define AR_RSN_ACL_DENY       4u
#define AR_RSN_ACL_CPU        5u
#define AR_RSN_BAD_PATH       6u
#define AR_RSN_BAD_GROUP      7u
#define AR_RSN_BAD_MEMBER     8u
#define AR_RSN_BOTH_DOWN      9u
#define AR_RSN_ECC            10u
#define AR_RSN_EM_DROP        11u
#define AR_RSN_RPF_DROP       12u
#define AR_RSN_RPF_PUNT       13u

/* Reverse-path verdicts (res_rpf_verdict) */
#define AR_RPF_VERDICT_NONE   0u
#define AR_RPF_VERDICT_PASS   1u
#define AR_RPF_VERDICT_FAIL   2u
#define AR_RPF_VERDICT_ERROR  3u

#endif
