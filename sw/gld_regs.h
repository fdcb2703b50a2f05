/* Gilding-EVB register map */
#ifndef GLD_REGS_H
#define GLD_REGS_H

#include <stdint.h>

/* Byte offsets on the APB port. Every register is 32 bits wide and word aligned. */
#define GLD_ID_OFFSET              0x000u
#define GLD_CTRL_OFFSET            0x004u
#define GLD_STATUS_OFFSET          0x008u
#define GLD_OCCUPANCY_OFFSET       0x00Cu
#define GLD_TIMEOUT_OFFSET         0x010u
#define GLD_FILTER_OFFSET          0x014u
#define GLD_QUOTA_OFFSET           0x018u
#define GLD_CREDIT_OFFSET          0x01Cu
#define GLD_BUSY_PAGES_OFFSET      0x020u
#define GLD_BUSY_ENTRIES_OFFSET    0x024u
#define GLD_STATUS_PERIOD_OFFSET   0x028u
#define GLD_HEALTH_OFFSET          0x02Cu
#define GLD_LOCK_LOSS_LIMIT_OFFSET 0x030u
#define GLD_UPLINK_MAP_OFFSET      0x034u
#define GLD_ECC_INJECT_OFFSET      0x040u
#define GLD_ECC_ERROR_INFO_OFFSET  0x044u
#define GLD_PAGES_LOST_OFFSET      0x048u
#define GLD_UPLINK_CTRL_OFFSET     0x04Cu

/* Global counters */
#define GLD_TRIGGERS_ACCEPTED_OFFSET 0x080u
#define GLD_TRIGGERS_REJECTED_OFFSET 0x084u
#define GLD_EVENTS_SENT_OFFSET       0x088u
#define GLD_UPLINK_WORDS_OFFSET      0x08Cu
#define GLD_BUSY_CYCLES_OFFSET       0x090u
#define GLD_MONITOR_PACKETS_OFFSET   0x094u
#define GLD_TMR_CORRECTIONS_OFFSET   0x098u
#define GLD_ECC_CORRECTED_OFFSET     0x09Cu
#define GLD_ECC_UNCORRECTABLE_OFFSET 0x0A0u

/* Uplink counters. EVENTS_SENT and UPLINK_WORDS above are those of uplink 0. */
#define GLD_NUM_UPLINKS                 2u
#define GLD_EVENTS_SENT_1_OFFSET        0x0A4u
#define GLD_UPLINK_WORDS_1_OFFSET       0x0A8u
#define GLD_EVENTS_DISCARDED_0_OFFSET   0x0ACu
#define GLD_EVENTS_DISCARDED_1_OFFSET   0x0B0u
#define GLD_EVENTS_SENT_UPLINK_OFFSET(uplink) \
  ((uplink) ? GLD_EVENTS_SENT_1_OFFSET : GLD_EVENTS_SENT_OFFSET)
#define GLD_UPLINK_WORDS_UPLINK_OFFSET(uplink) \
  ((uplink) ? GLD_UPLINK_WORDS_1_OFFSET : GLD_UPLINK_WORDS_OFFSET)
#define GLD_EVENTS_DISCARDED_UPLINK_OFFSET(uplink) \
  ((uplink) ? GLD_EVENTS_DISCARDED_1_OFFSET : GLD_EVENTS_DISCARDED_0_OFFSET)

/* Chip counters: GLD_CHIP_COUNTER_OFFSET(chip, GLD_CNT_...) */
#define GLD_NUM_CHIPS               4u
#define GLD_CHIP_COUNTERS_OFFSET    0x100u
#define GLD_CHIP_COUNTERS_STRIDE    0x080u
#define GLD_CHIP_COUNTER_OFFSET(chip, index) \
  (GLD_CHIP_COUNTERS_OFFSET + GLD_CHIP_COUNTERS_STRIDE * (uint32_t)(chip) + 4u * (uint32_t)(index))

#define GLD_CNT_LOCK_LOSSES           0u
#define GLD_CNT_BIT_ERRORS            1u
#define GLD_CNT_CRC_ERRORS            2u
#define GLD_CNT_REGIONS_RECEIVED      3u
#define GLD_CNT_REGIONS_MASKED        4u
#define GLD_CNT_REGIONS_TRUNCATED     5u
#define GLD_CNT_REGIONS_DROPPED       6u
#define GLD_CNT_FRAGMENTS_LATE        7u
#define GLD_CNT_FRAGMENTS_DUPLICATE   8u
#define GLD_CNT_FRAGMENTS_UNMATCHED   9u
#define GLD_CNT_FRAGMENTS_DESYNC      10u
#define GLD_CNT_FRAGMENTS_QUARANTINED 11u
#define GLD_CNT_FRAGMENTS_TRUNCATED   12u
#define GLD_CNT_FRAGMENTS_LOST        13u
#define GLD_CNT_DATA_OUTSIDE          14u
#define GLD_CNT_TIMEOUTS              15u
#define GLD_CNT_QUARANTINES           16u
#define GLD_CNT_READBACK_OVERFLOWS    17u
#define GLD_CNT_FRAGMENTS_CORRUPTED   18u
#define GLD_CHIP_COUNTER_COUNT        19u

/* Hot-pixel CAM: GLD_CAM_OFFSET(chip, entry) */
#define GLD_CAM_ENTRIES          64u
#define GLD_CAM_BASE_OFFSET      0x400u
#define GLD_CAM_STRIDE           0x100u
#define GLD_CAM_OFFSET(chip, entry) \
  (GLD_CAM_BASE_OFFSET + GLD_CAM_STRIDE * (uint32_t)(chip) + 4u * (uint32_t)(entry))
#define GLD_CAM_ADDRESS_SHIFT    0u
#define GLD_CAM_ADDRESS_MASK     0x00007FFFu
#define GLD_CAM_PIXEL_MASK_SHIFT 16u
#define GLD_CAM_PIXEL_MASK_MASK  0x00FF0000u
#define GLD_CAM_VALID_SHIFT      31u
#define GLD_CAM_VALID_MASK       0x80000000u
#define GLD_CAM_RESET            0x00000000u
/* Writes staged between two commits; one more completes with an error */
#define GLD_CAM_STAGED_WRITES    8u

/* ID */
#define GLD_ID_RESET 0x474C4403u

/* CTRL: COMMIT, COUNTER_CLEAR and RELEASE act on a written 1 and read as zero. RECLAIM holds
   busy until the next rebuild of the free store, which clears it. */
#define GLD_CTRL_COMMIT_SHIFT           0u
#define GLD_CTRL_COMMIT_MASK            0x00000001u
#define GLD_CTRL_COUNTER_CLEAR_SHIFT    1u
#define GLD_CTRL_COUNTER_CLEAR_MASK     0x00000002u
#define GLD_CTRL_RECLAIM_SHIFT          4u
#define GLD_CTRL_RECLAIM_MASK           0x00000010u
#define GLD_CTRL_CHIP_RESET_SHIFT       8u
#define GLD_CTRL_CHIP_RESET_MASK        0x00000F00u
#define GLD_CTRL_FORCE_QUARANTINE_SHIFT 16u
#define GLD_CTRL_FORCE_QUARANTINE_MASK  0x000F0000u
#define GLD_CTRL_RELEASE_SHIFT          20u
#define GLD_CTRL_RELEASE_MASK           0x00F00000u
#define GLD_CTRL_RESET                  0x00000000u

/* STATUS */
#define GLD_STATUS_COMMIT_PENDING_SHIFT 0u
#define GLD_STATUS_COMMIT_PENDING_MASK  0x00000001u
#define GLD_STATUS_BUSY_SHIFT           1u
#define GLD_STATUS_BUSY_MASK            0x00000002u
#define GLD_STATUS_EPOCH_SHIFT          2u
#define GLD_STATUS_EPOCH_MASK           0x00000004u
/* TMR_UPSET is sticky until CTRL.COUNTER_CLEAR */
#define GLD_STATUS_TMR_UPSET_SHIFT      3u
#define GLD_STATUS_TMR_UPSET_MASK       0x00000008u
/* ECC_FATAL is sticky until CTRL.COUNTER_CLEAR; GUARANTEE_AT_RISK follows PAGES_LOST */
#define GLD_STATUS_ECC_FATAL_SHIFT         4u
#define GLD_STATUS_ECC_FATAL_MASK          0x00000010u
#define GLD_STATUS_GUARANTEE_AT_RISK_SHIFT 5u
#define GLD_STATUS_GUARANTEE_AT_RISK_MASK  0x00000020u
#define GLD_STATUS_LOCKED_SHIFT         8u
#define GLD_STATUS_LOCKED_MASK          0x00000F00u
#define GLD_STATUS_HEALTH_SHIFT         16u
#define GLD_STATUS_HEALTH_MASK          0x00FF0000u
#define GLD_STATUS_HEALTH_CHIP_SHIFT(chip) (16u + 2u * (uint32_t)(chip))
#define GLD_STATUS_HEALTH_CHIP_MASK(chip)  (0x3u << GLD_STATUS_HEALTH_CHIP_SHIFT(chip))
#define GLD_STATUS_RESET                0x00000002u

/* Chip health states in STATUS */
#define GLD_CHIP_HEALTH_NORMAL      0u
#define GLD_CHIP_HEALTH_SUSPECT     1u
#define GLD_CHIP_HEALTH_QUARANTINED 2u
#define GLD_CHIP_HEALTH_RESYNCING   3u

/* OCCUPANCY: OPEN_ENTRIES counts allocated entries, released or not */
#define GLD_OCCUPANCY_OPEN_ENTRIES_SHIFT 0u
#define GLD_OCCUPANCY_OPEN_ENTRIES_MASK  0x0000007Fu
#define GLD_OCCUPANCY_USED_PAGES_SHIFT   16u
#define GLD_OCCUPANCY_USED_PAGES_MASK    0x03FF0000u
#define GLD_OCCUPANCY_RESET              0x00000000u

/* TIMEOUT: zero is illegal */
#define GLD_TIMEOUT_CYCLES_SHIFT 0u
#define GLD_TIMEOUT_CYCLES_MASK  0x0000FFFFu
#define GLD_TIMEOUT_RESET        0x000007D0u

/* FILTER */
#define GLD_FILTER_TOT_THRESHOLD_SHIFT 0u
#define GLD_FILTER_TOT_THRESHOLD_MASK  0x0000000Fu
#define GLD_FILTER_REGION_CAP_SHIFT    16u
#define GLD_FILTER_REGION_CAP_MASK     0x0FFF0000u
#define GLD_FILTER_RESET               0x00FF0000u

/* QUOTA: GUARANTEE above 128 and POOL_ALPHA of 7 are illegal */
#define GLD_QUOTA_GUARANTEE_SHIFT  0u
#define GLD_QUOTA_GUARANTEE_MASK   0x000001FFu
#define GLD_QUOTA_GUARANTEE_MAX    128u
#define GLD_QUOTA_POOL_ALPHA_SHIFT 16u
#define GLD_QUOTA_POOL_ALPHA_MASK  0x00070000u
#define GLD_QUOTA_POOL_ALPHA_MAX   6u
#define GLD_QUOTA_RESET            0x00030030u

/* CREDIT */
#define GLD_CREDIT_RATE_SHIFT  0u
#define GLD_CREDIT_RATE_MASK   0x00000FFFu
#define GLD_CREDIT_DEPTH_SHIFT 16u
#define GLD_CREDIT_DEPTH_MASK  0xFFFF0000u
#define GLD_CREDIT_RESET       0x04000078u

/* BUSY_PAGES: LOW above HIGH is illegal */
#define GLD_BUSY_PAGES_HIGH_SHIFT 0u
#define GLD_BUSY_PAGES_HIGH_MASK  0x000003FFu
#define GLD_BUSY_PAGES_LOW_SHIFT  16u
#define GLD_BUSY_PAGES_LOW_MASK   0x03FF0000u
#define GLD_BUSY_PAGES_RESET      0x018001C0u

/* BUSY_ENTRIES: LOW above HIGH is illegal */
#define GLD_BUSY_ENTRIES_HIGH_SHIFT 0u
#define GLD_BUSY_ENTRIES_HIGH_MASK  0x0000007Fu
#define GLD_BUSY_ENTRIES_LOW_SHIFT  16u
#define GLD_BUSY_ENTRIES_LOW_MASK   0x007F0000u
#define GLD_BUSY_ENTRIES_RESET      0x00300038u

/* STATUS_PERIOD: zero turns status packets off */
#define GLD_STATUS_PERIOD_CYCLES_SHIFT 0u
#define GLD_STATUS_PERIOD_CYCLES_MASK  0x0000FFFFu
#define GLD_STATUS_PERIOD_RESET        0x00000000u

/* HEALTH */
#define GLD_HEALTH_WINDOW_SHIFT 0u
#define GLD_HEALTH_WINDOW_MASK  0x0000FFFFu
#define GLD_HEALTH_ERRORS_SHIFT 16u
#define GLD_HEALTH_ERRORS_MASK  0x000F0000u
#define GLD_HEALTH_RESET        0x00042000u

/* LOCK_LOSS_LIMIT */
#define GLD_LOCK_LOSS_LIMIT_CYCLES_SHIFT 0u
#define GLD_LOCK_LOSS_LIMIT_CYCLES_MASK  0x0000FFFFu
#define GLD_LOCK_LOSS_LIMIT_RESET        0x00001000u

/* UPLINK_MAP: bit i is the uplink of the L1 IDs whose four lowest bits are i. Follows the
   configuration epoch; commit it together with CREDIT.RATE. */
#define GLD_UPLINK_MAP_MAP_SHIFT 0u
#define GLD_UPLINK_MAP_MAP_MASK  0x0000FFFFu
#define GLD_UPLINK_MAP_RESET     0x00000000u
#define GLD_UPLINK_MAP_SINGLE    0x0000u
#define GLD_UPLINK_MAP_EVEN      0xAAAAu

/* CREDIT.RATE for a map with k bits set: 1920 / max(k, 16 - k) */
#define GLD_CREDIT_RATE_FOR_MAP_BITS(k) \
  (1920u / (((uint32_t)(k) > 8u) ? (uint32_t)(k) : 16u - (uint32_t)(k)))

/* UPLINK_CTRL: not shadowed, acts at once. A disabled uplink drops its packets and counts its
   events in EVENTS_DISCARDED. */
#define GLD_UPLINK_CTRL_MONITOR_SHIFT 0u
#define GLD_UPLINK_CTRL_MONITOR_MASK  0x00000001u
#define GLD_UPLINK_CTRL_ENABLE_SHIFT  8u
#define GLD_UPLINK_CTRL_ENABLE_MASK   0x00000300u
#define GLD_UPLINK_CTRL_ENABLE_UPLINK_MASK(uplink) (0x100u << (uint32_t)(uplink))
#define GLD_UPLINK_CTRL_RESET         0x00000300u

/* ECC_INJECT: ARMED clears when the flip is applied to the next full buffer word stored */
#define GLD_ECC_INJECT_CHECK_BIT_SHIFT 0u
#define GLD_ECC_INJECT_CHECK_BIT_MASK  0x00000007u
#define GLD_ECC_INJECT_CODEWORD_SHIFT  8u
#define GLD_ECC_INJECT_CODEWORD_MASK   0x00000100u
#define GLD_ECC_INJECT_DOUBLE_SHIFT    9u
#define GLD_ECC_INJECT_DOUBLE_MASK     0x00000200u
#define GLD_ECC_INJECT_ARMED_SHIFT     16u
#define GLD_ECC_INJECT_ARMED_MASK      0x00010000u
#define GLD_ECC_INJECT_RESET           0x00000000u

/* ECC_ERROR_INFO: the first fatal error since the last clear, valid with STATUS.ECC_FATAL */
#define GLD_ECC_ERROR_INFO_ADDRESS_SHIFT 0u
#define GLD_ECC_ERROR_INFO_ADDRESS_MASK  0x000001FFu
#define GLD_ECC_ERROR_INFO_ARRAY_SHIFT   16u
#define GLD_ECC_ERROR_INFO_ARRAY_MASK    0x00030000u
#define GLD_ECC_ERROR_INFO_RESET         0x00000000u

/* Arrays in ECC_ERROR_INFO */
#define GLD_ECC_ARRAY_DESCRIPTORS  0u
#define GLD_ECC_ARRAY_LINK_TABLE   1u
#define GLD_ECC_ARRAY_RETURN_FIFO  2u

/* PAGES_LOST: cleared by reset and by a rebuild of the free store, not by COUNTER_CLEAR */
#define GLD_PAGES_LOST_PAGES_SHIFT 0u
#define GLD_PAGES_LOST_PAGES_MASK  0x000003FFu
#define GLD_PAGES_LOST_RESET       0x00000000u

/* Event packet trailer, first word: bit 16 + chip marks a corrupted fragment */
#define GLD_TRAILER_LENGTH_SHIFT    0u
#define GLD_TRAILER_LENGTH_MASK     0x0000FFFFu
#define GLD_TRAILER_CORRUPTED_SHIFT 16u
#define GLD_TRAILER_CORRUPTED_MASK  0x000F0000u

/* Counters reset to zero, are read only and wrap at 32 bits */
#define GLD_COUNTER_RESET 0x00000000u

/* Field helpers */
#define GLD_FIELD_GET(reg, field, value) \
  (((uint32_t)(value) & GLD_##reg##_##field##_MASK) >> GLD_##reg##_##field##_SHIFT)
#define GLD_FIELD_SET(reg, field, value) \
  (((uint32_t)(value) << GLD_##reg##_##field##_SHIFT) & GLD_##reg##_##field##_MASK)

#endif /* GLD_REGS_H */
