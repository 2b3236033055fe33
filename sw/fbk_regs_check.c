/* Compile check of the register header against the register map */
#include <assert.h>
#include <stdint.h>

#include "fbk_regs.h"

static_assert(FBK_ID == 0x000u, "ID");
static_assert(FBK_CMD == 0x004u, "CMD");
static_assert(FBK_STATUS == 0x008u, "STATUS");
static_assert(FBK_IRQ_STATUS == 0x00Cu, "IRQ_STATUS");
static_assert(FBK_CAUSE == 0x014u, "CAUSE");
static_assert(FBK_SH_M == 0x020u, "SH_M");
static_assert(FBK_SH_PRI_CYC == 0x038u, "SH_PRI_CYC");
static_assert(FBK_SH_NFFT == 0x040u, "SH_NFFT");
static_assert(FBK_SH_LU == 0x048u, "SH_LU");
static_assert(FBK_ACT_WAVE == 0x070u, "ACT_WAVE");
static_assert(FBK_SLOT_G(1) == FBK_SLOT1_G, "slot stride");
static_assert(FBK_SLOT_EU_LO(1) == 0x090u, "SLOT1_EU_LO");
static_assert(FBK_CNT_REFUSED == 0x0B4u, "CNT_REFUSED");
static_assert(FBK_PRI_SEQ == 0x0C0u, "PRI_SEQ");
static_assert(FBK_NOISE_LO(0) == 0x100u, "NOISE_LO");
static_assert(FBK_NOISE_CNT(7) == 0x17Cu, "NOISE_CNT of channel 7");
static_assert(FBK_NOISE_MID(1) == FBK_NOISE_LO(1) + 4u, "NOISE_MID");
static_assert(FBK_NOISE_HI(2) == 0x128u, "NOISE_HI");
static_assert(FBK_NOISE_HI_MASK == (1u << (78 - 64)) - 1u, "NOISE_HI field");
static_assert(FBK_NOISE_CNT_MASK == FBK_GATE_MASK, "NOISE_CNT field");
static_assert(FBK_ID_VALUE == 0x46424B01u, "ID value");
static_assert(FBK_STATUS_SLOT_SHIFT(1) == FBK_STATUS_SLOT1_SHIFT, "slot state field");
static_assert(FBK_IRQ_ALL == (FBK_IRQ_NOISE_READY << 1) - 1u, "IRQ bits");
static_assert(FBK_CAUSE_NO_ACTIVE <= FBK_CAUSE_FIELD_MASK, "CAUSE field");
static_assert(FBK_SET(FBK_WAVE_LU, FBK_LU_MASK) == 0x1FFFC0u, "ACT_WAVE L_u field");
static_assert(FBK_GET(0x04000000u, FBK_G_EXP) == 0x100u, "SLOTx_G exponent sign bit");

uint32_t fbk_slot_state(uint32_t status, unsigned slot)
{
    return (status >> FBK_STATUS_SLOT_SHIFT(slot)) & FBK_STATUS_SLOT0_MASK;
}

/* One channel's noise estimate through a register read function, NOISE_LO first */
void fbk_noise_read(uint32_t (*rd)(uint32_t offset), unsigned chan, uint32_t sum[3], uint32_t *count)
{
    sum[0] = rd(FBK_NOISE_LO(chan));
    sum[1] = rd(FBK_NOISE_MID(chan));
    sum[2] = rd(FBK_NOISE_HI(chan)) & FBK_NOISE_HI_MASK;
    *count = rd(FBK_NOISE_CNT(chan)) & FBK_NOISE_CNT_MASK;
}
