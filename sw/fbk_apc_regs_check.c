/* Compile check of the adaptive engine's register header against the register map */
#include <assert.h>
#include <stdint.h>

#include "fbk_apc_regs.h"

static_assert(APC_ID == 0x000u, "ID");
static_assert(APC_CMD == 0x004u, "CMD");
static_assert(APC_STATUS == 0x008u, "STATUS");
static_assert(APC_IRQ_STATUS == 0x00Cu, "IRQ_STATUS");
static_assert(APC_IRQ_ENABLE == 0x010u, "IRQ_ENABLE");
static_assert(APC_CAUSE == 0x014u, "CAUSE");
static_assert(APC_NEED == 0x018u, "NEED");
static_assert(APC_SH_N == 0x020u, "SH_N");
static_assert(APC_SH_SIGMA2 == 0x02Cu, "SH_SIGMA2");
static_assert(APC_SH_PRI_CYC == 0x040u, "SH_PRI_CYC");
static_assert(APC_ACT_N == 0x060u, "ACT_N");
static_assert(APC_ACT_PRI_CYC == 0x080u, "ACT_PRI_CYC");
static_assert(APC_ES_LO == 0x090u, "ES_LO");
static_assert(APC_SQRT_ES == 0x09Cu, "SQRT_ES");
static_assert(APC_CNT_OVERRUN == 0x0A0u, "CNT_OVERRUN");
static_assert(APC_CNT_COMMIT_REF == 0x0B4u, "CNT_COMMIT_REF");
static_assert(APC_CNT_FPSAT == 0x0C0u, "CNT_FPSAT");
static_assert(APC_PRI_SEQ == 0x0C4u, "PRI_SEQ");
static_assert(APC_SH_TAP(31) == 0x17Cu, "last shadow tap");
static_assert(APC_ACT_TAP(0) == APC_SH_TAP(APC_NUM_TAPS), "active taps follow the shadow taps");
static_assert(APC_ACT_TAP(31) == 0x1FCu, "last active tap");
static_assert(APC_ID_VALUE == 0x46424B02u, "ID value");
static_assert(APC_STATUS_BANK_BUSY(1) == 0x8u, "bank 1 busy");
static_assert(APC_IRQ_ALL == (APC_IRQ_FP_SATURATED << 1) - 1u, "IRQ bits");
static_assert(APC_CAUSE_BUDGET <= APC_CAUSE_MASK_FIELD, "CAUSE field");
static_assert(APC_N_MAX <= APC_N_MASK && APC_L_MAX <= APC_L_MASK, "N and L fields");
static_assert(APC_POS_MAX - 1u == APC_R0_MASK, "R0 field");
static_assert(APC_TAP(-1, 1) == 0x0001FFFFu, "tap halves");
static_assert(APC_SIGMA2_MIN == (127u - 16u) << 23, "least sigma2");
static_assert(APC_SIGMA2_MAX == (127u + 40u) << 23, "largest sigma2");
static_assert(sizeof(float) == sizeof(uint32_t), "float is a 32-bit word");

/* sigma2 = 1.0 gives the word of 2^0 */
int apc_sigma2_one_ok(void)
{
    return apc_sigma2_word(1.0f) == 0x3F800000u && apc_word_float(0x3F800000u) == 1.0f;
}
