/* Dunite-MMSE register map */

#ifndef DN_MMSE_REGS_H
#define DN_MMSE_REGS_H

/* Register byte offsets */
#define DN_MMSE_ID                0x000u
#define DN_MMSE_PARAM             0x004u
#define DN_MMSE_VERSION           0x008u
#define DN_MMSE_COMMIT            0x010u
#define DN_MMSE_COMMIT_STATUS     0x014u
#define DN_MMSE_SLOT_STATUS       0x018u
#define DN_MMSE_ESTIMATE          0x01Cu
#define DN_MMSE_IRQ_STATUS        0x020u
#define DN_MMSE_IRQ_ENABLE        0x024u
#define DN_MMSE_CTR_CLEAR         0x028u
#define DN_MMSE_ABORT             0x02Cu
#define DN_MMSE_INTAKE_LEAD       0x030u
#define DN_MMSE_SH_NRB            0x040u
#define DN_MMSE_SH_BUDGET         0x044u
#define DN_MMSE_SH_DET_FLOOR      0x048u
#define DN_MMSE_SH_OUT_SHIFT      0x04Cu
#define DN_MMSE_ACT_NRB           0x050u
#define DN_MMSE_ACT_BUDGET        0x054u
#define DN_MMSE_ACT_DET_FLOOR     0x058u
#define DN_MMSE_ACT_OUT_SHIFT     0x05Cu
#define DN_MMSE_CTR_BASE          0x080u
#define DN_MMSE_SH_DESC_BASE      0x100u
#define DN_MMSE_ACT_DESC_BASE     0x200u

#define DN_MMSE_NCTR              25u
#define DN_MMSE_NALLOC            16u

/* Counter i, descriptor a word w */
#define DN_MMSE_CTR(i)            (DN_MMSE_CTR_BASE + 4u * (unsigned)(i))
#define DN_MMSE_SH_DESC(a, w)     (DN_MMSE_SH_DESC_BASE + 16u * (unsigned)(a) + 4u * (unsigned)(w))
#define DN_MMSE_ACT_DESC(a, w)    (DN_MMSE_ACT_DESC_BASE + 16u * (unsigned)(a) + 4u * (unsigned)(w))

/* Descriptor words */
#define DN_MMSE_DESC_CTRL         0u
#define DN_MMSE_DESC_COUNT        1u
#define DN_MMSE_DESC_NOISE        2u
#define DN_MMSE_DESC_MASK         3u

/* Reset values */
#define DN_MMSE_ID_VALUE               0x444E4D31u
#define DN_MMSE_VERSION_VALUE          0x00000100u
#define DN_MMSE_INTAKE_LEAD_RESET      2048u
#define DN_MMSE_SH_BUDGET_RESET        11880u
#define DN_MMSE_SH_DET_FLOOR_RESET     16u
#define DN_MMSE_SH_OUT_SHIFT_RESET     12u

/* PARAM fields */
#define DN_MMSE_PARAM_NANT_SHIFT       0u
#define DN_MMSE_PARAM_NANT_MASK        0x0000003Fu
#define DN_MMSE_PARAM_NLAYER_SHIFT     8u
#define DN_MMSE_PARAM_NLAYER_MASK      0x00000F00u
#define DN_MMSE_PARAM_NRB_MAX_SHIFT    16u
#define DN_MMSE_PARAM_NRB_MAX_MASK     0x01FF0000u

/* VERSION fields */
#define DN_MMSE_VERSION_MAJOR_SHIFT    8u
#define DN_MMSE_VERSION_MAJOR_MASK     0x0000FF00u
#define DN_MMSE_VERSION_MINOR_SHIFT    0u
#define DN_MMSE_VERSION_MINOR_MASK     0x000000FFu

/* Command bits, ABORT and ESTIMATE */
#define DN_MMSE_COMMIT_REQUEST         0x00000001u
#define DN_MMSE_CTR_CLEAR_ALL          0x00000001u
#define DN_MMSE_ABORT_REQUEST          0x00000001u
#define DN_MMSE_ABORT_BUSY             0x00000001u
#define DN_MMSE_ESTIMATE_MASK          0x000FFFFFu

/* COMMIT_STATUS fields */
#define DN_MMSE_COMMIT_STATUS_STATE_SHIFT   0u
#define DN_MMSE_COMMIT_STATUS_STATE_MASK    0x00000003u
#define DN_MMSE_COMMIT_STATUS_CODE_SHIFT    4u
#define DN_MMSE_COMMIT_STATUS_CODE_MASK     0x000000F0u
#define DN_MMSE_COMMIT_STATUS_INDEX_SHIFT   8u
#define DN_MMSE_COMMIT_STATUS_INDEX_MASK    0x00000F00u
#define DN_MMSE_COMMIT_STATUS_VALID         0x00010000u

#define DN_MMSE_COMMIT_IDLE            0u
#define DN_MMSE_COMMIT_VALIDATING      1u
#define DN_MMSE_COMMIT_PENDING         2u

/* Validation result codes */
#define DN_MMSE_VAL_OK                 0u
#define DN_MMSE_VAL_ILLEGAL_FIELD      1u
#define DN_MMSE_VAL_PRB_RANGE          2u
#define DN_MMSE_VAL_LAYERS_ANT         3u
#define DN_MMSE_VAL_OVERLAP            4u
#define DN_MMSE_VAL_OVER_BUDGET        5u

/* SLOT_STATUS fields */
#define DN_MMSE_SLOT_STATUS_EPOCH_SHIFT     0u
#define DN_MMSE_SLOT_STATUS_EPOCH_MASK      0x0000000Fu
#define DN_MMSE_SLOT_STATUS_SLOT_SHIFT      8u
#define DN_MMSE_SLOT_STATUS_SLOT_MASK       0x0000FF00u
#define DN_MMSE_SLOT_STATUS_SEEN            0x00010000u

/* Interrupt bits of IRQ_STATUS and IRQ_ENABLE */
#define DN_MMSE_IRQ_COMMIT_APPLIED     0u
#define DN_MMSE_IRQ_COMMIT_REJECTED    1u
#define DN_MMSE_IRQ_LATE               2u
#define DN_MMSE_IRQ_NEAR_SINGULAR      3u
#define DN_MMSE_IRQ_EST_ERROR          4u
#define DN_MMSE_IRQ_EPOCH_MISMATCH     5u
#define DN_MMSE_IRQ_SHADOW_LOCKED      6u
#define DN_MMSE_IRQ_UNKNOWN_SLOT       7u
#define DN_MMSE_IRQ_ABORT_DONE         8u
#define DN_MMSE_IRQ_MASK               0x000001FFu

/* Counter indices */
#define DN_MMSE_CTR_RE_OUT             0u
#define DN_MMSE_CTR_RE_UNCOVERED       1u
#define DN_MMSE_CTR_RE_LATE            2u
#define DN_MMSE_CTR_RE_EPOCH           3u
#define DN_MMSE_CTR_RE_UNKNOWN         4u
#define DN_MMSE_CTR_RE_MISSING         5u
#define DN_MMSE_CTR_GRAN_ACCEPTED      6u
#define DN_MMSE_CTR_GRAN_OLD           7u
#define DN_MMSE_CTR_GRAN_ORDER         8u
#define DN_MMSE_CTR_GRAN_MISSING       9u
#define DN_MMSE_CTR_GRAN_EPOCH         10u
#define DN_MMSE_CTR_GRAN_SINGULAR      11u
#define DN_MMSE_CTR_SHADOW_LOCKED      12u
#define DN_MMSE_CTR_COMMIT_APPLIED     13u
#define DN_MMSE_CTR_COMMIT_REJECTED    14u
#define DN_MMSE_CTR_BANK_EXPIRED       15u
#define DN_MMSE_CTR_RE_EQUALIZED       16u
#define DN_MMSE_CTR_RE_ABORTED         17u
#define DN_MMSE_CTR_GRAN_ABORTED       18u
#define DN_MMSE_CTR_ABORT_DONE         19u
#define DN_MMSE_CTR_RE_TRUNCATED       20u
#define DN_MMSE_CTR_COV_ACCEPTED       21u
#define DN_MMSE_CTR_COV_DROPPED        22u
#define DN_MMSE_CTR_COV_MISSING        23u
#define DN_MMSE_CTR_RE_COV_MISSING     24u

/* Flag bits of the output tuser flags field */
#define DN_MMSE_FLAG_NEAR_SINGULAR     0u
#define DN_MMSE_FLAG_EST_MISSING       1u
#define DN_MMSE_FLAG_EPOCH_MISMATCH    2u
#define DN_MMSE_FLAG_LATE              3u
#define DN_MMSE_FLAG_UNKNOWN_SLOT      4u
#define DN_MMSE_FLAG_ABORTED           5u
#define DN_MMSE_FLAG_TRUNCATED         6u
#define DN_MMSE_FLAG_COV_MISSING       7u

/* Global shadow and active fields */
#define DN_MMSE_NRB_MASK               0x000001FFu
#define DN_MMSE_BUDGET_MASK            0x0000FFFFu
#define DN_MMSE_DET_FLOOR_MASK         0x00FFFFFFu
#define DN_MMSE_OUT_SHIFT_MASK         0x0000001Fu
#define DN_MMSE_INTAKE_LEAD_MASK       0x0000FFFFu

/* Descriptor word 0 fields */
#define DN_MMSE_DESC_EN                0x00000001u
#define DN_MMSE_DESC_LAYERS_SHIFT      4u
#define DN_MMSE_DESC_LAYERS_MASK       0x000000F0u
#define DN_MMSE_DESC_GRAN_SHIFT        8u
#define DN_MMSE_DESC_GRAN_MASK         0x00000300u
#define DN_MMSE_DESC_IRC               0x00000400u
#define DN_MMSE_DESC_COV_GROUP_SHIFT   12u
#define DN_MMSE_DESC_COV_GROUP_MASK    0x00003000u
#define DN_MMSE_DESC_PRB_START_SHIFT   16u
#define DN_MMSE_DESC_PRB_START_MASK    0x01FF0000u

/* Descriptor word 1 */
#define DN_MMSE_DESC_PRB_COUNT_MASK    0x000001FFu

/* Granularity codes */
#define DN_MMSE_GRAN_1PRB              0u
#define DN_MMSE_GRAN_2PRB              1u
#define DN_MMSE_GRAN_4PRB              2u

/* Covariance group codes */
#define DN_MMSE_COV4                   0u
#define DN_MMSE_COV8                   1u
#define DN_MMSE_COV16                  2u
#define DN_MMSE_COV32                  3u

#endif
