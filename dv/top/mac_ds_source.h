// Downstream MAC: random payload frames up to 9,600 bytes, each with its own FCS
#pragma once

#include <deque>

#include "Vmo_top.h"
#include "mpcp_codec.h"
#include "pcs_ds_sink.h"
#include "tb_common.h"

namespace tb {

class MacDownstreamSource {
 public:
  enum class Mode { OFF, RANDOM, JUMBO };

  explicit MacDownstreamSource(Rng& rng) : rng_(rng) {}

  // RANDOM starts a frame in an idle cycle with the given probability
  void set_mode(Mode mode, double start_probability = 0.0) {
    mode_ = mode;
    start_probability_ = start_probability;
  }
  void queue_frame(int length);

  void drive(Vmo_top* top);
  void sample(Vmo_top* top, Cycle now);
  void clear();

  // Called for every data frame the PCS took, in order
  void check(const DownstreamFrame& frame);

  bool busy() const { return !current_.empty() || !queued_.empty(); }
  size_t outstanding() const { return expected_.size(); }

 private:
  struct Frame {
    std::vector<uint8_t> bytes;
    uint16_t llid = 0;
  };
  Frame make_frame(int length);
  int random_length();

  Rng& rng_;
  Mode mode_ = Mode::OFF;
  double start_probability_ = 0.0;
  std::deque<int> queued_;
  Frame frame_;
  std::vector<Beat> current_;
  size_t beat_ = 0;
  std::deque<Frame> expected_;
};

}  // namespace tb
