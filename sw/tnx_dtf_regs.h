/* ===========================================================================
 * tnx_dtf_regs.h
 * Distance-to-fault engine register map for firmware
 * ===========================================================================
 */

#ifndef TNX_DTF_REGS_H
#define TNX_DTF_REGS_H

#include <stdint.h>

/* Control and status */
#define TNX_DTF_ID               0x000u
#define TNX_DTF_CTRL             0x004u
#define TNX_DTF_STATUS           0x008u
#define TNX_DTF_SUBMIT_ERR       0x00Cu
#define TNX_DTF_IRQ_STATUS       0x010u
#define TNX_DTF_IRQ_ENABLE       0x014u
#define TNX_DTF_JOB_COUNT        0x018u

/* Staging registers */
#define TNX_DTF_IN_ADDR_LO       0x040u
#define TNX_DTF_IN_ADDR_HI       0x044u
#define TNX_DTF_IN_STRIDE        0x048u
#define TNX_DTF_IN_RING          0x04Cu
#define TNX_DTF_IN_START         0x050u
#define TNX_DTF_IN_COUNT         0x054u
#define TNX_DTF_IN_MASK          0x058u
#define TNX_DTF_JOB_CTRL         0x05Cu
#define TNX_DTF_CHIRP_A          0x060u
#define TNX_DTF_CHIRP_B          0x064u
#define TNX_DTF_PHASE_G0         0x068u
#define TNX_DTF_PHASE_G1         0x06Cu
#define TNX_DTF_OUT_ADDR_LO      0x070u
#define TNX_DTF_OUT_ADDR_HI      0x074u
#define TNX_DTF_OUT_COUNT        0x078u
#define TNX_DTF_LOSS_START       0x07Cu
#define TNX_DTF_LOSS_STEP        0x080u
#define TNX_DTF_THRESHOLD        0x084u

/* Results of the last job */
#define TNX_DTF_RESULT_CODE      0x0C0u
#define TNX_DTF_RESULT_PEAK      0x0C4u
#define TNX_DTF_RESULT_PEAK_MAG  0x0C8u
#define TNX_DTF_RESULT_FIRST     0x0CCu
#define TNX_DTF_RESULT_SUBST     0x0D0u
#define TNX_DTF_RESULT_CLIP      0x0D4u
#define TNX_DTF_RESULT_WRITTEN   0x0D8u
#define TNX_DTF_RESULT_CYCLES    0x0DCu

#define TNX_DTF_ID_VALUE         0x54444601u

/* Register fields */
#define TNX_DTF_CTRL_SUBMIT          (1u << 0)
#define TNX_DTF_CTRL_ABORT           (1u << 1)
#define TNX_DTF_STATUS_RUNNING       (1u << 0)
#define TNX_DTF_STATUS_WAITING       (1u << 1)
#define TNX_DTF_STATUS_PASS(s)       (((s) >> 4) & 0x7u)
#define TNX_DTF_SUBMIT_ERR_CODE(s)   ((s) & 0xFu)
#define TNX_DTF_IRQ_DONE             (1u << 0)
#define TNX_DTF_IRQ_ERROR            (1u << 1)
#define TNX_DTF_IRQ_ABORTED          (1u << 2)
#define TNX_DTF_JOB_COUNT_VALUE(c)   ((c) & 0xFFFFu)
#define TNX_DTF_JOB_CTRL_WINDOW(w)   (((uint32_t)(w) & 0x7u) << 0)
#define TNX_DTF_JOB_CTRL_IRQ         (1u << 8)
#define TNX_DTF_RESULT_END(r)        ((r) & 0x7u)
#define TNX_DTF_RESULT_NUMBER(r)     (((r) >> 16) & 0xFFFFu)
#define TNX_DTF_RESULT_BIN(r)        ((r) & 0x7FFu)
#define TNX_DTF_RESULT_FIRST_NONE    (1u << 31)
#define TNX_DTF_RESULT_COUNT(r)      ((r) & 0xFFFu)

/* Signed fields, sign-extended from their width */
#define TNX_DTF_S20(v)               ((int32_t)((uint32_t)(v) << 12) >> 12)
#define TNX_DTF_S16(v)               ((int32_t)((uint32_t)(v) << 16) >> 16)
#define TNX_DTF_FIELD20(v)           ((uint32_t)(v) & 0xFFFFFu)
#define TNX_DTF_FIELD16(v)           ((uint32_t)(v) & 0xFFFFu)

/* Passes of STATUS */
#define TNX_DTF_PASS_IDLE        0u
#define TNX_DTF_PASS_KERNEL      1u
#define TNX_DTF_PASS_INPUT       2u
#define TNX_DTF_PASS_INVERSE     3u
#define TNX_DTF_PASS_OUTPUT      4u
#define TNX_DTF_PASS_ENDING      5u

/* Windows */
#define TNX_DTF_WIN_RECT         0u
#define TNX_DTF_WIN_HANN         1u
#define TNX_DTF_WIN_KAISER6      2u
#define TNX_DTF_WIN_KAISER13     3u

/* End codes */
#define TNX_DTF_END_NONE         0u
#define TNX_DTF_END_DONE         1u
#define TNX_DTF_END_ABORTED      2u
#define TNX_DTF_END_READ         3u
#define TNX_DTF_END_WRITE        4u

/* Submit codes */
#define TNX_DTF_ERR_NONE         0u
#define TNX_DTF_ERR_FULL         1u
#define TNX_DTF_ERR_ABORT        2u
#define TNX_DTF_ERR_N            3u
#define TNX_DTF_ERR_M            4u
#define TNX_DTF_ERR_IN_ALIGN     5u
#define TNX_DTF_ERR_OUT_ALIGN    6u
#define TNX_DTF_ERR_STRIDE       7u
#define TNX_DTF_ERR_RING         8u
#define TNX_DTF_ERR_START        9u
#define TNX_DTF_ERR_WINDOW       10u

/* Limits */
#define TNX_DTF_COUNT_MIN_N      2u
#define TNX_DTF_COUNT_MIN_M      1u
#define TNX_DTF_COUNT_MAX        2048u
#define TNX_DTF_STRIDE_MIN       8u
#define TNX_DTF_STRIDE_MAX       4096u
#define TNX_DTF_RING_MAX         16u
#define TNX_DTF_OUT_ALIGN        256u

/* Entry, 64 bits, in the input ring and the output profile */
#define TNX_DTF_ENTRY_MAG(e)         ((int32_t)((uint32_t)((e) & 0xFFFFFu) << 12) >> 12)
#define TNX_DTF_ENTRY_PHASE(e)       ((uint16_t)(((e) >> 20) & 0xFFFFu))
#define TNX_DTF_ENTRY_FLAGS(e)       ((uint8_t)((e) >> 56))
#define TNX_DTF_ENTRY_ABOVE          (1u << 0)
#define TNX_DTF_ENTRY_ZERO           (1u << 1)
#define TNX_DTF_MAG_ZERO             (-524288)

#endif
