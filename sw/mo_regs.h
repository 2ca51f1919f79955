/* Mellen-OLT registers as seen by software */
#ifndef MO_REGS_H
#define MO_REGS_H

#include <stdint.h>

/* Register byte offsets */
#define MO_REG_ID                   0x000u
#define MO_REG_INFO                 0x004u
#define MO_REG_CTRL                 0x008u
#define MO_REG_COMMAND              0x00Cu
#define MO_REG_STATUS               0x010u
#define MO_REG_TIME_LOAD            0x014u
#define MO_REG_TIME_NOW             0x018u
#define MO_REG_CYCLE_PERIOD         0x01Cu
#define MO_REG_BURST_OVERHEAD       0x020u
#define MO_REG_PROC_MARGIN          0x024u
#define MO_REG_GATE_LEAD            0x028u
#define MO_REG_CODING_MULT          0x02Cu
#define MO_REG_RELEASE_LEAD         0x030u
#define MO_REG_MIN_GRANT            0x034u
#define MO_REG_BRX_LEAD             0x040u
#define MO_REG_ON_TIME_TOL          0x044u
#define MO_REG_EARLY_WINDOW         0x048u
#define MO_REG_LATE_WINDOW          0x04Cu
#define MO_REG_DRIFT_THRESHOLD      0x050u
#define MO_REG_DISC_PERIOD          0x060u
#define MO_REG_DISC_RTT_RANGE       0x064u
#define MO_REG_DISC_RANDOM          0x068u
#define MO_REG_DISC_REQ_LENGTH      0x06Cu
#define MO_REG_WATCHDOG_TIMEOUT     0x070u
#define MO_REG_ACK_TIMEOUT          0x074u
#define MO_REG_OLT_MAC_LOW          0x078u
#define MO_REG_OLT_MAC_HIGH         0x07Cu
#define MO_REG_DEREG_COMMAND        0x080u
#define MO_REG_REG_STATUS           0x084u
#define MO_REG_SWEEP_STEP           0x090u
#define MO_REG_OFDMA_SYMBOL         0x0A0u
#define MO_REG_OFDMA_BLOCK_RECIP    0x0A4u
#define MO_REG_EQ_MARGIN            0x0A8u
#define MO_REG_OFDMA_FRAME          0x0ACu
#define MO_REG_IRQ_CAUSE            0x0C0u
#define MO_REG_IRQ_MASK             0x0C4u
#define MO_REG_TABLE_CTRL           0x100u
#define MO_REG_TABLE_DATA0          0x104u
#define MO_REG_TABLE_DATA1          0x108u
#define MO_REG_TABLE_DATA2          0x10Cu
#define MO_REG_TABLE_DATA3          0x110u
#define MO_REG_STAT_CTRL            0x120u
#define MO_REG_STAT_DATA            0x124u
#define MO_REG_COUNT_BASE           0x140u
#define MO_NUM_GLOBAL_COUNTERS      22u
#define MO_REG_COUNT(counter)       (MO_REG_COUNT_BASE + 4u * (uint32_t)(counter))
#define MO_REG_TABLE_DATA(word)     (MO_REG_TABLE_DATA0 + 4u * (uint32_t)(word))

/* Field access, for any NAME with NAME_LSB and NAME_WIDTH */
#define MO_FIELD_MASK(name) \
  ((uint32_t)((((uint64_t)1u << name##_WIDTH) - 1u) << name##_LSB))
#define MO_FIELD_GET(name, word) \
  (((uint32_t)(word) & MO_FIELD_MASK(name)) >> name##_LSB)
#define MO_FIELD_SET(name, value) \
  (((uint32_t)(value) << name##_LSB) & MO_FIELD_MASK(name))

/* Fields */
#define MO_ID_VALUE_LSB                   0u
#define MO_ID_VALUE_WIDTH                 32u

#define MO_INFO_NUM_LLIDS_LSB             0u
#define MO_INFO_NUM_LLIDS_WIDTH           16u
#define MO_INFO_VARIANT_LSB               16u
#define MO_INFO_VARIANT_WIDTH             1u

#define MO_CTRL_SCHED_ENABLE_LSB          0u
#define MO_CTRL_SCHED_ENABLE_WIDTH        1u
#define MO_CTRL_DISCOVERY_ENABLE_LSB      1u
#define MO_CTRL_DISCOVERY_ENABLE_WIDTH    1u

#define MO_COMMAND_TIME_LOAD_LSB          0u
#define MO_COMMAND_TIME_LOAD_WIDTH        1u
#define MO_COMMAND_TABLE_SWAP_LSB         1u
#define MO_COMMAND_TABLE_SWAP_WIDTH       1u

#define MO_STATUS_INIT_DONE_LSB           0u
#define MO_STATUS_INIT_DONE_WIDTH         1u
#define MO_STATUS_SWAP_PENDING_LSB        1u
#define MO_STATUS_SWAP_PENDING_WIDTH      1u
#define MO_STATUS_SCHED_RUNNING_LSB       2u
#define MO_STATUS_SCHED_RUNNING_WIDTH     1u
#define MO_STATUS_CONFIG_ERROR_LSB        3u
#define MO_STATUS_CONFIG_ERROR_WIDTH      1u
#define MO_STATUS_STAT_OVERFLOW_LSB       4u
#define MO_STATUS_STAT_OVERFLOW_WIDTH     1u

#define MO_TIME_LOAD_VALUE_LSB            0u
#define MO_TIME_LOAD_VALUE_WIDTH          32u
#define MO_TIME_NOW_VALUE_LSB             0u
#define MO_TIME_NOW_VALUE_WIDTH           32u
#define MO_CYCLE_PERIOD_VALUE_LSB         0u
#define MO_CYCLE_PERIOD_VALUE_WIDTH       24u

#define MO_BURST_OVERHEAD_LASER_ON_LSB    0u
#define MO_BURST_OVERHEAD_LASER_ON_WIDTH  8u
#define MO_BURST_OVERHEAD_LASER_OFF_LSB   8u
#define MO_BURST_OVERHEAD_LASER_OFF_WIDTH 8u
#define MO_BURST_OVERHEAD_SYNC_LSB        16u
#define MO_BURST_OVERHEAD_SYNC_WIDTH      8u
#define MO_BURST_OVERHEAD_GUARD_LSB       24u
#define MO_BURST_OVERHEAD_GUARD_WIDTH     8u

#define MO_PROC_MARGIN_VALUE_LSB          0u
#define MO_PROC_MARGIN_VALUE_WIDTH        16u
#define MO_GATE_LEAD_VALUE_LSB            0u
#define MO_GATE_LEAD_VALUE_WIDTH          16u
#define MO_CODING_MULT_VALUE_LSB          0u
#define MO_CODING_MULT_VALUE_WIDTH        18u
#define MO_RELEASE_LEAD_VALUE_LSB         0u
#define MO_RELEASE_LEAD_VALUE_WIDTH       20u
#define MO_MIN_GRANT_VALUE_LSB            0u
#define MO_MIN_GRANT_VALUE_WIDTH          16u
#define MO_BRX_LEAD_VALUE_LSB             0u
#define MO_BRX_LEAD_VALUE_WIDTH           16u
#define MO_ON_TIME_TOL_VALUE_LSB          0u
#define MO_ON_TIME_TOL_VALUE_WIDTH        16u
#define MO_EARLY_WINDOW_VALUE_LSB         0u
#define MO_EARLY_WINDOW_VALUE_WIDTH       16u
#define MO_LATE_WINDOW_VALUE_LSB          0u
#define MO_LATE_WINDOW_VALUE_WIDTH        16u
#define MO_DRIFT_THRESHOLD_VALUE_LSB      0u
#define MO_DRIFT_THRESHOLD_VALUE_WIDTH    16u
#define MO_DISC_PERIOD_VALUE_LSB          0u
#define MO_DISC_PERIOD_VALUE_WIDTH        32u
#define MO_DISC_RTT_RANGE_VALUE_LSB       0u
#define MO_DISC_RTT_RANGE_VALUE_WIDTH     16u

#define MO_DISC_RANDOM_BASE_LSB           0u
#define MO_DISC_RANDOM_BASE_WIDTH         16u
#define MO_DISC_RANDOM_MAX_EXPONENT_LSB   16u
#define MO_DISC_RANDOM_MAX_EXPONENT_WIDTH 4u

#define MO_DISC_REQ_LENGTH_VALUE_LSB      0u
#define MO_DISC_REQ_LENGTH_VALUE_WIDTH    16u
#define MO_WATCHDOG_TIMEOUT_VALUE_LSB     0u
#define MO_WATCHDOG_TIMEOUT_VALUE_WIDTH   32u
#define MO_ACK_TIMEOUT_VALUE_LSB          0u
#define MO_ACK_TIMEOUT_VALUE_WIDTH        32u

/* MAC 00-11-22-33-44-55 is OLT_MAC_HIGH 0x0011, OLT_MAC_LOW 0x22334455 */
#define MO_OLT_MAC_LOW_VALUE_LSB          0u
#define MO_OLT_MAC_LOW_VALUE_WIDTH        32u
#define MO_OLT_MAC_HIGH_VALUE_LSB         0u
#define MO_OLT_MAC_HIGH_VALUE_WIDTH       16u

#define MO_DEREG_COMMAND_LLID_LSB         0u
#define MO_DEREG_COMMAND_LLID_WIDTH       8u

#define MO_REG_STATUS_FREE_COUNT_LSB      0u
#define MO_REG_STATUS_FREE_COUNT_WIDTH    9u
#define MO_REG_STATUS_BACKOFF_LSB         16u
#define MO_REG_STATUS_BACKOFF_WIDTH       4u

#define MO_SWEEP_STEP_VALUE_LSB           0u
#define MO_SWEEP_STEP_VALUE_WIDTH         16u
#define MO_OFDMA_SYMBOL_VALUE_LSB         0u
#define MO_OFDMA_SYMBOL_VALUE_WIDTH       16u
#define MO_OFDMA_BLOCK_RECIP_VALUE_LSB    0u
#define MO_OFDMA_BLOCK_RECIP_VALUE_WIDTH  16u
#define MO_EQ_MARGIN_VALUE_LSB            0u
#define MO_EQ_MARGIN_VALUE_WIDTH          16u
#define MO_OFDMA_FRAME_VALUE_LSB          0u
#define MO_OFDMA_FRAME_VALUE_WIDTH        8u

#define MO_IRQ_CAUSE_VALUE_LSB            0u
#define MO_IRQ_CAUSE_VALUE_WIDTH          12u
#define MO_IRQ_MASK_VALUE_LSB             0u
#define MO_IRQ_MASK_VALUE_WIDTH           12u

#define MO_TABLE_CTRL_INDEX_LSB           0u
#define MO_TABLE_CTRL_INDEX_WIDTH         8u
#define MO_TABLE_CTRL_SELECT_LSB          8u
#define MO_TABLE_CTRL_SELECT_WIDTH        2u
#define MO_TABLE_CTRL_WRITE_LSB           12u
#define MO_TABLE_CTRL_WRITE_WIDTH         1u
#define MO_TABLE_CTRL_GO_LSB              31u
#define MO_TABLE_CTRL_GO_WIDTH            1u

#define MO_STAT_CTRL_LLID_LSB             0u
#define MO_STAT_CTRL_LLID_WIDTH           8u
#define MO_STAT_CTRL_COUNTER_LSB          8u
#define MO_STAT_CTRL_COUNTER_WIDTH        3u
#define MO_STAT_CTRL_GO_LSB               31u
#define MO_STAT_CTRL_GO_WIDTH             1u

/* Reset values */
#define MO_ID_RESET                 0x4D4F4C54u
#define MO_CTRL_RESET               0x00000000u
#define MO_STATUS_RESET             0x00000000u
#define MO_TIME_LOAD_RESET          0x00000000u
#define MO_CYCLE_PERIOD_RESET       0x001E8480u
#define MO_BURST_OVERHEAD_RESET     0x08202020u
#define MO_PROC_MARGIN_RESET        0x00000400u
#define MO_GATE_LEAD_RESET          0x00000080u
#define MO_CODING_MULT_RESET        0x00000D33u
#define MO_RELEASE_LEAD_RESET       0x00004000u
#define MO_MIN_GRANT_RESET          0x000025D4u
#define MO_BRX_LEAD_RESET           0x00000014u
#define MO_ON_TIME_TOL_RESET        0x00000005u
#define MO_EARLY_WINDOW_RESET       0x0000000Fu
#define MO_LATE_WINDOW_RESET        0x0000000Fu
#define MO_DRIFT_THRESHOLD_RESET    0x0000000Au
#define MO_DISC_PERIOD_RESET        0x0000F424u
#define MO_DISC_RTT_RANGE_RESET     0x000030D4u
#define MO_DISC_RANDOM_RESET        0x00040040u
#define MO_DISC_REQ_LENGTH_RESET    0x00000080u
#define MO_WATCHDOG_TIMEOUT_RESET   0x002FAF08u
#define MO_ACK_TIMEOUT_RESET        0x0000F424u
#define MO_OLT_MAC_LOW_RESET        0x00000000u
#define MO_OLT_MAC_HIGH_RESET       0x00000000u
#define MO_SWEEP_STEP_RESET         0x00000010u
#define MO_OFDMA_SYMBOL_RESET       0x00000000u
#define MO_OFDMA_BLOCK_RECIP_RESET  0x00000000u
#define MO_EQ_MARGIN_RESET          0x00000271u
#define MO_OFDMA_FRAME_RESET        0x00000000u
#define MO_IRQ_CAUSE_RESET          0x00000000u
#define MO_IRQ_MASK_RESET           0x00000000u
#define MO_TABLE_CTRL_RESET         0x00000000u
#define MO_TABLE_DATA_RESET         0x00000000u
#define MO_STAT_CTRL_RESET          0x00000000u
#define MO_STAT_DATA_RESET          0x00000000u
#define MO_COUNT_RESET              0x00000000u

/* TABLE_CTRL.SELECT */
typedef enum {
  MO_TABLE_SLA      = 0,
  MO_TABLE_LLID     = 1,
  MO_TABLE_CALENDAR = 2
} mo_table_select_t;

/* STAT_CTRL.COUNTER, per-LLID counters */
typedef enum {
  MO_STAT_RX_FRAMES   = 0,
  MO_STAT_RX_BYTES    = 1,
  MO_STAT_RX_MPCPDUS  = 2,
  MO_STAT_TX_GATES    = 3,
  MO_STAT_GRANT_BYTES = 4,
  MO_STAT_BURSTS_OK   = 5,
  MO_STAT_BURSTS_BAD  = 6,
  MO_STAT_ERRORS      = 7
} mo_stat_counter_t;
#define MO_NUM_STAT_COUNTERS 8u

/* IRQ_CAUSE and IRQ_MASK bits */
typedef enum {
  MO_IRQ_ROGUE_BURST   = 0,
  MO_IRQ_DRIFT         = 1,
  MO_IRQ_MISSING_BURST = 2,
  MO_IRQ_EARLY_LATE    = 3,
  MO_IRQ_DEREGISTERED  = 4,
  MO_IRQ_REGISTERED    = 5,
  MO_IRQ_CONFIG_ERROR  = 6,
  MO_IRQ_COLLISION     = 7,
  MO_IRQ_MALFORMED     = 8,
  MO_IRQ_GATE_LATE     = 9,
  MO_IRQ_POOL_EMPTY    = 10,
  MO_IRQ_STALE_BURST   = 11
} mo_irq_cause_t;
#define MO_NUM_IRQ_CAUSES 12u

/* Global counters, read at MO_REG_COUNT(counter) */
typedef enum {
  MO_COUNT_DROP_FCS           = 0,
  MO_COUNT_DROP_LENGTH        = 1,
  MO_COUNT_DROP_TRUNCATED     = 2,
  MO_COUNT_DROP_OPCODE        = 3,
  MO_COUNT_DROP_FIELDS        = 4,
  MO_COUNT_DROP_LLID          = 5,
  MO_COUNT_UNREGISTERED       = 6,
  MO_COUNT_REQ_OUTSIDE_WINDOW = 7,
  MO_COUNT_REGISTER_REFUSALS  = 8,
  MO_COUNT_COLLISIONS         = 9,
  MO_COUNT_ROGUE_BURSTS       = 10,
  MO_COUNT_STALE_BURSTS       = 11,
  MO_COUNT_GATE_MOVES         = 12,
  MO_COUNT_FIXED_GATE_DROPS   = 13,
  MO_COUNT_DRIFT_ALARMS       = 14,
  MO_COUNT_DEREGISTRATIONS    = 15,
  MO_COUNT_REGISTRATIONS      = 16,
  MO_COUNT_MISSING_BURSTS     = 17,
  MO_COUNT_DAMAGED_FIXED      = 18,
  MO_COUNT_STALE_MPCPDUS      = 19,
  MO_COUNT_LATE_GATE_DROPS    = 20,
  MO_COUNT_STALE_CANCELS      = 21
} mo_global_counter_t;

/* Service classes in a service-level entry */
typedef enum {
  MO_CLASS_DISABLED    = 0,
  MO_CLASS_FIXED       = 1,
  MO_CLASS_ASSURED     = 2,
  MO_CLASS_BEST_EFFORT = 3
} mo_sla_class_t;

/*
 * Table entries are bit strings held in TABLE_DATA0..3, where TABLE_DATAn
 * holds entry bits 32n+31 to 32n. A field's LSB below is its bit position in
 * the entry, so a field may span two data registers.
 */
#define MO_TABLE_DATA_WORDS              4u

/* Service-level entry, 128 bits */
#define MO_SLA_ENTRY_BITS                128u
#define MO_SLA_MAX_WINDOW_LSB            0u
#define MO_SLA_MAX_WINDOW_WIDTH          16u
#define MO_SLA_CIR_RATE_LSB              16u
#define MO_SLA_CIR_RATE_WIDTH            24u
#define MO_SLA_PIR_RATE_LSB              40u
#define MO_SLA_PIR_RATE_WIDTH            24u
#define MO_SLA_CIR_DEPTH_LSB             64u
#define MO_SLA_CIR_DEPTH_WIDTH           20u
#define MO_SLA_PIR_DEPTH_LSB             84u
#define MO_SLA_PIR_DEPTH_WIDTH           20u
#define MO_SLA_EXCESS_CAP_LSB            104u
#define MO_SLA_EXCESS_CAP_WIDTH          16u
#define MO_SLA_CLASS_LSB                 120u
#define MO_SLA_CLASS_WIDTH               2u

/* LLID entry, 64 bits in TABLE_DATA0..1 */
#define MO_LLID_ENTRY_BITS               64u
#define MO_LLID_SLA_INDEX_LSB            0u
#define MO_LLID_SLA_INDEX_WIDTH          8u
#define MO_LLID_FORCE_REPORT_LSB         8u
#define MO_LLID_FORCE_REPORT_WIDTH       8u
#define MO_LLID_POLL_INTERVAL_LSB        16u
#define MO_LLID_POLL_INTERVAL_WIDTH      16u
#define MO_LLID_SERVICE_INTERVAL_LSB     32u
#define MO_LLID_SERVICE_INTERVAL_WIDTH   16u
#define MO_LLID_ENABLE_LSB               48u
#define MO_LLID_ENABLE_WIDTH             1u

/* Calendar entry, 48 bits in TABLE_DATA0..1, 32 entries */
#define MO_CAL_ENTRIES                   32u
#define MO_CAL_ENTRY_BITS                48u
#define MO_CAL_LENGTH_BYTES_LSB          0u
#define MO_CAL_LENGTH_BYTES_WIDTH        16u
#define MO_CAL_PHASE_LSB                 16u
#define MO_CAL_PHASE_WIDTH               23u
#define MO_CAL_LLID_LSB                  39u
#define MO_CAL_LLID_WIDTH                8u
#define MO_CAL_VALID_LSB                 47u
#define MO_CAL_VALID_WIDTH               1u

/* Put a field of up to 32 bits into an entry held as four data words */
static inline void mo_entry_set(uint32_t data[MO_TABLE_DATA_WORDS], unsigned lsb, unsigned width,
                                uint32_t value)
{
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    uint32_t mask = (uint32_t)1u << (position % 32u);
    if ((value >> bit) & 1u) {
      data[position / 32u] |= mask;
    } else {
      data[position / 32u] &= ~mask;
    }
  }
}

/* Take a field of up to 32 bits out of an entry held as four data words */
static inline uint32_t mo_entry_get(const uint32_t data[MO_TABLE_DATA_WORDS], unsigned lsb,
                                    unsigned width)
{
  uint32_t value = 0u;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    value |= ((data[position / 32u] >> (position % 32u)) & 1u) << bit;
  }
  return value;
}

#endif /* MO_REGS_H */
