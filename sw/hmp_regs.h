#ifndef HMP_REGS_H
#define HMP_REGS_H

#include <stdint.h>

/* registers, byte offsets from the block base */
#define HMP_ID 0x000u
#define HMP_PARAMS 0x004u
#define HMP_CTRL 0x008u
#define HMP_STATUS 0x00Cu
#define HMP_IRQ_STATUS 0x010u
#define HMP_IRQ_ENABLE 0x014u
#define HMP_SAMPLE_COUNT 0x018u
#define HMP_COMMIT_TS 0x01Cu
#define HMP_SWAP_TS 0x020u
#define HMP_CAPTURE_TS 0x024u
#define HMP_UNDERFLOW0 0x028u
#define HMP_UNDERFLOW1 0x02Cu
#define HMP_RESTART_COUNT 0x030u

#define HMP_CAR_ENABLE 0x040u
#define HMP_CAR0_FREQ 0x044u
#define HMP_CAR1_FREQ 0x048u
#define HMP_CAR0_GAIN 0x04Cu
#define HMP_CAR1_GAIN 0x050u

#define HMP_CFR_CTRL 0x060u
#define HMP_CFR1_THRESH 0x064u
#define HMP_CFR2_THRESH 0x068u
#define HMP_CFR1_CLIP_COUNT 0x06Cu
#define HMP_CFR2_CLIP_COUNT 0x070u

#define HMP_DPD_CTRL 0x080u
#define HMP_DPD_GOUT 0x084u
#define HMP_DPD_STATUS 0x088u
#define HMP_DAC_SAT_COUNT 0x08Cu

#define HMP_ADAPT_STATUS 0x0A0u
#define HMP_OBS_DELAY 0x0A4u
#define HMP_SETTLE 0x0A8u
#define HMP_RESTART_LIMIT 0x0ACu
#define HMP_SOLVE_CTRL 0x0B0u
#define HMP_GAIN_BOUND 0x0B4u
#define HMP_OBS_CTRL 0x0B8u
#define HMP_SAT_LIMIT 0x0BCu
#define HMP_SILENT_LIMIT 0x0C0u
#define HMP_CAPTURE_POWER 0x0C4u
#define HMP_CAPTURE_PEAK 0x0C8u
#define HMP_CAPTURE_SAT 0x0CCu
#define HMP_ALIGN_DELAY 0x0D0u
#define HMP_ALIGN_GAIN 0x0D4u
#define HMP_ALIGN_RANGE 0x0D8u
#define HMP_PRESCALE 0x0DCu
#define HMP_CYCLES_WAIT 0x0E0u
#define HMP_CYCLES_CAPTURE 0x0E4u
#define HMP_CYCLES_ALIGN 0x0E8u
#define HMP_CYCLES_ACCUM 0x0ECu
#define HMP_CYCLES_SOLVE 0x0F0u
#define HMP_CYCLES_BUILD 0x0F4u
#define HMP_CYCLES_ITER 0x0F8u
#define HMP_GUARD_CTRL 0x100u
#define HMP_GUARD_POWER_LIMIT 0x104u
#define HMP_GUARD_PEAK_LIMIT 0x108u
#define HMP_GUARD_PEAK_COUNT 0x10Cu
#define HMP_GUARD_RAMP_STEP 0x110u
#define HMP_GUARD_STATUS 0x114u
#define HMP_GUARD_TRIP_COUNT 0x118u
#define HMP_HIST_CTRL 0x120u
#define HMP_HIST_LEN 0x124u
#define HMP_HIST_STATUS 0x128u
#define HMP_HIST_TS 0x12Cu
#define HMP_HIST_BIN(bin) (0x180u + 4u * (uint32_t)(bin))
#define HMP_HIST_BINS 32u

/* ram windows */
#define HMP_LUT_ENTRY(branch, entry) (0x1000u + 0x100u * (uint32_t)(branch) + 4u * (uint32_t)(entry))
#define HMP_PULSE_TAP(stage, tap) (0x2000u + 0x400u * (uint32_t)(stage) + 4u * (uint32_t)(tap))
#define HMP_PULSE_TAPS 255u
#define HMP_PULSE_CENTER 127u
#define HMP_COEF(vector, index, part) (0x3000u + 0x100u * (uint32_t)(vector) + 8u * (uint32_t)(index) + 4u * (uint32_t)(part))
#define HMP_REF_CAPTURE(sample) (0x4000u + 4u * (uint32_t)(sample))
#define HMP_OBS_CAPTURE(sample) (0x8000u + 4u * (uint32_t)(sample))
#define HMP_GRAM_WORD(slice, word) (0xC000u + 0x1000u * (uint32_t)(slice) + 4u * (uint32_t)(word))
#define HMP_VEC_CUR 0u
#define HMP_VEC_NEW 1u
#define HMP_VEC_LS 2u
#define HMP_COEF_FRAC 24u

/* CTRL */
#define HMP_CTRL_COMMIT (1u << 0)
#define HMP_CTRL_CLEAR_COUNTERS (1u << 1)

/* STATUS */
#define HMP_STATUS_COMMIT_ARMED (1u << 0)
#define HMP_STATUS_COMMIT_IN_FLIGHT (1u << 1)
#define HMP_STATUS_LUT_STALE (1u << 2)
#define HMP_STATUS_LUT_ACTIVE_VALID (1u << 3)
#define HMP_STATUS_TABLE_ERR(stage) (1u << (4 + (stage)))
#define HMP_STATUS_TABLE_VALID(stage) (1u << (6 + (stage)))
#define HMP_STATUS_ADAPT_BUSY (1u << 8)
#define HMP_STATUS_BUILD_BUSY (1u << 9)

/* interrupts */
#define HMP_IRQ_COMMIT_DONE (1u << 0)
#define HMP_IRQ_UNDERFLOW (1u << 1)
#define HMP_IRQ_CFR_CLIP (1u << 2)
#define HMP_IRQ_DAC_SAT (1u << 3)
#define HMP_IRQ_GUARD_TRIP (1u << 4)
#define HMP_IRQ_HIST_DONE (1u << 5)
#define HMP_IRQ_TABLE_ERR (1u << 6)
#define HMP_IRQ_SWAP_DONE (1u << 7)
#define HMP_IRQ_ADAPT_DONE (1u << 8)
#define HMP_IRQ_ADAPT_REJECT (1u << 9)

/* PARAMS */
#define HMP_PARAMS_NUM_CARRIERS(value) ((value) & 0xFu)
#define HMP_PARAMS_MEM_DEPTH(value) (((value) >> 4) & 0xFu)
#define HMP_PARAMS_LUT_ENTRIES(value) (((value) >> 8) & 0xFFu)
#define HMP_PARAMS_NUM_CPG(value) (((value) >> 16) & 0xFu)
#define HMP_PARAMS_CAPTURE_LOG2(value) (((value) >> 24) & 0x1Fu)

/* CFR_CTRL */
#define HMP_CFR_ENABLE(stage) (1u << (stage))

/* DPD_CTRL */
#define HMP_DPD_ENABLE (1u << 0)
#define HMP_DPD_LUT_SWAP (1u << 1)
#define HMP_DPD_BUILD (1u << 2)
#define HMP_DPD_ADAPT (1u << 3)
#define HMP_DPD_ABORT (1u << 4)
#define HMP_DPD_ITER_COUNT(count) (((uint32_t)(count) & 0xFFu) << 8)
#define HMP_DPD_MU(mu) (((uint32_t)(mu) & 0xFFFFu) << 16)

/* DPD_STATUS */
#define HMP_DPD_STATUS_STALE (1u << 0)
#define HMP_DPD_STATUS_ACTIVE_VALID (1u << 1)
#define HMP_DPD_STATUS_ENABLED (1u << 2)
#define HMP_DPD_STATUS_LAST_REJECT(value) (((value) >> 4) & 0xFu)

/* ADAPT_STATUS */
#define HMP_ADAPT_PHASE(value) ((value) & 0x7u)
#define HMP_ADAPT_ITERATION(value) (((value) >> 8) & 0xFFu)
#define HMP_PHASE_IDLE 0u
#define HMP_PHASE_WAIT 1u
#define HMP_PHASE_CAPTURE 2u
#define HMP_PHASE_ALIGN 3u
#define HMP_PHASE_ACCUM 4u
#define HMP_PHASE_SOLVE 5u
#define HMP_PHASE_BUILD 6u
#define HMP_PHASE_SWAP 7u
/* SOLVE_CTRL and OBS_CTRL */
#define HMP_SOLVE_LAMBDA(lambda) ((uint32_t)(lambda) & 0x1Fu)
#define HMP_SOLVE_PIVOT_LOG2(log2) (((uint32_t)(log2) & 0x7u) << 8)
#define HMP_SOLVE_LAMBDA_DEFAULT 14u
#define HMP_SOLVE_PIVOT_LOG2_DEFAULT 1u
#define HMP_OBS_DC_SHIFT(shift) ((uint32_t)(shift) & 0x1Fu)
#define HMP_OBS_DC_ENABLE (1u << 8)
/* ALIGN_DELAY and ALIGN_RANGE */
#define HMP_ALIGN_INTEGER(value) ((int32_t)(int8_t)((value) & 0xFFu))
#define HMP_ALIGN_FRACTION(value) ((int32_t)(int16_t)((value) >> 16))
#define HMP_ALIGN_N_FIRST(value) ((value) & 0x1FFFu)
#define HMP_ALIGN_N_LAST(value) (((value) >> 16) & 0x1FFFu)
/* GUARD_CTRL */
#define HMP_GUARD_ENABLE (1u << 0)
#define HMP_GUARD_MUTE (1u << 1)
#define HMP_GUARD_RELEASE (1u << 2)
#define HMP_GUARD_HIST_START (1u << 4)
#define HMP_GUARD_WINDOW_LOG2(log2) (((uint32_t)(log2) & 0x1Fu) << 8)

/* GUARD_STATUS */
#define HMP_GUARD_STATUS_TRIPPED (1u << 0)
#define HMP_GUARD_STATUS_MUTED (1u << 1)
#define HMP_GUARD_STATUS_RAMPING (1u << 2)
#define HMP_GUARD_STATUS_UNITY (1u << 3)
#define HMP_GUARD_CAUSE_POWER (1u << 4)
#define HMP_GUARD_CAUSE_PEAK (1u << 5)
#define HMP_GUARD_CAUSE_FIRMWARE (1u << 6)

/* HIST_CTRL and HIST_STATUS */
#define HMP_HIST_SHIFT(shift) ((uint32_t)(shift) & 0x1Fu)
#define HMP_HIST_SRC_DAC (1u << 8)
#define HMP_HIST_DONE (1u << 0)
#define HMP_HIST_BUSY (1u << 1)

/* sample formats */
#define HMP_IQ(i, q) (((uint32_t)(uint16_t)(int16_t)(i)) | ((uint32_t)(uint16_t)(int16_t)(q) << 16))
#define HMP_UNITY_GAIN 0x4000u

/* reject reasons */
#define HMP_REJECT_NONE 0u
#define HMP_REJECT_SATURATED 1u
#define HMP_REJECT_SILENT 2u
#define HMP_REJECT_RESTART_LIMIT 3u
#define HMP_REJECT_ALIGN_RANGE 4u
#define HMP_REJECT_PIVOT 5u
#define HMP_REJECT_GAIN_BOUND 6u
#define HMP_REJECT_GUARD 7u
#define HMP_REJECT_ABORTED 8u
#define HMP_REJECT_LUT_OVERFLOW 9u
#define HMP_REJECT_COEF_RANGE 10u

#endif
