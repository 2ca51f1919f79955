// Top-level tests of the GATE builder under long PCS stalls and of moved GATEs behind a data frame
#pragma once

#include <functional>
#include <string>

#include "env_base.h"

namespace tb {

// What a test reads from a GATE of its LLID, in OLT cycles
struct GateTiming {
  int64_t arrival;  // of the burst or frame at the receiver
  int64_t latest_egress;
};

struct SweepSettings {
  int llid = 0;
  // Frame ends from first_offset to last_offset cycles after the latest egress of the next REPORT's GATE
  int first_offset = -30;
  int last_offset = 90;
  int step = 3;
  // Arrival after a REPORT beyond which its grant must have been moved
  int64_t moved_after = 0;
  std::function<GateTiming(const DownstreamMpcp&)> timing;
};

struct SweepResult {
  int rounds = 0;
  int reports = 0;
  int moved = 0;
  int over = 0;
  Cycle worst_latency = 0;
  Cycle worst_bound = 0;
  Cycle worst_excess = INT64_MIN;
  Cycle excess_latency = 0;
  Cycle excess_bound = 0;
  Cycle low_offset = INT64_MAX;
  Cycle high_offset = INT64_MIN;
  std::string first_over;
};

// Two 9,600-byte frames back to back, placed once per REPORT of the LLID so that the first ends at a swept offset from
// the latest egress of the GATE for that REPORT. Every REPORT-to-GATE latency is held to 300 cycles plus the rest of
// the data frame on ds_out at the REPORT's last beat. on_gate is called for every REPORT-driven GATE of the LLID, with
// whether its grant was moved.
SweepResult sweep_frame_ends(EnvBase& env, const SweepSettings& settings,
                             const std::function<void(bool moved)>& on_gate);

}  // namespace tb
