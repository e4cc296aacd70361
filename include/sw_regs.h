/* ========================================================================== */
/* sw_regs.h : Soapwort-PSN register map                                      */
/* ========================================================================== */

#ifndef SW_REGS_H
#define SW_REGS_H

#include <stdint.h>

/* -------------------------------------------------------------------------- */
/* Address windows                                                            */
/* -------------------------------------------------------------------------- */

#define SW_BASE_GLOBAL              0x00000u
#define SW_BASE_SCHED               0x01000u
#define SW_BASE_NODE                0x10000u
#define SW_NODE_STRIDE              0x01000u
#define SW_BASE_BIST                0x40000u
#define SW_BASE_FUSE                0x60000u
#define SW_BASE_SRC                 0x70000u

#define SW_NODE_BASE(n)             (SW_BASE_NODE + (uint32_t)(n) * SW_NODE_STRIDE)

/* -------------------------------------------------------------------------- */
/* Global registers                                                           */
/* -------------------------------------------------------------------------- */

#define SW_ID                       0x000u
#define SW_BUILD                    0x004u
#define SW_CTRL                     0x008u
#define SW_STATUS                   0x00Cu
#define SW_IRQ_STATUS               0x010u
#define SW_IRQ_ENABLE               0x014u
#define SW_SEQ_WINDOW               0x020u
#define SW_HUNT_LIMIT               0x024u
#define SW_LAST_RECORD              0x028u

#define SW_ID_VALUE                 0x53570100u

/* BUILD */
#define SW_BUILD_W_SHIFT            0u
#define SW_BUILD_W_MASK             0x000000FFu
#define SW_BUILD_NODES_SHIFT        8u
#define SW_BUILD_NODES_MASK         0x0000FF00u
#define SW_BUILD_CMAX_SHIFT         16u
#define SW_BUILD_CMAX_MASK          0x00FF0000u
#define SW_BUILD_GROUPS_SHIFT       24u
#define SW_BUILD_GROUPS_MASK        0xFF000000u

/* CTRL */
#define SW_CTRL_CLR_COUNTERS        (1u << 0)

/* STATUS */
#define SW_STATUS_LOCKED            (1u << 0)
#define SW_STATUS_PROV              (1u << 1)
#define SW_STATUS_PATTERN_OPEN      (1u << 2)
#define SW_STATUS_CAPTURE           (1u << 3)
#define SW_STATUS_REC_OVF           (1u << 4)
#define SW_STATUS_HUNT_EXPIRED      (1u << 5)

/* IRQ_STATUS and IRQ_ENABLE */
#define SW_IRQ_CRC_ERR              (1u << 0)
#define SW_IRQ_LOCK_LOST            (1u << 1)
#define SW_IRQ_OVERRUN              (1u << 2)
#define SW_IRQ_TIMEOUT              (1u << 3)
#define SW_IRQ_SUPPRESSED           (1u << 4)
#define SW_IRQ_BANK_DONE            (1u << 5)
#define SW_IRQ_REC_OVF              (1u << 6)
#define SW_IRQ_ADOPTED              (1u << 7)
#define SW_IRQ_MISSING              (1u << 8)
#define SW_IRQ_ALL                  0x000001FFu

/* SEQ_WINDOW and HUNT_LIMIT */
#define SW_SEQ_WINDOW_MASK          0x000000FFu
#define SW_SEQ_WINDOW_RESET         8u
#define SW_HUNT_LIMIT_MASK          0x00FFFFFFu
#define SW_HUNT_LIMIT_RESET         65536u

/* Counters, 32 bits, wrapping */
#define SW_FRAMES_OK                0x040u
#define SW_FRAMES_CRC_ERR           0x044u
#define SW_FRAMES_MISSING           0x048u
#define SW_LOCK_LOSS                0x04Cu
#define SW_CAPTURES                 0x050u
#define SW_SUPPRESSED               0x054u
#define SW_OVERRUNS                 0x058u
#define SW_TIMEOUTS                 0x05Cu
#define SW_ADOPTED                  0x060u
#define SW_ABANDONED                0x064u
#define SW_HDR_REJECT               0x068u

/* -------------------------------------------------------------------------- */
/* Egress status header and LAST_RECORD                                       */
/* -------------------------------------------------------------------------- */

#define SW_HDR_SEQ_SHIFT            0u
#define SW_HDR_SEQ_MASK             0x000000FFu
#define SW_HDR_RSEQ_SHIFT           8u
#define SW_HDR_RSEQ_MASK            0x0000FF00u
#define SW_HDR_RV                   (1u << 16)
#define SW_HDR_CRCE                 (1u << 17)
#define SW_HDR_OVR                  (1u << 18)
#define SW_HDR_CMPF                 (1u << 19)
#define SW_HDR_ADOPT                (1u << 20)
#define SW_HDR_MISS_SHIFT           21u
#define SW_HDR_MISS_MASK            0x01E00000u
#define SW_HDR_CAP_SHIFT            25u
#define SW_HDR_CAP_MASK             0x06000000u
#define SW_HDR_PROV                 (1u << 27)
#define SW_HDR_CUT                  (1u << 28)
#define SW_HDR_RF                   (1u << 29)

/* LAST_RECORD holds the record bits of the header in the same positions */
#define SW_LAST_RECORD_MASK         0x17FFFF00u

#define SW_CAP_NONE                 0u
#define SW_CAP_CAPTURED             1u
#define SW_CAP_SUPPRESSED           2u
#define SW_CAP_TIMEOUT              3u

#define SW_MISS_UNKNOWN             15u

/* -------------------------------------------------------------------------- */
/* Slot map banks                                                             */
/* -------------------------------------------------------------------------- */

#define SW_BANK_STRIDE              0x400u
#define SW_BANK_BASE(b)             (SW_BASE_SCHED + (uint32_t)(b) * SW_BANK_STRIDE)

#define SW_BANK_P                   0x000u
#define SW_BANK_L                   0x004u
#define SW_BANK_LIMIT               0x008u
#define SW_BANK_NODE_MAP(n)         (0x100u + 4u * (uint32_t)(n))
#define SW_BANK_XMASK_LO(n)         (0x200u + 8u * (uint32_t)(n))
#define SW_BANK_XMASK_HI(n)         (0x204u + 8u * (uint32_t)(n))

#define SW_BANK_P_MASK              0x00001FFFu
#define SW_BANK_L_MASK              0x0000FFFFu
#define SW_BANK_LIMIT_MASK          0x00000FFFu

/* NODE_MAP */
#define SW_NODE_MAP_OFFSET_SHIFT    0u
#define SW_NODE_MAP_OFFSET_MASK     0x00001FFFu
#define SW_NODE_MAP_COUNT_SHIFT     16u
#define SW_NODE_MAP_COUNT_MASK      0x007F0000u
#define SW_NODE_MAP_COMPRESS        (1u << 23)
#define SW_NODE_MAP_M_SHIFT         24u
#define SW_NODE_MAP_M_MASK          0x0F000000u
#define SW_NODE_MAP_Q_SHIFT         28u
#define SW_NODE_MAP_Q_MASK          0x30000000u
#define SW_NODE_MAP_COMPARE         (1u << 30)
#define SW_NODE_MAP_ENABLE          (1u << 31)

/* Shared by both banks */
#define SW_BANK_CTRL                (SW_BASE_SCHED + 0x800u)
#define SW_BANK_STATUS              (SW_BASE_SCHED + 0x804u)

#define SW_BANK_CTRL_COMMIT(b)      (1u << (b))

#define SW_BANK_STATUS_VALID(b)     (1u << (b))
#define SW_BANK_STATUS_BUSY(b)      (1u << (2u + (b)))
#define SW_BANK_STATUS_IN_USE(b)    (1u << (4u + (b)))
#define SW_BANK_STATUS_ERR_SHIFT(b) (8u + 4u * (b))
#define SW_BANK_STATUS_ERR_MASK(b)  (0xFu << SW_BANK_STATUS_ERR_SHIFT(b))
#define SW_BANK_STATUS_NODE_SHIFT(b) (16u + 8u * (b))
#define SW_BANK_STATUS_NODE_MASK(b) (0x3Fu << SW_BANK_STATUS_NODE_SHIFT(b))

/* Validation error codes */
#define SW_BANK_ERR_NONE            0u
#define SW_BANK_ERR_P               1u
#define SW_BANK_ERR_L               2u
#define SW_BANK_ERR_COUNT           3u
#define SW_BANK_ERR_OUTSIDE         4u
#define SW_BANK_ERR_OVERLAP         5u
#define SW_BANK_ERR_CHAIN_LEN       6u
#define SW_BANK_ERR_CHANNELS        7u
#define SW_BANK_ERR_OUTPUTS         8u

#define SW_BANK_REG(b, reg)         (SW_BANK_BASE(b) + (reg))
#define SW_NODE_MAP_ADDR(b, n)      (SW_BANK_BASE(b) + SW_BANK_NODE_MAP(n))

/* -------------------------------------------------------------------------- */
/* Node registers                                                             */
/* -------------------------------------------------------------------------- */

#define SW_NODE_STATUS              0x000u
#define SW_NODE_CTRL                0x004u
#define SW_NODE_CHAIN_LEN(c)        (0x100u + 4u * (uint32_t)(c))
#define SW_NODE_FAIL_COUNT(c)       (0x400u + 4u * (uint32_t)(c))
#define SW_NODE_OUT_FAIL_COUNT(j)   (0x500u + 4u * (uint32_t)(j))
#define SW_NODE_LOG_INFO(e)         (0x800u + 16u * (uint32_t)(e))
#define SW_NODE_LOG_FAIL_LO(e)      (0x804u + 16u * (uint32_t)(e))
#define SW_NODE_LOG_FAIL_HI(e)      (0x808u + 16u * (uint32_t)(e))
#define SW_NODE_LOG_KIND(e)         (0x80Cu + 16u * (uint32_t)(e))

#define SW_NODE_LOG_ENTRIES         32u

/* NODE_STATUS */
#define SW_NODE_STATUS_UNLOAD_VALID (1u << 0)
#define SW_NODE_STATUS_TIMEOUT      (1u << 1)
#define SW_NODE_STATUS_LOG_FULL     (1u << 2)
#define SW_NODE_STATUS_LOG_SHIFT    8u
#define SW_NODE_STATUS_LOG_MASK     0x00003F00u

/* NODE_CTRL */
#define SW_NODE_CTRL_CLEAR          (1u << 0)
#define SW_NODE_CTRL_CLEAR_TIMEOUT  (1u << 1)

#define SW_CHAIN_LEN_MASK           0x0000FFFFu
#define SW_FAIL_COUNT_MASK          0x000000FFu

/* LOG_INFO */
#define SW_LOG_SHIFT_INDEX_SHIFT    0u
#define SW_LOG_SHIFT_INDEX_MASK     0x0000FFFFu
#define SW_LOG_PATTERN_SHIFT        16u
#define SW_LOG_PATTERN_MASK         0xFFFF0000u

/* LOG_KIND */
#define SW_LOG_KIND_OUTPUTS         (1u << 0)

#define SW_NODE_REG(n, reg)         (SW_NODE_BASE(n) + (reg))

/* -------------------------------------------------------------------------- */
/* BIST groups                                                                */
/* -------------------------------------------------------------------------- */

#define SW_BIST_STRIDE              0x01000u
#define SW_BIST_BASE(g)             (SW_BASE_BIST + (uint32_t)(g) * SW_BIST_STRIDE)

#define SW_BIST_CTRL                0x000u
#define SW_BIST_STATUS              0x004u
#define SW_BIST_IRQ_STATUS          0x008u
#define SW_BIST_IRQ_ENABLE          0x00Cu
#define SW_BIST_MEM_SELECT          0x010u
#define SW_BIST_REPAIR_WRITE        0x014u
#define SW_BIST_FAILS               0x018u
#define SW_BIST_INTERMITTENTS       0x01Cu
#define SW_BIST_SUMMARY             0x020u
#define SW_BIST_HOLD_LIMIT          0x024u
#define SW_BIST_SIG_PREDICT         0x028u
#define SW_BIST_SIG_TEST            0x02Cu
#define SW_BIST_TSUMMARY            0x030u
#define SW_BIST_PROGRAM(e)          (0x040u + 4u * (uint32_t)(e))
#define SW_BIST_RESULT(m)           (0x100u + 4u * (uint32_t)(m))
#define SW_BIST_REPAIR(m)           (0x200u + 4u * (uint32_t)(m))

#define SW_BIST_ELEMENTS            16u

/* CTRL */
#define SW_BIST_CTRL_START          (1u << 0)
#define SW_BIST_CTRL_ABORT          (1u << 1)
#define SW_BIST_CTRL_TRANSPARENT    (1u << 2)
#define SW_BIST_CTRL_REPEATS_SHIFT  4u
#define SW_BIST_CTRL_REPEATS_MASK   0x00000070u
#define SW_BIST_CTRL_BG_SHIFT       8u
#define SW_BIST_CTRL_BG_MASK        0x00000F00u
#define SW_BIST_CTRL_RESET          0x00000130u

/* CTRL.BACKGROUNDS */
#define SW_BIST_BG_SOLID            (1u << 0)
#define SW_BIST_BG_CHECKER          (1u << 1)
#define SW_BIST_BG_ROW_STRIPE       (1u << 2)
#define SW_BIST_BG_COL_STRIPE       (1u << 3)

/* STATUS */
#define SW_BIST_STATUS_BUSY         (1u << 0)
#define SW_BIST_STATUS_DONE         (1u << 1)
#define SW_BIST_STATUS_BAD          (1u << 2)
#define SW_BIST_STATUS_TRANSPARENT  (1u << 3)
#define SW_BIST_STATUS_ABORTED      (1u << 4)
#define SW_BIST_STATUS_MEM_SHIFT    8u
#define SW_BIST_STATUS_MEM_MASK     0x00001F00u
#define SW_BIST_STATUS_PHASE_SHIFT  16u
#define SW_BIST_STATUS_PHASE_MASK   0x000F0000u

/* STATUS.PHASE */
#define SW_BIST_PHASE_IDLE          0u
#define SW_BIST_PHASE_SELECT        1u
#define SW_BIST_PHASE_SETUP         2u
#define SW_BIST_PHASE_SPARE         3u
#define SW_BIST_PHASE_BIRA_START    4u
#define SW_BIST_PHASE_MAIN          5u
#define SW_BIST_PHASE_ANALYZE       6u
#define SW_BIST_PHASE_REPAIR        7u
#define SW_BIST_PHASE_CHAIN_WAIT    8u
#define SW_BIST_PHASE_VERIFY        9u
#define SW_BIST_PHASE_RECORD        10u
#define SW_BIST_PHASE_FINISH        11u
#define SW_BIST_PHASE_HOLD_WAIT     12u
#define SW_BIST_PHASE_PREDICT       13u
#define SW_BIST_PHASE_TEST          14u
#define SW_BIST_PHASE_RELEASE       15u

/* IRQ_STATUS and IRQ_ENABLE */
#define SW_BIST_IRQ_DONE            (1u << 0)

/* REPAIR_WRITE */
#define SW_BIST_RW_MEM_SHIFT        0u
#define SW_BIST_RW_MEM_MASK         0x0000001Fu
#define SW_BIST_RW_ELEM_SHIFT       8u
#define SW_BIST_RW_ELEM_MASK        0x00000300u
#define SW_BIST_RW_ENABLE           (1u << 10)
#define SW_BIST_RW_ADDR_SHIFT       16u
#define SW_BIST_RW_ADDR_MASK        0x01FF0000u

/* Spare elements */
#define SW_BIST_SPARE_ROW0          0u
#define SW_BIST_SPARE_ROW1          1u
#define SW_BIST_SPARE_COL0          2u
#define SW_BIST_SPARE_COL1          3u

/* SUMMARY, 8-bit counts */
#define SW_BIST_SUM_CLEAN_SHIFT     0u
#define SW_BIST_SUM_REPAIRED_SHIFT  8u
#define SW_BIST_SUM_UNREPAIR_SHIFT  16u
#define SW_BIST_SUM_VFAIL_SHIFT     24u
#define SW_BIST_SUM_MASK            0x000000FFu

/* HOLD_LIMIT, in cycles */
#define SW_BIST_HOLD_LIMIT_MASK     0x0000FFFFu
#define SW_BIST_HOLD_LIMIT_RESET    1024u
#define SW_BIST_HOLD_LIMIT_MIN      8u

/* TSUMMARY, 6-bit counts of the transparent results */
#define SW_BIST_TSUM_PASS_SHIFT     0u
#define SW_BIST_TSUM_FAIL_SHIFT     6u
#define SW_BIST_TSUM_TIMEOUT_SHIFT  12u
#define SW_BIST_TSUM_LOST_SHIFT     18u
#define SW_BIST_TSUM_ABORTED_SHIFT  24u
#define SW_BIST_TSUM_MASK           0x0000003Fu

/* PROGRAM element */
#define SW_BIST_ELEM_COUNT_MASK     0x00000007u
#define SW_BIST_ELEM_DOWN           (1u << 4)
#define SW_BIST_ELEM_FAST_COL       (1u << 5)
#define SW_BIST_ELEM_WRITE(k)       (1u << (8u + 2u * (uint32_t)(k)))
#define SW_BIST_ELEM_INVERSE(k)     (1u << (9u + 2u * (uint32_t)(k)))
#define SW_BIST_ELEM_MASK           0x000FFF37u

/* RESULT */
#define SW_BIST_RESULT_CODE_MASK    0x0000000Fu
#define SW_BIST_RESULT_SPARES_SHIFT 4u
#define SW_BIST_RESULT_SPARES_MASK  0x000000F0u
#define SW_BIST_RESULT_SOLID_SHIFT  8u
#define SW_BIST_RESULT_SOLID_MASK   0x0000FF00u
#define SW_BIST_RESULT_INTERM_SHIFT 16u
#define SW_BIST_RESULT_INTERM_MASK  0x00FF0000u

/* RESULT codes */
#define SW_BIST_CODE_NONE           0u
#define SW_BIST_CODE_CLEAN          1u
#define SW_BIST_CODE_REPAIRED       2u
#define SW_BIST_CODE_UNREPAIRABLE   3u
#define SW_BIST_CODE_VERIFY_FAIL    4u
#define SW_BIST_CODE_PASS           5u
#define SW_BIST_CODE_FAIL           6u
#define SW_BIST_CODE_HOLD_TIMEOUT   7u
#define SW_BIST_CODE_HOLD_LOST      8u
#define SW_BIST_CODE_ABORTED        9u

/* REPAIR */
#define SW_BIST_REPAIR_ROW0_SHIFT   0u
#define SW_BIST_REPAIR_ROW0_MASK    0x000001FFu
#define SW_BIST_REPAIR_ROW0_EN      (1u << 9)
#define SW_BIST_REPAIR_ROW1_SHIFT   10u
#define SW_BIST_REPAIR_ROW1_MASK    0x0007FC00u
#define SW_BIST_REPAIR_ROW1_EN      (1u << 19)
#define SW_BIST_REPAIR_COL0_SHIFT   20u
#define SW_BIST_REPAIR_COL0_MASK    0x00700000u
#define SW_BIST_REPAIR_COL0_EN      (1u << 23)
#define SW_BIST_REPAIR_COL1_SHIFT   24u
#define SW_BIST_REPAIR_COL1_MASK    0x07000000u
#define SW_BIST_REPAIR_COL1_EN      (1u << 27)

#define SW_BIST_REG(g, reg)         (SW_BIST_BASE(g) + (reg))

/* -------------------------------------------------------------------------- */
/* Fuse controller                                                            */
/* -------------------------------------------------------------------------- */

#define SW_FUSE_CTRL                0x000u
#define SW_FUSE_STATUS              0x004u
#define SW_FUSE_IRQ_STATUS          0x008u
#define SW_FUSE_IRQ_ENABLE          0x00Cu
#define SW_FUSE_ERRORS              0x010u
#define SW_FUSE_LOAD_INFO           0x014u
#define SW_FUSE_PROGRAM_INFO        0x018u
#define SW_FUSE_LOAD_REFUSED        0x01Cu
#define SW_FUSE_IMAGE_INDEX         0x020u
#define SW_FUSE_IMAGE_LOW           0x024u
#define SW_FUSE_IMAGE_HIGH          0x028u

/* CTRL, write one */
#define SW_FUSE_CTRL_LOAD           (1u << 0)
#define SW_FUSE_CTRL_PROGRAM        (1u << 1)

/* STATUS */
#define SW_FUSE_STATUS_BUSY         (1u << 0)
#define SW_FUSE_STATUS_LOAD_DONE    (1u << 1)
#define SW_FUSE_STATUS_LOAD_FAIL    (1u << 2)
#define SW_FUSE_STATUS_PROGRAM_DONE (1u << 3)
#define SW_FUSE_STATUS_PROGRAM_FAIL (1u << 4)
#define SW_FUSE_STATUS_FULL         (1u << 5)
#define SW_FUSE_STATUS_IMAGE_VALID  (1u << 6)
#define SW_FUSE_STATUS_FALLBACK     (1u << 7)
#define SW_FUSE_STATUS_FREE_SHIFT   8u
#define SW_FUSE_STATUS_FREE_MASK    0x0000FF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define SW_FUSE_IRQ_LOAD_DONE       (1u << 0)
#define SW_FUSE_IRQ_LOAD_FAIL       (1u << 1)
#define SW_FUSE_IRQ_PROGRAM_DONE    (1u << 2)
#define SW_FUSE_IRQ_PROGRAM_FAIL    (1u << 3)
#define SW_FUSE_IRQ_FULL            (1u << 4)
#define SW_FUSE_IRQ_ALL             0x0000001Fu

/* ERRORS, LOAD_INFO and PROGRAM_INFO hold four 8-bit counts each */
#define SW_FUSE_ERR_CORR_A_SHIFT    0u
#define SW_FUSE_ERR_CORR_B_SHIFT    8u
#define SW_FUSE_ERR_BAD_A_SHIFT     16u
#define SW_FUSE_ERR_BAD_B_SHIFT     24u
#define SW_FUSE_LI_INSERTIONS_SHIFT 0u
#define SW_FUSE_LI_RECORDS_SHIFT    8u
#define SW_FUSE_LI_FALLBACKS_SHIFT  16u
#define SW_FUSE_LI_WORDS_SHIFT      24u
#define SW_FUSE_PI_COLLECTED_SHIFT  0u
#define SW_FUSE_PI_NEW_SHIFT        8u
#define SW_FUSE_PI_CORRECTED_SHIFT  16u
#define SW_FUSE_PI_HEADER_SHIFT     24u
#define SW_FUSE_COUNT_MASK          0x000000FFu

/* LOAD_REFUSED, saturating */
#define SW_FUSE_LOAD_REFUSED_MASK   0x000000FFu

#define SW_FUSE_IMAGE_INDEX_MASK    0x0000003Fu

#define SW_FUSE_REG(reg)            (SW_BASE_FUSE + (reg))

/* -------------------------------------------------------------------------- */
/* In-system source                                                           */
/* -------------------------------------------------------------------------- */

#define SW_SRC_CTRL                 0x000u
#define SW_SRC_STATUS               0x004u
#define SW_SRC_IRQ_STATUS           0x008u
#define SW_SRC_IRQ_ENABLE           0x00Cu
#define SW_SRC_BASE_ADDR            0x010u
#define SW_SRC_FRAME_COUNT          0x014u
#define SW_SRC_RETRY_LIMIT          0x018u
#define SW_SRC_ERR_ADDR             0x01Cu
#define SW_SRC_FRAMES_SENT          0x020u
#define SW_SRC_REFETCHES            0x024u
#define SW_SRC_CHECK_ERRORS         0x028u
#define SW_SRC_RESP_ERRORS          0x02Cu
#define SW_SRC_PIN_TIMEOUT          0x030u

/* CTRL, write one */
#define SW_SRC_CTRL_START           (1u << 0)
#define SW_SRC_CTRL_ABORT           (1u << 1)

/* STATUS */
#define SW_SRC_STATUS_BUSY          (1u << 0)
#define SW_SRC_STATUS_ACTIVE        (1u << 1)
#define SW_SRC_STATUS_DONE          (1u << 2)
#define SW_SRC_STATUS_ERROR         (1u << 3)
#define SW_SRC_STATUS_ABORTED       (1u << 4)
#define SW_SRC_STATUS_PIN_CUT       (1u << 5)
#define SW_SRC_STATUS_CODE_SHIFT    8u
#define SW_SRC_STATUS_CODE_MASK     0x00000700u

/* STATUS ERR_CODE */
#define SW_SRC_ERR_NONE             0u
#define SW_SRC_ERR_CHECK            1u
#define SW_SRC_ERR_RESPONSE         2u
#define SW_SRC_ERR_LENGTH           3u

/* IRQ_STATUS and IRQ_ENABLE */
#define SW_SRC_IRQ_DONE             (1u << 0)
#define SW_SRC_IRQ_ERROR            (1u << 1)
#define SW_SRC_IRQ_ABORTED          (1u << 2)
#define SW_SRC_IRQ_ALL              0x00000007u

/* BASE_ADDR holds a word address in byte units */
#define SW_SRC_BASE_ADDR_MASK       0xFFFFFFFCu
#define SW_SRC_FRAME_COUNT_MASK     0x0000FFFFu
#define SW_SRC_FRAMES_SENT_MASK     0x0000FFFFu
#define SW_SRC_RETRY_LIMIT_MASK     0x0000000Fu
#define SW_SRC_RETRY_LIMIT_RESET    3u
#define SW_SRC_PIN_TIMEOUT_MASK     0x0000FFFFu
#define SW_SRC_PIN_TIMEOUT_RESET    1024u
#define SW_SRC_PIN_TIMEOUT_MIN      8u

#define SW_SRC_REG(reg)             (SW_BASE_SRC + (reg))

#endif /* SW_REGS_H */
