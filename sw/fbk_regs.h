/* Flameback-DPC register map */
#ifndef FBK_REGS_H
#define FBK_REGS_H

/* Register offsets, in bytes from the APB base */
#define FBK_ID           0x000u
#define FBK_CMD          0x004u
#define FBK_STATUS       0x008u
#define FBK_IRQ_STATUS   0x00Cu
#define FBK_IRQ_ENABLE   0x010u
#define FBK_CAUSE        0x014u
#define FBK_SH_M         0x020u
#define FBK_SH_NREC      0x024u
#define FBK_SH_MODE      0x028u
#define FBK_SH_CHMASK    0x02Cu
#define FBK_SH_GATE_ST   0x030u
#define FBK_SH_GATE_LEN  0x034u
#define FBK_SH_PRI_CYC   0x038u
#define FBK_SH_NFFT      0x040u
#define FBK_SH_U         0x044u
#define FBK_SH_LU        0x048u
#define FBK_ACT_M        0x060u
#define FBK_ACT_NREC     0x064u
#define FBK_ACT_MODE     0x068u
#define FBK_ACT_CHMASK   0x06Cu
#define FBK_ACT_WAVE     0x070u
#define FBK_SLOT0_EU_LO  0x080u
#define FBK_SLOT0_EU_HI  0x084u
#define FBK_SLOT0_G      0x088u
#define FBK_SLOT1_EU_LO  0x090u
#define FBK_SLOT1_EU_HI  0x094u
#define FBK_SLOT1_G      0x098u
#define FBK_CNT_OVERRUN  0x0A0u
#define FBK_CNT_INACT    0x0A4u
#define FBK_CNT_FRAMING  0x0A8u
#define FBK_CNT_SHORT    0x0ACu
#define FBK_CNT_SAT      0x0B0u
#define FBK_CNT_REFUSED  0x0B4u
#define FBK_CNT_WLAST    0x0B8u
#define FBK_CNT_RECORDS  0x0BCu
#define FBK_PRI_SEQ      0x0C0u
#define FBK_NOISE_BASE   0x100u

/* Noise registers of channel c (0 to 7). Reading NOISE_LO captures the other
   three words of the same channel, so read it first. */
#define FBK_NOISE_STRIDE  0x010u
#define FBK_NOISE_LO(c)   (FBK_NOISE_BASE + (c) * FBK_NOISE_STRIDE + 0x0u)
#define FBK_NOISE_MID(c)  (FBK_NOISE_BASE + (c) * FBK_NOISE_STRIDE + 0x4u)
#define FBK_NOISE_HI(c)   (FBK_NOISE_BASE + (c) * FBK_NOISE_STRIDE + 0x8u)
#define FBK_NOISE_CNT(c)  (FBK_NOISE_BASE + (c) * FBK_NOISE_STRIDE + 0xCu)
#define FBK_NUM_CH        8u

/* Slot registers of slot s (0 or 1) */
#define FBK_SLOT_STRIDE  0x010u
#define FBK_SLOT_EU_LO(s) (FBK_SLOT0_EU_LO + (s) * FBK_SLOT_STRIDE)
#define FBK_SLOT_EU_HI(s) (FBK_SLOT0_EU_HI + (s) * FBK_SLOT_STRIDE)
#define FBK_SLOT_G(s)     (FBK_SLOT0_G + (s) * FBK_SLOT_STRIDE)

#define FBK_ID_VALUE     0x46424B01u

/* CMD: write exactly one bit */
#define FBK_CMD_REG_COMMIT   (1u << 0)
#define FBK_CMD_WAVE_COMMIT  (1u << 1)
#define FBK_CMD_ABORT        (1u << 2)

/* STATUS */
#define FBK_STATUS_ACT_VALID_SHIFT  0u
#define FBK_STATUS_ACT_VALID_MASK   0x1u
#define FBK_STATUS_PENDING_SHIFT    1u
#define FBK_STATUS_PENDING_MASK     0x1u
#define FBK_STATUS_ACT_SLOT_SHIFT   2u
#define FBK_STATUS_ACT_SLOT_MASK    0x1u
#define FBK_STATUS_SLOT0_SHIFT      3u
#define FBK_STATUS_SLOT0_MASK       0x7u
#define FBK_STATUS_SLOT1_SHIFT      6u
#define FBK_STATUS_SLOT1_MASK       0x7u
#define FBK_STATUS_SHADOW_SHIFT     9u
#define FBK_STATUS_SHADOW_MASK      0x1u
#define FBK_STATUS_SLOT_SHIFT(s)    (FBK_STATUS_SLOT0_SHIFT + 3u * (s))

/* Slot states in STATUS */
#define FBK_SLOT_FREE       0u
#define FBK_SLOT_COMPUTING  1u
#define FBK_SLOT_READY      2u
#define FBK_SLOT_ACTIVE     3u
#define FBK_SLOT_RETIRED    4u

/* CAUSE */
#define FBK_CAUSE_FIELD_MASK   0xFu
#define FBK_CAUSE_NONE         0u
#define FBK_CAUSE_PENDING      1u
#define FBK_CAUSE_RANGE        2u
#define FBK_CAUSE_FILL         3u
#define FBK_CAUSE_MASK         4u
#define FBK_CAUSE_BUDGET       5u
#define FBK_CAUSE_NOT_LOADED   6u
#define FBK_CAUSE_SLOT_BUSY    7u
#define FBK_CAUSE_ZERO_ENERGY  8u
#define FBK_CAUSE_GAIN_LEN     9u
#define FBK_CAUSE_NO_ACTIVE    10u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define FBK_IRQ_DROP_OVERRUN    (1u << 0)
#define FBK_IRQ_DROP_INACTIVE   (1u << 1)
#define FBK_IRQ_FRAMING         (1u << 2)
#define FBK_IRQ_SHORT_PRI       (1u << 3)
#define FBK_IRQ_SATURATION      (1u << 4)
#define FBK_IRQ_REFUSED_WRITE   (1u << 5)
#define FBK_IRQ_WLAST           (1u << 6)
#define FBK_IRQ_COMMIT_REFUSED  (1u << 7)
#define FBK_IRQ_SWAP_DONE       (1u << 8)
#define FBK_IRQ_SHADOW_READY    (1u << 9)
#define FBK_IRQ_NOISE_READY     (1u << 10)
#define FBK_IRQ_ALL             0x7FFu

/* Shadow and active set fields, each at bit 0 of its register */
#define FBK_M_MASK         0xFFFu
#define FBK_NREC_MASK      0x1FFFu
#define FBK_CHMASK_MASK    0xFFu
#define FBK_GATE_MASK      0x7FFFu
#define FBK_PRI_CYC_MASK   0xFFFFFFu
#define FBK_NFFT_MASK      0xFu
#define FBK_U_MASK         0x3u
#define FBK_LU_MASK        0x7FFFu

/* SH_MODE and ACT_MODE */
#define FBK_MODE_REAL  (1u << 0)
#define FBK_MODE_ZMF   (1u << 1)

/* ACT_WAVE */
#define FBK_WAVE_NFFT_SHIFT  0u
#define FBK_WAVE_NFFT_MASK   0xFu
#define FBK_WAVE_U_SHIFT     4u
#define FBK_WAVE_U_MASK      0x3u
#define FBK_WAVE_LU_SHIFT    6u
#define FBK_WAVE_LU_MASK     0x7FFFu

/* SLOTx_EU_HI holds E_u bits 45..32 */
#define FBK_EU_HI_MASK  0x3FFFu

/* SLOTx_G: gm unsigned, eg two's complement */
#define FBK_G_MANT_SHIFT  0u
#define FBK_G_MANT_MASK   0x3FFFFu
#define FBK_G_EXP_SHIFT   18u
#define FBK_G_EXP_MASK    0x1FFu

/* NOISE_HI holds sum bits 77..64, NOISE_CNT the bins in the sum */
#define FBK_NOISE_HI_MASK   0x3FFFu
#define FBK_NOISE_CNT_MASK  0x7FFFu

/* Counters stop at their maximum, PRI_SEQ wraps */
#define FBK_CNT_MAX       0xFFFFu
#define FBK_PRI_SEQ_MASK  0xFFFFu

/* Field access */
#define FBK_GET(reg, name) (((reg) >> name##_SHIFT) & name##_MASK)
#define FBK_SET(name, val) (((val) & name##_MASK) << name##_SHIFT)

#endif /* FBK_REGS_H */
