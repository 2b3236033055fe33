/* Flameback-APC register map */
#ifndef FBK_APC_REGS_H
#define FBK_APC_REGS_H

#include <stdint.h>
#include <string.h>

/* Register offsets, in bytes from the APB base */
#define APC_ID              0x000u
#define APC_CMD             0x004u
#define APC_STATUS          0x008u
#define APC_IRQ_STATUS      0x00Cu
#define APC_IRQ_ENABLE      0x010u
#define APC_CAUSE           0x014u
#define APC_NEED            0x018u
#define APC_SH_N            0x020u
#define APC_SH_K            0x024u
#define APC_SH_MODE         0x028u
#define APC_SH_SIGMA2       0x02Cu
#define APC_SH_R0           0x030u
#define APC_SH_L            0x034u
#define APC_SH_M            0x038u
#define APC_SH_CHMASK       0x03Cu
#define APC_SH_PRI_CYC      0x040u
#define APC_ACT_OFFSET      0x040u
#define APC_ACT_N           (APC_SH_N + APC_ACT_OFFSET)
#define APC_ACT_K           (APC_SH_K + APC_ACT_OFFSET)
#define APC_ACT_MODE        (APC_SH_MODE + APC_ACT_OFFSET)
#define APC_ACT_SIGMA2      (APC_SH_SIGMA2 + APC_ACT_OFFSET)
#define APC_ACT_R0          (APC_SH_R0 + APC_ACT_OFFSET)
#define APC_ACT_L           (APC_SH_L + APC_ACT_OFFSET)
#define APC_ACT_M           (APC_SH_M + APC_ACT_OFFSET)
#define APC_ACT_CHMASK      (APC_SH_CHMASK + APC_ACT_OFFSET)
#define APC_ACT_PRI_CYC     (APC_SH_PRI_CYC + APC_ACT_OFFSET)
#define APC_ES_LO           0x090u
#define APC_ES_HI           0x094u
#define APC_INV_ES          0x098u
#define APC_SQRT_ES         0x09Cu
#define APC_CNT_OVERRUN     0x0A0u
#define APC_CNT_INACT       0x0A4u
#define APC_CNT_FRAMING     0x0A8u
#define APC_CNT_SAT         0x0ACu
#define APC_CNT_REFUSED     0x0B0u
#define APC_CNT_COMMIT_REF  0x0B4u
#define APC_CNT_RECORDS     0x0B8u
#define APC_CNT_CLAMP       0x0BCu
#define APC_CNT_FPSAT       0x0C0u
#define APC_PRI_SEQ         0x0C4u
#define APC_SH_TAP0         0x100u
#define APC_ACT_TAP0        0x180u
#define APC_SH_TAP(i)       (APC_SH_TAP0 + 4u * (i))
#define APC_ACT_TAP(i)      (APC_ACT_TAP0 + 4u * (i))
#define APC_NUM_TAPS        32u

#define APC_ID_VALUE        0x46424B02u

/* CMD: write exactly one of these */
#define APC_CMD_COMMIT  (1u << 0)
#define APC_CMD_ABORT   (1u << 1)

/* STATUS */
#define APC_STATUS_ACT_VALID   (1u << 0)
#define APC_STATUS_PENDING     (1u << 1)
#define APC_STATUS_BANK_BUSY(b) (1u << (2u + (b)))
#define APC_STATUS_PROCESSING  (1u << 4)

/* CAUSE, the first failing check of a refused COMMIT */
#define APC_CAUSE_MASK_FIELD   0xFu
#define APC_CAUSE_NONE         0u
#define APC_CAUSE_PENDING      1u
#define APC_CAUSE_RANGE        2u
#define APC_CAUSE_MASK         3u
#define APC_CAUSE_SIGMA2       4u
#define APC_CAUSE_ZERO_ENERGY  5u
#define APC_CAUSE_BUDGET       6u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define APC_IRQ_DROP_OVERRUN    (1u << 0)
#define APC_IRQ_DROP_INACTIVE   (1u << 1)
#define APC_IRQ_FRAMING         (1u << 2)
#define APC_IRQ_SATURATION      (1u << 3)
#define APC_IRQ_REFUSED_WRITE   (1u << 4)
#define APC_IRQ_COMMIT_REFUSED  (1u << 5)
#define APC_IRQ_SWAP_DONE       (1u << 6)
#define APC_IRQ_PIVOT_CLAMP     (1u << 7)
#define APC_IRQ_FP_SATURATED    (1u << 8)
#define APC_IRQ_ALL             0x1FFu

/* Shadow and active set fields, each at bit 0 of its register */
#define APC_N_MASK        0x3Fu
#define APC_K_MASK        0x3u
#define APC_R0_MASK       0xFFFu
#define APC_L_MASK        0x7FFu
#define APC_M_MASK        0xFFFu
#define APC_CHMASK_MASK   0xFFu
#define APC_PRI_CYC_MASK  0xFFFFFFu
#define APC_NEED_MASK     0xFFFFFFu
#define APC_ES_HI_MASK    0x1Fu

/* SH_MODE and ACT_MODE */
#define APC_MODE_ALPHA_HALF  (1u << 0)
#define APC_MODE_GC          (1u << 1)

/* Limits that COMMIT checks */
#define APC_N_MIN        4u
#define APC_N_MAX        32u
#define APC_L_MAX        1024u
#define APC_POS_MAX      4096u
#define APC_SIGMA2_MIN   0x37800000u  /* 2^-16 */
#define APC_SIGMA2_MAX   0x53800000u  /* 2^40 */

/* Counters stop at their maximum, PRI_SEQ wraps */
#define APC_CNT_MAX       0xFFFFu
#define APC_PRI_SEQ_MASK  0xFFFFu

/* A tap word: I in bits 15..0, Q in bits 31..16 */
#define APC_TAP(i_part, q_part) \
    ((uint32_t)(uint16_t)(i_part) | ((uint32_t)(uint16_t)(q_part) << 16))

/* SH_SIGMA2 from a float. The format at F = 24 is binary32 with no
   infinity, NaN or subnormal, so a positive normal float has the same bits. */
static inline uint32_t apc_sigma2_word(float sigma2)
{
    uint32_t word;
    memcpy(&word, &sigma2, sizeof word);
    return word;
}

/* Float of a word read from ACT_SIGMA2, INV_ES or SQRT_ES, for words below
   exponent field 255 */
static inline float apc_word_float(uint32_t word)
{
    float value;
    memcpy(&value, &word, sizeof value);
    return value;
}

#endif /* FBK_APC_REGS_H */
