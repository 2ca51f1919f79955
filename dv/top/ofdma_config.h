// OFDMA settings and the allocator's arithmetic, on top of the common configuration
#pragma once

#include "olt_config.h"

namespace tb {

constexpr int OFDMA_BLOCKS = 64;
constexpr int MOVE_LEAD_TQ = MAX_FRAME_CYCLES / CYCLES_PER_TQ;
// A burst start of a shared frame carries this ONU number in the upstream models
constexpr int FRAME_BURST = -2;

struct OfdmaConfig : OltConfig {
  uint16_t symbol_tq = 40;
  uint8_t frame_symbols = 16;
  // 179 bytes per block and frame, below the 200 bytes that a block's share of a 640 TQ frame carries at the port
  uint16_t block_recip = 365;
  uint16_t eq_margin_tq = 625;

  int frame_tq() const { return std::min(0xFFFF, static_cast<int>(symbol_tq) * frame_symbols); }
  int64_t frame_cycles() const { return static_cast<int64_t>(CYCLES_PER_TQ) * frame_tq(); }
  int block_tq() const { return frame_tq() / OFDMA_BLOCKS; }

  // The allocation rules divide 2^16 and the enable table 2^16 - 1. The two differ only for a reciprocal that
  // divides 2^16, which the tests avoid.
  int block_bytes() const { return block_recip ? 65536 / block_recip : 0; }
  int block_bytes_at_enable() const { return block_recip ? 65535 / block_recip : 0; }
  int blocks_for(int64_t total_bytes) const {
    return static_cast<int>(ceil_div((total_bytes + REPORT_WIRE_BYTES) * block_recip, 65536));
  }
  int64_t trim_limit() const { return static_cast<int64_t>(OFDMA_BLOCKS) * block_bytes() - REPORT_WIRE_BYTES; }

  int frame_lead_tq() const {
    return disc_rtt_range_tq + 1 + proc_margin_tq + eq_margin_tq + PCS_TX_LATENCY_TQ + gate_lead_tq;
  }
  int wait_minimum_tq() const { return proc_margin_tq + eq_margin_tq; }

  std::string ofdma_violation() const {
    int64_t minimum = min_release_lead_tq() + eq_margin_tq;
    if (release_lead_tq < minimum)
      return format("release lead %u TQ below the OFDMA minimum of %lld TQ", release_lead_tq, (long long)minimum);
    if (symbol_tq == 0 || frame_symbols == 0 || block_recip == 0) return "zero symbol time, frame length or reciprocal";
    if (static_cast<int>(symbol_tq) * frame_symbols > 0xFFFF)
      return format("a frame of %d TQ, above the 65,535 TQ of a frame request", static_cast<int>(symbol_tq) * frame_symbols);
    return enable_violation();
  }
};

// Wait-time target S = round_nearest(A - RTT) for an arrival on a TQ edge, in TQ
inline int64_t wait_target_tq(int64_t arrival_tq, int64_t rtt_cycles) {
  int64_t whole = rtt_cycles / CYCLES_PER_TQ;
  int64_t phase = rtt_cycles % CYCLES_PER_TQ;
  return arrival_tq - whole - (phase >= 3 ? 1 : 0);
}

// S = round_nearest(A* - RTT) for a reservation frame, whose arrival A* keeps its cycle phase, in TQ
inline int64_t reservation_target_tq(int64_t arrival_cycles, int64_t rtt_cycles) {
  return -ceil_div(rtt_cycles - 2 - arrival_cycles, CYCLES_PER_TQ);
}

// The frame arrival a member's target implies, the inverse of the rounding above
inline int64_t implied_arrival_tq(int64_t target_tq, int64_t rtt_cycles) {
  int64_t whole = rtt_cycles / CYCLES_PER_TQ;
  int64_t phase = rtt_cycles % CYCLES_PER_TQ;
  return target_tq + whole + (phase >= 3 ? 1 : 0);
}

}  // namespace tb
