/* Register header lookup for the control plane test */

#include <string.h>

#include "../../../sw/dn_mmse_regs.h"

struct dn_regs_entry {
    const char *name;
    unsigned value;
};

#define DN_ENTRY(expr) { #expr, (unsigned)(expr) }

static const struct dn_regs_entry dn_regs_table[] = {
    DN_ENTRY(DN_MMSE_ID),
    DN_ENTRY(DN_MMSE_PARAM),
    DN_ENTRY(DN_MMSE_COMMIT),
    DN_ENTRY(DN_MMSE_COMMIT_STATUS),
    DN_ENTRY(DN_MMSE_SLOT_STATUS),
    DN_ENTRY(DN_MMSE_ESTIMATE),
    DN_ENTRY(DN_MMSE_IRQ_STATUS),
    DN_ENTRY(DN_MMSE_IRQ_ENABLE),
    DN_ENTRY(DN_MMSE_CTR_CLEAR),
    DN_ENTRY(DN_MMSE_INTAKE_LEAD),
    DN_ENTRY(DN_MMSE_SH_NRB),
    DN_ENTRY(DN_MMSE_SH_BUDGET),
    DN_ENTRY(DN_MMSE_SH_DET_FLOOR),
    DN_ENTRY(DN_MMSE_SH_OUT_SHIFT),
    DN_ENTRY(DN_MMSE_ACT_NRB),
    DN_ENTRY(DN_MMSE_ACT_BUDGET),
    DN_ENTRY(DN_MMSE_ACT_DET_FLOOR),
    DN_ENTRY(DN_MMSE_ACT_OUT_SHIFT),
    DN_ENTRY(DN_MMSE_CTR(5)),
    DN_ENTRY(DN_MMSE_SH_DESC(3,2)),
    DN_ENTRY(DN_MMSE_ACT_DESC(15,3)),
    DN_ENTRY(DN_MMSE_ID_VALUE),
    DN_ENTRY(DN_MMSE_INTAKE_LEAD_RESET),
    DN_ENTRY(DN_MMSE_SH_BUDGET_RESET),
    DN_ENTRY(DN_MMSE_SH_DET_FLOOR_RESET),
    DN_ENTRY(DN_MMSE_SH_OUT_SHIFT_RESET),
    DN_ENTRY(DN_MMSE_VAL_OK),
    DN_ENTRY(DN_MMSE_VAL_ILLEGAL_FIELD),
    DN_ENTRY(DN_MMSE_VAL_PRB_RANGE),
    DN_ENTRY(DN_MMSE_VAL_LAYERS_ANT),
    DN_ENTRY(DN_MMSE_VAL_OVERLAP),
    DN_ENTRY(DN_MMSE_VAL_OVER_BUDGET),
    DN_ENTRY(DN_MMSE_IRQ_COMMIT_APPLIED),
    DN_ENTRY(DN_MMSE_IRQ_COMMIT_REJECTED),
    DN_ENTRY(DN_MMSE_IRQ_LATE),
    DN_ENTRY(DN_MMSE_IRQ_NEAR_SINGULAR),
    DN_ENTRY(DN_MMSE_IRQ_EST_ERROR),
    DN_ENTRY(DN_MMSE_IRQ_EPOCH_MISMATCH),
    DN_ENTRY(DN_MMSE_IRQ_SHADOW_LOCKED),
    DN_ENTRY(DN_MMSE_IRQ_UNKNOWN_SLOT),
    DN_ENTRY(DN_MMSE_CTR_SHADOW_LOCKED),
    DN_ENTRY(DN_MMSE_CTR_COMMIT_APPLIED),
    DN_ENTRY(DN_MMSE_CTR_COMMIT_REJECTED),
    DN_ENTRY(DN_MMSE_DESC_LAYERS_SHIFT),
    DN_ENTRY(DN_MMSE_DESC_GRAN_SHIFT),
    DN_ENTRY(DN_MMSE_DESC_PRB_START_SHIFT),
    DN_ENTRY(DN_MMSE_DESC_PRB_START_MASK),
    DN_ENTRY(DN_MMSE_COMMIT_STATUS_CODE_SHIFT),
    DN_ENTRY(DN_MMSE_COMMIT_STATUS_INDEX_SHIFT),
    DN_ENTRY(DN_MMSE_COMMIT_STATUS_VALID),
    DN_ENTRY(DN_MMSE_SLOT_STATUS_SLOT_SHIFT),
    DN_ENTRY(DN_MMSE_SLOT_STATUS_SEEN),
    DN_ENTRY(DN_MMSE_NCTR),
    DN_ENTRY(DN_MMSE_CTR(20)),
    DN_ENTRY(DN_MMSE_CTR_RE_MISSING),
    DN_ENTRY(DN_MMSE_CTR_RE_TRUNCATED),
    DN_ENTRY(DN_MMSE_FLAG_EST_MISSING),
    DN_ENTRY(DN_MMSE_FLAG_TRUNCATED),
};

#ifdef __cplusplus
extern "C" int dn_c_regs_value(const char *name);
#endif

/* Return the value of a header expression by its text, or -1 if it is not listed */
int dn_c_regs_value(const char *name)
{
    size_t k;
    for (k = 0; k < sizeof dn_regs_table / sizeof dn_regs_table[0]; k++) {
        if (strcmp(dn_regs_table[k].name, name) == 0) {
            return (int)dn_regs_table[k].value;
        }
    }
    return -1;
}
