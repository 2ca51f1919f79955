// Upstream PCS and burst receiver: ONU bursts onto us_in at their arrival times
#pragma once

#include <deque>
#include <functional>
#include <set>
#include <vector>

#include "Vmo_top.h"
#include "mpcp_codec.h"
#include "tb_common.h"

namespace tb {

struct PortFrame {
  Cycle sof = 0;
  std::vector<uint8_t> bytes;
  uint16_t llid = 0;
  int cut_beats = -1;  // beats delivered before the frame stops without its end
  int delivered() const { return cut_beats >= 0 ? cut_beats : beats_of(static_cast<int>(bytes.size())); }
};

struct UpstreamBurst {
  int onu = -1;
  bool discovery = false;
  uint16_t llid = 0;
  uint8_t epoch = 0;
  int64_t grant_id = -1;
  Cycle start = 0;      // us_burst_start_i
  Cycle laser_end = 0;  // first cycle after the slot at the port
  Cycle end = 0;        // us_burst_end_i
  Cycle rtt = 0;        // fiber round trip at launch, which a later change of delay does not alter
  std::vector<PortFrame> frames;
};

class PcsUpstreamSource {
 public:
  explicit PcsUpstreamSource(Rng& rng) : rng_(rng) {}

  void add_burst(const UpstreamBurst& burst, Cycle now);
  // Two entries due in one cycle, such as a reservation at a discovery window's open, share one pulse. A strobe
  // already past when it is expected was taken as a stray, when those are allowed, because a GATE that the PCS held
  // inside its frame is decoded only after its burst's strobe.
  void expect_strobe(Cycle cycle) {
    if (strays_allowed_ && cycle < sampled_) return;
    if (!strobes_.count(cycle)) strobes_.insert(cycle);
  }
  // Count strobes for bursts the testbench cannot predict instead of failing on them
  void allow_stray_strobes(bool allow) { strays_allowed_ = allow; }
  int stray_strobes() const { return strays_; }
  void on_burst_start(std::function<void(const UpstreamBurst&, Cycle)> callback) { start_callback_ = std::move(callback); }

  void drive(Vmo_top* top, Cycle now);
  void sample(Vmo_top* top, Cycle now);
  void clear();

  size_t pending() const { return bursts_.size(); }
  size_t sending() const { return active_.size(); }
  int strobes_seen() const { return strobes_seen_; }

 private:
  struct Active {
    UpstreamBurst burst;
    size_t frame = 0;
  };

  Rng& rng_;
  std::deque<UpstreamBurst> bursts_;
  std::deque<Active> active_;
  std::deque<std::pair<Cycle, Cycle>> recent_;  // laser intervals, for overlap checks
  std::deque<bool> recent_discovery_;  // REGISTER_REQs and test bursts, which may overlap others
  std::multiset<Cycle> strobes_;
  std::function<void(const UpstreamBurst&, Cycle)> start_callback_;
  bool owner_valid_ = false;
  const Active* owner_ = nullptr;
  size_t owner_frame_ = 0;
  int strobes_seen_ = 0;
  bool strays_allowed_ = false;
  Cycle sampled_ = 0;
  int strays_ = 0;
};

}  // namespace tb
