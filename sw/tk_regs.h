/* Turku-SCL register map */

#ifndef TK_REGS_H
#define TK_REGS_H

/* Global registers */
#define TK_ID                     0x0000u
#define TK_CTRL                   0x0004u
#define TK_STATUS                 0x0008u
#define TK_IRQ_STATUS             0x000Cu
#define TK_IRQ_ENABLE             0x0010u
#define TK_CYCLE                  0x0014u
#define TK_SLOT_START             0x0018u
#define TK_SLOT_COUNT             0x001Cu
#define TK_RECORD_COUNT           0x0020u
#define TK_DETECT_COUNT           0x0024u
#define TK_LATE_COUNT             0x0028u
#define TK_DECODE_COUNT           0x002Cu
#define TK_OVERRUN_COUNT(c)       (0x0040u + 4u * (unsigned)(c))
#define TK_INPUT_ERROR_COUNT(c)   (0x0050u + 4u * (unsigned)(c))
#define TK_REJECT_COUNT(c)        (0x0060u + 4u * (unsigned)(c))

#define TK_ID_VALUE               0x544B0100u
#define TK_CARRIERS               4u

/* CTRL fields */
#define TK_CTRL_SOFT_RESET_SHIFT  0u
#define TK_CTRL_SOFT_RESET_MASK   0x00000001u
#define TK_CTRL_COMMIT_SHIFT      4u
#define TK_CTRL_COMMIT_MASK       0x000000F0u
#define TK_CTRL_COMMIT(c)         (0x10u << (unsigned)(c))
#define TK_CTRL_GATES_OPEN_SHIFT  8u
#define TK_CTRL_GATES_OPEN_MASK   0x00000100u

/* STATUS fields */
#define TK_STATUS_BUSY_SHIFT      0u
#define TK_STATUS_BUSY_MASK       0x00000001u
#define TK_STATUS_LATE_SHIFT      1u
#define TK_STATUS_LATE_MASK       0x00000002u
#define TK_STATUS_SLOT_SEEN_SHIFT 2u
#define TK_STATUS_SLOT_SEEN_MASK  0x00000004u
#define TK_STATUS_IN_FLIGHT_SHIFT 4u
#define TK_STATUS_IN_FLIGHT_MASK  0x000000F0u
#define TK_STATUS_WRITE_BANK_SHIFT 8u
#define TK_STATUS_WRITE_BANK_MASK 0x00000F00u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define TK_IRQ_LIST_DONE          0x00000001u
#define TK_IRQ_REJECT             0x00000002u
#define TK_IRQ_OVERRUN            0x00000004u
#define TK_IRQ_INPUT_ERROR        0x00000008u
#define TK_IRQ_LATE               0x00000010u
#define TK_IRQ_DETECTION          0x00000020u
#define TK_IRQ_ALL                0x0000003Fu

/* Per-carrier settings */
#define TK_CARRIER_BASE(c)        (0x1000u + 0x400u * (unsigned)(c))
#define TK_ACTIVE_OFFSET          0x0200u
#define TK_MODE_OFFSET            0x000u
#define TK_WINDOW_OFFSET          0x004u
#define TK_DEADLINE_OFFSET        0x008u
#define TK_THRESHOLD_OFFSET       0x00Cu
#define TK_SIZES_OFFSET           0x010u
#define TK_RNTI_OFFSET(r)         (0x020u + 4u * (unsigned)(r))
#define TK_CAND_OFFSET(i)         (0x100u + 4u * (unsigned)(i))
#define TK_RNTIS                  8u
#define TK_CANDS                  48u

#define TK_MODE(c)                (TK_CARRIER_BASE(c) + TK_MODE_OFFSET)
#define TK_WINDOW(c)              (TK_CARRIER_BASE(c) + TK_WINDOW_OFFSET)
#define TK_DEADLINE(c)            (TK_CARRIER_BASE(c) + TK_DEADLINE_OFFSET)
#define TK_THRESHOLD(c)           (TK_CARRIER_BASE(c) + TK_THRESHOLD_OFFSET)
#define TK_SIZES(c)               (TK_CARRIER_BASE(c) + TK_SIZES_OFFSET)
#define TK_RNTI(c, r)             (TK_CARRIER_BASE(c) + TK_RNTI_OFFSET(r))
#define TK_CAND(c, i)             (TK_CARRIER_BASE(c) + TK_CAND_OFFSET(i))
#define TK_ACTIVE(addr)           ((addr) + TK_ACTIVE_OFFSET)

/* MODE fields */
#define TK_MODE_ENABLE_SHIFT      0u
#define TK_MODE_ENABLE_MASK       0x00000001u
#define TK_MODE_MODE_SHIFT        1u
#define TK_MODE_MODE_MASK         0x00000006u
#define TK_MODE_LIST_LOG_SHIFT    4u
#define TK_MODE_LIST_LOG_MASK     0x00000030u
#define TK_MODE_EARLY_TERM_SHIFT  6u
#define TK_MODE_EARLY_TERM_MASK   0x00000040u
#define TK_JOB_BLIND              0u
#define TK_JOB_KNOWN              1u
#define TK_JOB_BROADCAST          2u

/* WINDOW fields */
#define TK_WINDOW_BASE_SHIFT      0u
#define TK_WINDOW_BASE_MASK       0x00000003u
#define TK_WINDOW_COUNT_SHIFT     2u
#define TK_WINDOW_COUNT_MASK      0x0000001Cu
#define TK_QUARTERS               4u

/* THRESHOLD and SIZES fields */
#define TK_THRESHOLD_MASK         0x0000FFFFu
#define TK_SIZES_SHIFT(s)         (8u * (unsigned)(s))
#define TK_SIZES_MASK(s)          (0xFFu << TK_SIZES_SHIFT(s))

/* RNTI fields */
#define TK_RNTI_VALUE_SHIFT       0u
#define TK_RNTI_VALUE_MASK        0x0000FFFFu
#define TK_RNTI_ENABLE_SHIFT      16u
#define TK_RNTI_ENABLE_MASK       0x00010000u

/* CAND fields */
#define TK_CAND_FIRST_CCE_SHIFT   0u
#define TK_CAND_FIRST_CCE_MASK    0x0000007Fu
#define TK_CAND_AL_CODE_SHIFT     7u
#define TK_CAND_AL_CODE_MASK      0x00000380u
#define TK_CAND_SIZE_MASK_SHIFT   12u
#define TK_CAND_SIZE_MASK_MASK    0x0000F000u
#define TK_CAND_RNTI_MASK_SHIFT   16u
#define TK_CAND_RNTI_MASK_MASK    0x00FF0000u
#define TK_CAND_VALID_SHIFT       31u
#define TK_CAND_VALID_MASK        0x80000000u

/* Record layout, five 64-bit beats */
#define TK_RECORD_BEATS           5u

/* Beat 0 fields */
#define TK_REC_STATUS_SHIFT       0u
#define TK_REC_STATUS_MASK        0x000000000000000Full
#define TK_REC_REASON_SHIFT       4u
#define TK_REC_REASON_MASK        0x00000000000000F0ull
#define TK_REC_CARRIER_SHIFT      8u
#define TK_REC_CARRIER_MASK       0x0000000000000300ull
#define TK_REC_ATTEMPT_SHIFT      10u
#define TK_REC_ATTEMPT_MASK       0x000000000000FC00ull
#define TK_REC_CANDIDATE_SHIFT    16u
#define TK_REC_CANDIDATE_MASK     0x00000000003F0000ull
#define TK_REC_SIZE_INDEX_SHIFT   22u
#define TK_REC_SIZE_INDEX_MASK    0x0000000000C00000ull
#define TK_REC_FIRST_CCE_SHIFT    24u
#define TK_REC_FIRST_CCE_MASK     0x000000007F000000ull
#define TK_REC_LAST_SHIFT         31u
#define TK_REC_LAST_MASK          0x0000000080000000ull
#define TK_REC_AL_CODE_SHIFT      32u
#define TK_REC_AL_CODE_MASK       0x0000000700000000ull
#define TK_REC_SIZE_SHIFT         35u
#define TK_REC_SIZE_MASK          0x000007F800000000ull
#define TK_REC_RNTI_INDEX_SHIFT   43u
#define TK_REC_RNTI_INDEX_MASK    0x0000380000000000ull
#define TK_REC_DUPLICATE_OF_SHIFT 47u
#define TK_REC_DUPLICATE_OF_MASK  0x001F800000000000ull
#define TK_REC_LIST_LOG_SHIFT     53u
#define TK_REC_LIST_LOG_MASK      0x00E0000000000000ull
#define TK_REC_REJECT_COUNT_SHIFT 56u
#define TK_REC_REJECT_COUNT_MASK  0xFF00000000000000ull

/* Beat 1 fields */
#define TK_REC_TIMESTAMP_SHIFT    0u
#define TK_REC_TIMESTAMP_MASK     0x00000000FFFFFFFFull
#define TK_REC_METRIC_SHIFT       32u
#define TK_REC_METRIC_MASK        0x0000FFFF00000000ull
#define TK_REC_PREDICTED_SHIFT    48u
#define TK_REC_PREDICTED_MASK     0xFFFF000000000000ull

/* Beat 2 to 4 fields; payload bit a_i sits in beat 2 + (i + 16) / 64 */
#define TK_REC_MEASURED_SHIFT     0u
#define TK_REC_MEASURED_MASK      0x000000000000FFFFull
#define TK_REC_PAYLOAD_BIT_OFFSET 16u
#define TK_REC_PAYLOAD_BITS_MAX   140u

/* Record status codes */
#define TK_REC_STATUS_DETECTED        0u
#define TK_REC_STATUS_NOT_FOUND       1u
#define TK_REC_STATUS_SCREENED        2u
#define TK_REC_STATUS_DUPLICATE       3u
#define TK_REC_STATUS_INVALID         4u
#define TK_REC_STATUS_REJECTED        5u

/* Record reason codes */
#define TK_REC_REASON_NONE            0u
#define TK_REC_REASON_NO_SLOT         1u
#define TK_REC_REASON_LATE_TRIGGER    2u
#define TK_REC_REASON_DEADLINE        3u
#define TK_REC_REASON_IN_FLIGHT       4u
#define TK_REC_REASON_WINDOW          5u
#define TK_REC_REASON_EMPTY           6u
#define TK_REC_REASON_TOO_MANY        7u
#define TK_REC_REASON_K_OVER_E        8u
#define TK_REC_REASON_CCE_RANGE       9u
#define TK_REC_REASON_AL              10u
#define TK_REC_REASON_SIZE            11u
#define TK_REC_REASON_INCOMPLETE      12u
#define TK_REC_REASON_UNDECIDED       13u

#endif
