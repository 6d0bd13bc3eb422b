/* Jindabyne-OFDM register map */
#ifndef JDB_REGS_H
#define JDB_REGS_H

#include <stdint.h>

#define JDB_AXIL_ADDR_W 18u

/* Pages */
#define JDB_GLOBAL_BASE 0x00000u
#define JDB_CHAN_BASE(c) (0x10000u * ((uint32_t)(c) + 1u))
#define JDB_CHAN_REG(c, off) (JDB_CHAN_BASE(c) + (uint32_t)(off))

/* Responses */
#define JDB_RESP_OKAY 0u
#define JDB_RESP_SLVERR 2u

/* Global page */
#define JDB_ID 0x000u
#define JDB_VERSION 0x004u
#define JDB_NUM_CHANNELS 0x008u
#define JDB_SCRATCH 0x00Cu
#define JDB_IRQ_STATUS 0x010u
#define JDB_IRQ_ENABLE 0x014u

#define JDB_ID_VALUE 0x4A444231u
#define JDB_VERSION_VALUE 0x00010000u
#define JDB_NUM_CHANNELS_MASK 0xFu

/* Channel page: live settings */
#define JDB_CTRL 0x000u
#define JDB_CTRL_ENABLE (1u << 0)
#define JDB_CTRL_BLIND (1u << 1)
#define JDB_CTRL_COUPLE (1u << 2)
#define JDB_CTRL_RESET_VALUE 0x00000002u

#define JDB_CHAN_RESET 0x004u
#define JDB_CHAN_RESET_RESET (1u << 0)

#define JDB_ACQ 0x008u
#define JDB_ACQ_THRESHOLD_SHIFT 0
#define JDB_ACQ_THRESHOLD_MASK 0x0000FFFFu
#define JDB_ACQ_CONFIRM_SHIFT 16
#define JDB_ACQ_CONFIRM_MASK 0x000F0000u
#define JDB_ACQ_CAND_COUNT_SHIFT 24
#define JDB_ACQ_CAND_COUNT_MASK 0x0F000000u
#define JDB_ACQ_RESET_VALUE 0x05034000u

#define JDB_CAND_PREFIX(i) (0x010u + 4u * (uint32_t)(i))
#define JDB_CAND_PREFIX_COUNT 8u
#define JDB_CAND_PREFIX_MASK 0x000007FFu

/* Loop gains: KP in [15:0], KI in [31:16] */
#define JDB_CAR_GAIN_ACQ 0x030u
#define JDB_CAR_GAIN_TRACK 0x034u
#define JDB_TIM_GAIN_ACQ 0x038u
#define JDB_TIM_GAIN_TRACK 0x03Cu
#define JDB_GAIN_KP_SHIFT 0
#define JDB_GAIN_KP_MASK 0x0000FFFFu
#define JDB_GAIN_KI_SHIFT 16
#define JDB_GAIN_KI_MASK 0xFFFF0000u
#define JDB_CAR_GAIN_ACQ_RESET_VALUE 0x038E0000u
#define JDB_CAR_GAIN_TRACK_RESET_VALUE 0x00B60000u
#define JDB_TIM_GAIN_ACQ_RESET_VALUE 0x00092666u
#define JDB_TIM_GAIN_TRACK_RESET_VALUE 0x0004147Bu

#define JDB_GEAR 0x040u
#define JDB_GEAR_COUNT_MASK 0x000000FFu
#define JDB_GEAR_RESET_VALUE 16u

#define JDB_COUPLE_RATIO 0x044u

#define JDB_LOCK 0x048u
#define JDB_LOCK_THRESHOLD_SHIFT 0
#define JDB_LOCK_THRESHOLD_MASK 0x0000FFFFu
#define JDB_LOCK_CONFIRM_SHIFT 16
#define JDB_LOCK_CONFIRM_MASK 0x000F0000u
#define JDB_LOCK_MAX_CORRECTIONS_SHIFT 24
#define JDB_LOCK_MAX_CORRECTIONS_MASK 0xFF000000u
#define JDB_LOCK_RESET_VALUE 0x04022000u

#define JDB_LOSS 0x04Cu
#define JDB_LOSS_FIT_THRESHOLD_SHIFT 0
#define JDB_LOSS_FIT_THRESHOLD_MASK 0x0000FFFFu
#define JDB_LOSS_COUNT_SHIFT 16
#define JDB_LOSS_COUNT_MASK 0x000F0000u
#define JDB_LOSS_RESET_VALUE 0x00042000u

/* MER threshold in quarter decibels, 0 counts nothing */
#define JDB_MER_THRESHOLD 0x050u
#define JDB_MER_THRESHOLD_MASK 0x0000FFFFu

/* Channel page: commit and status */
#define JDB_COMMIT 0x100u
#define JDB_COMMIT_SYMBOL_SHIFT 0
#define JDB_COMMIT_SYMBOL_MASK 0x0000FFFFu
#define JDB_COMMIT_COMMIT (1u << 16)
#define JDB_COMMIT_CANCEL (1u << 17)

#define JDB_COMMIT_STATUS 0x104u
#define JDB_COMMIT_STATUS_PENDING (1u << 0)
#define JDB_COMMIT_STATUS_APPLIED (1u << 1)
#define JDB_COMMIT_STATUS_LATE (1u << 2)
#define JDB_COMMIT_STATUS_SHADOW_LOCKED (1u << 3)
#define JDB_COMMIT_STATUS_ACTIVE_BANK (1u << 4)

#define JDB_STATE 0x110u
#define JDB_STATE_STATE_SHIFT 0
#define JDB_STATE_STATE_MASK 0x00000007u
#define JDB_STATE_EPOCH_SHIFT 4
#define JDB_STATE_EPOCH_MASK 0x000000F0u
#define JDB_STATE_INT_OFFSET_SHIFT 8
#define JDB_STATE_INT_OFFSET_MASK 0x00001F00u
#define JDB_STATE_SP_PHASE_SHIFT 16
#define JDB_STATE_SP_PHASE_MASK 0x01FF0000u

#define JDB_CH_SEARCH 0u
#define JDB_CH_COARSE 1u
#define JDB_CH_PILOT_LOCK 2u
#define JDB_CH_FILL 3u
#define JDB_CH_TRACK 4u

#define JDB_ACQ_RESULT 0x114u
#define JDB_ACQ_RESULT_PREFIX_SHIFT 0
#define JDB_ACQ_RESULT_PREFIX_MASK 0x000007FFu
#define JDB_ACQ_RESULT_MODE (1u << 16)

#define JDB_ACQ_BOUNDARY 0x118u
#define JDB_ACQ_BOUNDARY_MASK 0x00FFFFFFu

#define JDB_ACQ_CFO 0x11Cu
#define JDB_ACQ_CFO_ANGLE_SHIFT 0
#define JDB_ACQ_CFO_ANGLE_MASK 0x0000FFFFu
#define JDB_ACQ_CFO_METRIC_SHIFT 16
#define JDB_ACQ_CFO_METRIC_MASK 0xFFFF0000u

#define JDB_NCO_FREQ 0x120u
#define JDB_RESAMPLER_STEP 0x124u
#define JDB_MER 0x128u
#define JDB_MER_MASK 0x0000FFFFu
#define JDB_FIT_PHASE 0x12Cu
#define JDB_FIT_DELAY 0x130u
/* FIT_DELAY is signed OFDM samples, Q13.19, wrapping modulo 8,192 samples */
#define JDB_FIT_DELAY_FRAC_BITS 19u
#define JDB_WINDOW_ALIGN 0x134u
/* WINDOW_ALIGN is signed OFDM samples, Q12.20 */
#define JDB_WINDOW_ALIGN_FRAC_BITS 20u

/* Channel page: counters, clear on write */
#define JDB_COUNTER(e) (0x140u + 4u * (uint32_t)(e))
#define JDB_EV_LOCK 0u
#define JDB_EV_LOSS_OF_LOCK 1u
#define JDB_EV_WINDOW_DROP 2u
#define JDB_EV_FRAME_CUT 3u
#define JDB_EV_BANK_COLLISION 4u
#define JDB_EV_FFT_SATURATION 5u
#define JDB_EV_LATE_COMMIT 6u
#define JDB_EV_MODE_MISMATCH 7u
#define JDB_EV_SYMBOL_OUT 8u
#define JDB_EV_INT_CORRECTION 9u
#define JDB_EV_ACQ_FOUND 10u
#define JDB_EV_MER_LOW 11u
#define JDB_EV_COUNT 12u
#define JDB_EV_MASK 0x00000FFFu

/* Channel page: interrupts, bit e per event */
#define JDB_INT_STATUS 0x180u
#define JDB_INT_ENABLE 0x184u

/* Shadow bank scalars */
#define JDB_MODE 0x400u
#define JDB_MODE_8K (1u << 0)

#define JDB_PREFIX 0x404u
#define JDB_ROLLOFF 0x408u
#define JDB_BACKOFF 0x40Cu
#define JDB_PREFIX_MASK 0x000007FFu

#define JDB_SCALE 0x410u
#define JDB_SCALE_MASK 0x00001FFFu

#define JDB_CP_COUNT 0x414u
#define JDB_CP_COUNT_MASK 0x000000FFu

#define JDB_SP_PATTERN 0x418u
#define JDB_SP_SPACING_SHIFT 0
#define JDB_SP_SPACING_MASK 0x000001FFu
#define JDB_SP_SHIFT_SHIFT 16
#define JDB_SP_SHIFT_MASK 0x00FF0000u

#define JDB_SP_PHASE 0x41Cu
#define JDB_SP_OFFSET_SHIFT 0
#define JDB_SP_OFFSET_MASK 0x000001FFu
#define JDB_SP_PERIOD_SHIFT 16
#define JDB_SP_PERIOD_MASK 0x01FF0000u

#define JDB_PILOT_GAIN 0x420u
#define JDB_PILOT_GAIN_MASK 0x0000FFFFu

#define JDB_PLC 0x424u
#define JDB_PLC_START_SHIFT 0
#define JDB_PLC_START_MASK 0x00001FFFu
#define JDB_PLC_WIDTH_SHIFT 16
#define JDB_PLC_WIDTH_MASK 0x00FF0000u

#define JDB_CP_LFSR_POLY 0x428u
#define JDB_CP_LFSR_SEED 0x42Cu
#define JDB_CP_LFSR_LENGTH 0x430u
#define JDB_SP_LFSR_POLY 0x434u
#define JDB_SP_LFSR_SEED 0x438u
#define JDB_SP_LFSR_LENGTH 0x43Cu
#define JDB_LFSR_POLY_MASK 0x0000FFFFu
#define JDB_LFSR_SEED_MASK 0x0000FFFFu
#define JDB_LFSR_LENGTH_MASK 0x0000001Fu

#define JDB_EST 0x440u
#define JDB_EST_HALF_SHIFT 0
#define JDB_EST_HALF_MASK 0x0000000Fu
#define JDB_EST_AVG_ACQ_SHIFT 4
#define JDB_EST_AVG_ACQ_MASK 0x000000F0u
#define JDB_EST_AVG_TRACK_SHIFT 8
#define JDB_EST_AVG_TRACK_MASK 0x00000F00u
#define JDB_EST_NOISE_AVG_SHIFT 12
#define JDB_EST_NOISE_AVG_MASK 0x0000F000u

#define JDB_EST_AGE_LIMIT 0x444u
#define JDB_EST_AGE_LIMIT_MASK 0x0000FFFFu

#define JDB_TABLE_STATUS 0x4FCu
#define JDB_TABLE_STATUS_EXPAND_BUSY (1u << 0)
#define JDB_TABLE_STATUS_INIT_BUSY (1u << 1)

/* Shadow bank tables */
#define JDB_CP_LIST(i) (0x0800u + 4u * (uint32_t)(i))
#define JDB_CP_LIST_ENTRIES 128u
#define JDB_CP_LIST_INDEX_MASK 0x00001FFFu
#define JDB_CP_LIST_REF (1u << 16)
#define JDB_CP_LIST_EXCLUDED (1u << 17)

#define JDB_EXCL(w) (0x1000u + 4u * (uint32_t)(w))
#define JDB_EXCL_WORDS 256u

#define JDB_COEF(i) (0x2000u + 4u * (uint32_t)(i))
#define JDB_COEF_ENTRIES 256u
#define JDB_COEF_MASK 0x0003FFFFu

/* Field helpers */
static inline uint32_t jdb_field(uint32_t value, unsigned shift, uint32_t mask)
{
    return (value << shift) & mask;
}

static inline uint32_t jdb_get(uint32_t reg, unsigned shift, uint32_t mask)
{
    return (reg & mask) >> shift;
}

static inline uint32_t jdb_commit_word(uint16_t symbol)
{
    return (uint32_t)symbol | JDB_COMMIT_COMMIT;
}

/* Sign-extends a coefficient read back from the table */
static inline int32_t jdb_coef_value(uint32_t word)
{
    return (int32_t)(word << 14) >> 14;
}

#endif
