// Downstream PCS: takes frames from ds_out with ready gaps, also inside frames
#pragma once

#include <deque>
#include <functional>
#include <vector>

#include "Vmo_top.h"
#include "mpcp_codec.h"
#include "tb_common.h"

namespace tb {

struct DownstreamFrame {
  std::vector<uint8_t> bytes;
  std::vector<uint8_t> keeps;
  uint16_t llid = 0;
  Cycle sof_cycle = 0;
  Cycle eof_cycle = 0;
};

class PcsDownstreamSink {
 public:
  explicit PcsDownstreamSink(Rng& rng) : rng_(rng) {}

  // Probability of ready low in any cycle, and a gap after each frame
  void set_gaps(double probability, int after_frame_max) {
    gap_probability_ = probability;
    after_frame_max_ = after_frame_max;
  }
  void on_frame(std::function<void(const DownstreamFrame&)> callback) { callback_ = std::move(callback); }
  // Ready low from the next cycle on, for this many cycles
  void hold(int cycles) { gap_left_ = cycles; }

  void drive(Vmo_top* top);
  void sample(Vmo_top* top, Cycle now);
  void clear();
  bool in_frame() const { return open_; }
  // Recent runs of cycles with ready low, as [first, end)
  const std::deque<std::pair<Cycle, Cycle>>& ready_low() const { return ready_low_; }

 private:
  Rng& rng_;
  double gap_probability_ = 0.0;
  int after_frame_max_ = 0;
  int gap_left_ = 0;
  bool ready_ = true;
  std::function<void(const DownstreamFrame&)> callback_;
  std::deque<std::pair<Cycle, Cycle>> ready_low_;

  bool open_ = false;
  DownstreamFrame frame_;

  // Beat offered but not taken, which must be offered again unchanged
  bool stalled_ = false;
  uint32_t stalled_data_ = 0;
  uint8_t stalled_keep_ = 0;
  bool stalled_sof_ = false;
  bool stalled_eof_ = false;
};

}  // namespace tb
