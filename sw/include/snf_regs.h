/* Sunfish-DSSS register map */

#ifndef SNF_REGS_H
#define SNF_REGS_H

#include <stdint.h>

/* Identification and control */
#define SNF_ID                     0x000u
#define SNF_CTRL                   0x004u
#define SNF_UPDATE                 0x008u
#define SNF_STATUS                 0x00Cu
#define SNF_IRQ_STATUS             0x010u
#define SNF_IRQ_ENABLE             0x014u
#define SNF_NUDGE                  0x018u
#define SNF_CFG_ERROR              0x01Cu
#define SNF_AGC_GAIN               0x020u
#define SNF_POWER                  0x024u
#define SNF_FREQ                   0x028u
#define SNF_DISC                   0x02Cu
#define SNF_BURST_SEQ              0x030u

#define SNF_ID_VALUE               0x534E4601u

#define SNF_CTRL_ENABLE            (1u << 0)
#define SNF_CTRL_AGC_FREEZE        (1u << 1)

#define SNF_UPDATE_REQUEST         (1u << 0)
#define SNF_UPDATE_PENDING         (1u << 0)
#define SNF_UPDATE_CANCEL          (1u << 1)
#define SNF_UPDATE_STATS_CLEAR     (1u << 2)

#define SNF_STATUS_STATE_MASK      0x7u
#define SNF_STATUS_UPDATE_PENDING  (1u << 3)
#define SNF_STATUS_IN_BURST        (1u << 4)
#define SNF_STATUS_FINGER_ACTIVE(v) (((v) >> 8) & 0xFu)
#define SNF_STATUS_FINGER_LOCK(v)  (((v) >> 12) & 0xFu)

#define SNF_STATE_IDLE             0u
#define SNF_STATE_SEARCH           1u
#define SNF_STATE_VERIFY           2u
#define SNF_STATE_HANDOFF          3u
#define SNF_STATE_TRACK            4u
#define SNF_STATE_REACQ            5u

#define SNF_NUDGE_VALUE(finger, step) \
  ((((uint32_t)(finger) & 0x3u) << 8) | ((uint32_t)(step) & 0xFFu))

/* Interrupt bits */
#define SNF_IRQ_BURST_DONE         (1u << 0)
#define SNF_IRQ_UW_MISS            (1u << 1)
#define SNF_IRQ_TRUNCATED          (1u << 2)
#define SNF_IRQ_LOST_BURST         (1u << 3)
#define SNF_IRQ_CFG_ERROR          (1u << 4)
#define SNF_IRQ_OVERFLOW           (1u << 5)
#define SNF_IRQ_LOCK_LOSS          (1u << 6)
#define SNF_IRQ_HANDOFF            (1u << 7)

/* Configuration error codes */
#define SNF_CFG_ERR_NONE           0u
#define SNF_CFG_ERR_SF             1u
#define SNF_CFG_ERR_CODE_PERIOD    2u
#define SNF_CFG_ERR_LFSR_DEGREE    3u
#define SNF_CFG_ERR_SEGMENTS       4u
#define SNF_CFG_ERR_WINDOW         5u
#define SNF_CFG_ERR_LEVELS         6u
#define SNF_CFG_ERR_LEVEL_DWELLS   7u
#define SNF_CFG_ERR_EL_OFFSET      8u
#define SNF_CFG_ERR_UW_LENGTH      9u
#define SNF_CFG_ERR_DATA_SYMBOLS   10u
#define SNF_CFG_ERR_DUMP_CHIPS     11u
#define SNF_CFG_ERR_PATH_WINDOW    12u
#define SNF_CFG_ERR_UW_MAX_ERR     13u
#define SNF_CFG_ERR_LOCK_DWELL     14u
#define SNF_CFG_ERR_AGC_SHIFT      15u
#define SNF_CFG_ERR_IN_SHIFT       17u
#define SNF_CFG_ERR_SLIP           18u
#define SNF_CFG_ERR_SHORT_WINDOW   19u

/* Shadow configuration */
#define SNF_MODE                   0x040u
#define SNF_SF                     0x044u
#define SNF_CODE_PERIOD            0x048u
#define SNF_LFSR_DEGREE            0x04Cu
#define SNF_LFSR_A_POLY            0x050u
#define SNF_LFSR_A_FILL            0x054u
#define SNF_LFSR_B_POLY            0x058u
#define SNF_LFSR_B_FILL            0x05Cu
#define SNF_FRONTEND               0x060u
#define SNF_SEARCH_CENTRE          0x064u
#define SNF_FLL                    0x068u
#define SNF_AFC                    0x070u
#define SNF_ACQ                    0x074u
#define SNF_ACQ_SCALE              0x078u
#define SNF_SLIP                   0x07Cu
#define SNF_LEVEL(l)               (0x080u + 4u * ((uint32_t)(l) - 1u))
#define SNF_PATH                   0x0A0u
#define SNF_REACQ                  0x0A4u
#define SNF_FINGER                 0x0A8u
#define SNF_DUMP                   0x0ACu
#define SNF_LOCK                   0x0B0u
#define SNF_SYMBOL                 0x0B4u
#define SNF_UW                     0x0B8u
#define SNF_DATA_SYMBOLS           0x0BCu
#define SNF_UW_PATTERN(w)          (0x0C0u + 4u * (uint32_t)(w))
#define SNF_RRC_COEF(k)            (0x180u + 4u * (uint32_t)(k))

#define SNF_MODE_DQPSK             (1u << 0)
#define SNF_MODE_STORED_CODE       (1u << 1)
#define SNF_MODE_TRIGGERED         (1u << 2)
#define SNF_MODE_DOT_DISC          (1u << 3)

#define SNF_FRONTEND_VALUE(dc_shift, agc_shift, agc_target) \
  (((uint32_t)(dc_shift) & 0xFu) | (((uint32_t)(agc_shift) & 0xFu) << 8) | \
   (((uint32_t)(agc_target) & 0xFFFFu) << 16))
#define SNF_FLL_VALUE(k1, k2, dumps) \
  (((uint32_t)(k1) & 0x1Fu) | (((uint32_t)(k2) & 0x1Fu) << 8) | \
   (((uint32_t)(dumps) & 0xFFFFu) << 16))
#define SNF_FLL_STEPS(steps)       (((uint32_t)(steps) & 0x7u) << 13)
#define SNF_AFC_VALUE(avg_shift, gain) \
  (((uint32_t)(avg_shift) & 0xFu) | (((uint32_t)(gain) & 0x1Fu) << 8))
#define SNF_ACQ_VALUE(segments, window, in_shift) \
  (((uint32_t)(segments) & 0x1Fu) | (((uint32_t)(window) & 0xFFFu) << 8) | \
   (((uint32_t)(in_shift) & 0xFu) << 24))
#define SNF_ACQ_SCALE_VALUE(mag_shift, levels) \
  (((uint32_t)(mag_shift) & 0x1Fu) | (((uint32_t)(levels) & 0xFu) << 8))
#define SNF_LEVEL_VALUE(dwells, thresh) \
  (((uint32_t)(dwells) & 0x3FFu) | (((uint32_t)(thresh) & 0xFFFFu) << 16))
#define SNF_PATH_VALUE(thresh, window, reacq_window) \
  (((uint32_t)(thresh) & 0xFFFFu) | (((uint32_t)(window) & 0x3Fu) << 16) | \
   (((uint32_t)(reacq_window) & 0x3Fu) << 24))
#define SNF_FINGER_VALUE(el_offset, dll_k1, dll_k2, lock_max) \
  (((uint32_t)(el_offset) & 0x3Fu) | (((uint32_t)(dll_k1) & 0x1Fu) << 8) | \
   (((uint32_t)(dll_k2) & 0x1Fu) << 16) | (((uint32_t)(lock_max) & 0xFFu) << 24))
#define SNF_LOCK_VALUE(dwell, thresh) \
  (((uint32_t)(dwell) & 0xFFu) | (((uint32_t)(thresh) & 0xFFFFu) << 16))
/* Reset LOCK, thresh in 8.8 of the AGC target power on |P|^2/n */
#define SNF_LOCK_RESET             SNF_LOCK_VALUE(4u, 0x01F2u)
#define SNF_SYMBOL_VALUE(stl_shift, stl_limit, soft_shift) \
  (((uint32_t)(stl_shift) & 0xFu) | (((uint32_t)(stl_limit) & 0x3Fu) << 8) | \
   (((uint32_t)(soft_shift) & 0xFu) << 16))
#define SNF_UW_VALUE(length, max_err, timeout) \
  (((uint32_t)(length) & 0x7Fu) | (((uint32_t)(max_err) & 0x7Fu) << 8) | \
   (((uint32_t)(timeout) & 0xFFFFu) << 16))

/* Statistics */
#define SNF_STAT_HANDOFFS          0x100u
#define SNF_STAT_FALSE_ALARMS      0x104u
#define SNF_STAT_UW_MISSES         0x108u
#define SNF_STAT_LOCK_LOSSES       0x10Cu
#define SNF_STAT_REACQS            0x110u
#define SNF_STAT_BURSTS_DONE       0x114u
#define SNF_STAT_BURSTS_TRUNC      0x118u
#define SNF_STAT_SYMBOLS           0x11Cu
#define SNF_STAT_DROPPED_WORDS     0x120u
#define SNF_STAT_LOST_BURSTS       0x124u

/* Stored code window, even word of a pair first */
#define SNF_CODE(word)             (0x800u + 4u * (uint32_t)(word))
#define SNF_CODE_WORDS             128u

/* Burst report */
#define SNF_REPORT_WORDS           5u

#define SNF_REPORT_STATUS_COMPLETE  0u
#define SNF_REPORT_STATUS_UW_MISS   1u
#define SNF_REPORT_STATUS_TRUNCATED 2u
#define SNF_REPORT_STATUS_LOST      3u

#define SNF_TRUNC_NONE             0u
#define SNF_TRUNC_OVERFLOW         1u
#define SNF_TRUNC_REACQ            2u
#define SNF_TRUNC_ABORT            3u
#define SNF_TRUNC_LOST             4u

#define SNF_REPORT_SEQ(w0)         ((uint32_t)((w0) & 0xFFFFFFFFu))
#define SNF_REPORT_STATUS(w0)      ((uint32_t)(((w0) >> 32) & 0xFFu))
#define SNF_REPORT_TRUNC(w0)       ((uint32_t)(((w0) >> 40) & 0xFFu))
#define SNF_REPORT_FINGERS(w0)     ((uint32_t)(((w0) >> 48) & 0xFu))
#define SNF_REPORT_DELIVERED(w1)   ((uint32_t)((w1) & 0xFFFFFFFFu))
#define SNF_REPORT_ERASURES(w1)    ((uint32_t)((w1) >> 32))
#define SNF_REPORT_FREQ(w3)        ((uint32_t)((w3) & 0xFFFFFFFFu))
#define SNF_REPORT_CODE_PHASE(w3)  ((uint32_t)(((w3) >> 32) & 0xFFFFFFu))
#define SNF_REPORT_FINE(w3)        ((uint32_t)(((w3) >> 56) & 0x3Fu))
#define SNF_REPORT_SNR(w4)         ((int16_t)((w4) & 0xFFFFu))

#endif
