/* ===========================================================================
 * tnx_regs.h
 * Tayberry-NEXT register map for firmware
 * ===========================================================================
 */

#ifndef TNX_REGS_H
#define TNX_REGS_H

#include <stdint.h>

/* Global registers */
#define TNX_ID               0x0000u
#define TNX_CTRL             0x0004u
#define TNX_STATUS           0x0008u
#define TNX_RAMP             0x000Cu
#define TNX_LATENCY          0x0010u
#define TNX_GUARD_MIN        0x0014u
#define TNX_GUARD_BINS       0x0018u
#define TNX_IRQ_STATUS       0x0020u
#define TNX_IRQ_ENABLE       0x0024u
#define TNX_CAL_ADDR_LO      0x0040u
#define TNX_CAL_ADDR_HI      0x0044u
#define TNX_CAL_F0_LO        0x0048u
#define TNX_CAL_F0_HI        0x004Cu
#define TNX_CAL_STEP_LO      0x0050u
#define TNX_CAL_STEP_HI      0x0054u
#define TNX_CAL_POINTS       0x0058u
#define TNX_CAL_CTRL         0x005Cu
#define TNX_CAL_STATUS       0x0060u
#define TNX_LIM_ADDR_LO      0x0080u
#define TNX_LIM_ADDR_HI      0x0084u
#define TNX_LIM_CTRL         0x0088u
#define TNX_LIM_STATUS       0x008Cu
#define TNX_LIM_INUSE        0x0090u

#define TNX_ID_VALUE         0x544E5801u

/* Context registers */
#define TNX_CTX_BASE         0x1000u
#define TNX_CTX_STRIDE       0x0100u
#define TNX_CTX(c, off)      (TNX_CTX_BASE + (uint32_t)(c) * TNX_CTX_STRIDE + (off))
#define TNX_CR_DESC(n)       (0x00u + 4u * (uint32_t)(n))
#define TNX_CR_RING_BASE_LO  0x20u
#define TNX_CR_RING_BASE_HI  0x24u
#define TNX_CR_RING_SIZE     0x28u
#define TNX_CR_RING_HEAD     0x2Cu
#define TNX_CR_RING_TAIL     0x30u
#define TNX_CR_CTRL          0x34u
#define TNX_CR_STATUS        0x38u
#define TNX_CR_POINTS_DONE   0x40u
#define TNX_CR_DEFERRALS     0x44u
#define TNX_CR_OVERFLOWS     0x48u
#define TNX_CR_WORST_MARGIN  0x4Cu

/* Register fields */
#define TNX_CTRL_ENABLE          (1u << 0)
#define TNX_STATUS_INFLIGHT      (1u << 0)
#define TNX_STATUS_CAL_BUSY      (1u << 1)
#define TNX_STATUS_LIM_BUSY      (1u << 2)
#define TNX_CAL_CTRL_LOAD        (1u << 0)
#define TNX_CAL_CTRL_SWAP        (1u << 1)
#define TNX_LIM_CTRL_LOAD        (1u << 8)
#define TNX_CR_CTRL_ABORT        (1u << 0)
#define TNX_CR_STATUS_RUNNING    (1u << 0)
#define TNX_CR_STATUS_QUEUED(s)  (((s) >> 1) & 0x7u)
#define TNX_CR_STATUS_HALTED     (1u << 4)
#define TNX_CR_STATUS_ERROR(s)   (((s) >> 8) & 0xFFu)

#define TNX_IRQ_DONE(c)          (1u << (c))
#define TNX_IRQ_ERROR(c)         (1u << (8 + (c)))
#define TNX_IRQ_CAL_DONE         (1u << 16)
#define TNX_IRQ_CAL_ERROR        (1u << 17)
#define TNX_IRQ_LIM_DONE         (1u << 18)
#define TNX_IRQ_LIM_ERROR        (1u << 19)

/* Descriptor word 0 */
#define TNX_D0_KIND(k)           (((uint32_t)(k) & 0x3u) << 0)
#define TNX_D0_STD(s)            (((uint32_t)(s) & 0x7u) << 2)
#define TNX_D0_MASK(m)           (((uint32_t)(m) & 0xFu) << 8)
#define TNX_D0_LIST              (1u << 12)
#define TNX_D0_IRQ               (1u << 13)
#define TNX_D0_LIM_EN            (1u << 14)
#define TNX_D0_LINE(l)           (((uint32_t)(l) & 0xFu) << 16)
#define TNX_D0_WEIGHT(w)         (((uint32_t)(w) & 0xFu) << 24)

/* Descriptor word 1 */
#define TNX_D1_PHASE(p)          (((uint32_t)(p) & 0xFFFFu) << 0)
#define TNX_D1_POINTS(n)         (((uint32_t)(n) & 0xFFFFu) << 16)

/* Codes */
#define TNX_KIND_RL              0u
#define TNX_KIND_NEXT            1u
#define TNX_STD_NONE             0u
#define TNX_STD_OPEN             1u
#define TNX_STD_SHORT            2u
#define TNX_STD_LOAD             3u
#define TNX_STD_THROUGH          4u

#define TNX_ERR_NONE             0u
#define TNX_ERR_QUEUE_FULL       1u
#define TNX_ERR_KIND             2u
#define TNX_ERR_STD              3u
#define TNX_ERR_POINTS           4u
#define TNX_ERR_DWELL            5u
#define TNX_ERR_SETTLE           6u
#define TNX_ERR_WEIGHT           7u
#define TNX_ERR_FREQ             8u
#define TNX_ERR_LIST_ALIGN       9u
#define TNX_ERR_MASK             10u
#define TNX_ERR_LINE_BUSY        11u
#define TNX_ERR_LIST_ENTRY       12u
#define TNX_ERR_LIST_READ        13u
#define TNX_ERR_REC_WRITE        14u

/* Limits */
#define TNX_FCW_MAX              0x71C71C71C71CULL
#define TNX_FS_HZ                1800000000.0

/* Record, 64 bytes in the result ring */
typedef struct {
    uint32_t seq;
    uint16_t fcw_lo;
    uint16_t fcw_mid;
    uint16_t fcw_hi;
    uint16_t point_index;
    uint8_t  ctx;
    uint8_t  kind_std;
    uint16_t point_flags;
    uint64_t channel[5];
    uint64_t reserved;
} tnx_record_t;

#define TNX_CH_MAG(e)            ((int32_t)((uint32_t)((e) & 0xFFFFFu) << 12) >> 12)
#define TNX_CH_PHASE(e)          ((uint16_t)(((e) >> 20) & 0xFFFFu))
#define TNX_CH_MARGIN(e)         ((int32_t)((uint32_t)(((e) >> 36) & 0xFFFFFu) << 12) >> 12)
#define TNX_CH_FLAGS(e)          ((uint8_t)((e) >> 56))

#define TNX_CHF_OVR              (1u << 0)
#define TNX_CHF_DEFERRED         (1u << 1)
#define TNX_CHF_ABORTED          (1u << 2)
#define TNX_CHF_NOLIMIT          (1u << 3)
#define TNX_CHF_CLAMPED          (1u << 4)
#define TNX_CHF_UNCORR           (1u << 5)
#define TNX_CHF_ZERO             (1u << 6)

#define TNX_PF_DEFERRED          (1u << 0)
#define TNX_PF_ABORTED           (1u << 1)
#define TNX_PF_LAST              (1u << 2)
#define TNX_PF_CLAMPED           (1u << 3)
#define TNX_PF_UNCORR            (1u << 4)

#endif
