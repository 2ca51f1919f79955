// Configuration a test writes to the OLT, shared by the models
#pragma once

#include <algorithm>
#include <string>
#include <vector>

#include "mo_regs.h"
#include "tb_common.h"

namespace tb {

struct SlaEntry {
  uint8_t sla_class = MO_CLASS_ASSURED;
  uint16_t max_window = 8000;
  uint32_t cir_rate = 0xFFFFFF;
  uint32_t pir_rate = 0xFFFFFF;
  uint32_t cir_depth = 0xFFFFF;
  uint32_t pir_depth = 0xFFFFF;
  uint16_t excess_cap = 0xFFFF;
};

struct LlidEntry {
  bool enable = false;
  uint16_t service_interval = 0;  // units of 64 TQ, like the poll interval
  uint16_t poll_interval = 0;
  uint8_t force_report = 0;
  uint8_t sla_index = 0;
};

struct OltConfig {
  uint32_t cycle_period = 0x1E8480;
  uint8_t laser_on_tq = 4;
  uint8_t laser_off_tq = 4;
  uint8_t sync_tq = 8;
  uint8_t guard_tq = 8;
  uint16_t proc_margin_tq = 200;
  // Beyond one longest downstream frame, so no GATE has to move unless a test wants it
  uint16_t gate_lead_tq = 600;
  uint32_t coding_mult = 0x0D33;
  // Above the enable minimum for a GATE lead of up to 2,500 TQ
  uint32_t release_lead_tq = 16384;
  uint16_t min_grant_bytes = 1622;
  uint16_t brx_lead_cycles = 20;
  uint16_t on_time_tol_cycles = 2;
  // Together below five guard times, so the windows of neighbouring bursts never overlap
  uint16_t early_window_cycles = 16;
  uint16_t late_window_cycles = 16;
  uint16_t drift_threshold_cycles = 10;
  uint32_t disc_period_tq = 2000;
  uint16_t disc_rtt_range_tq = 12600;
  uint16_t disc_random_base_tq = 1024;
  uint8_t disc_max_exponent = 3;
  uint16_t disc_req_length_tq = 32;
  // Above 64 times the largest service interval, which the swap check requires
  uint32_t watchdog_timeout_tq = 5000000;
  uint32_t ack_timeout_tq = 100000;
  uint64_t olt_mac = 0x00A0C9000001ull;
  uint16_t sweep_step_cycles = 2;
  uint32_t time_load = 0xFFFFF000u;
  uint32_t irq_mask = (1u << MO_NUM_IRQ_CAUSES) - 1;
  std::vector<SlaEntry> sla = std::vector<SlaEntry>(4);
  std::vector<LlidEntry> llid = std::vector<LlidEntry>(NUM_LLIDS);
  int configured_llids = 16;

  // Lead from placement to arrival, less the RTT
  int lead_tq() const { return proc_margin_tq + gate_lead_tq + PCS_TX_LATENCY_TQ; }

  int burst_tq(int total_bytes) const {
    int64_t coded = ceil_div(static_cast<int64_t>(total_bytes + REPORT_WIRE_BYTES) * coding_mult, 65536);
    return laser_on_tq + sync_tq + static_cast<int>(coded) + laser_off_tq;
  }

  int random_range_tq(int exponent) const {
    int64_t range = static_cast<int64_t>(disc_random_base_tq) << exponent;
    return range > 0xFFFF ? 0xFFFF : static_cast<int>(range);
  }

  int window_tq(int exponent) const {
    return std::min(0xFFFF, disc_rtt_range_tq + disc_req_length_tq + random_range_tq(exponent));
  }

  int64_t min_release_lead_tq() const {
    return static_cast<int64_t>(disc_rtt_range_tq) + proc_margin_tq + gate_lead_tq + 540;
  }

  // The first enable or swap check this configuration breaks, or an empty string
  std::string enable_violation() const {
    if (release_lead_tq < min_release_lead_tq())
      return format("release lead %u TQ below %lld TQ", release_lead_tq, (long long)min_release_lead_tq());
    if (sweep_step_cycles < 2 || sweep_step_cycles > 4096) return format("sweep step of %u cycles", sweep_step_cycles);
    if (brx_lead_cycles >= 5 * guard_tq)
      return format("receiver lead of %u cycles against a guard of %u TQ", brx_lead_cycles, guard_tq);
    if (on_time_tol_cycles > early_window_cycles || on_time_tol_cycles > late_window_cycles)
      return format("on-time tolerance %u cycles wider than a burst window", on_time_tol_cycles);
    if (early_window_cycles + late_window_cycles >= 5 * guard_tq)
      return format("burst windows of %u and %u cycles against a guard of %u TQ", early_window_cycles,
                    late_window_cycles, guard_tq);
    if (cycle_period < (4096u << 8)) return format("cycle period 0x%06x below 4,096 TQ", cycle_period);
    if (coding_mult == 0) return "coding multiplier of zero";
    return table_violation(sla, llid, configured_llids);
  }

  std::string table_violation(const std::vector<SlaEntry>& sla_table, const std::vector<LlidEntry>& llid_table,
                              int llids) const {
    for (size_t index = 0; index < sla_table.size(); index++) {
      const SlaEntry& entry = sla_table[index];
      if (entry.sla_class != MO_CLASS_ASSURED && entry.sla_class != MO_CLASS_BEST_EFFORT) continue;
      if (entry.max_window < min_grant_bytes || entry.cir_depth < min_grant_bytes || entry.pir_depth < min_grant_bytes)
        return format("service level %zu has a window or depth below the minimum grant", index);
    }
    for (int index = 0; index < llids && index < static_cast<int>(llid_table.size()); index++) {
      const LlidEntry& entry = llid_table[index];
      if (!entry.enable) continue;
      if (entry.poll_interval >= entry.service_interval)
        return format("LLID %d polls every %u, not below its service interval %u", index, entry.poll_interval,
                      entry.service_interval);
      if (static_cast<uint64_t>(entry.service_interval) * 64 >= watchdog_timeout_tq)
        return format("LLID %d service interval %u x 64 TQ reaches the watchdog timeout", index,
                      entry.service_interval);
    }
    return "";
  }
};

}  // namespace tb
