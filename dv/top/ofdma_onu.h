// OFDMA ONUs and the upstream receiver that gathers their symbols into shared frames
#pragma once

#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "ofdma_config.h"
#include "onu_base.h"

namespace tb {

// What one ONU puts into one frame, as the receiver sees it
struct MemberSymbols {
  int onu = -1;
  uint16_t llid = 0;
  int64_t start_tq = 0;  // S on the ONU clock
  Cycle arrival = 0;     // first symbol at the OLT, before the PCS latency
  int block_first = 0;
  int block_last = 0;
  Cycle window_end = 0;  // port cycle after the member's share of the frame
  Cycle rtt = 0;         // the ONU's round trip when it sent
  std::vector<PortFrame> frames;
};

struct ReceivedFrame {
  Cycle port_start = 0;
  std::vector<MemberSymbols> members;
};

// Frames are delivered at us_in in block order, each block taking 1/64 of the frame time, so a member's frames
// start at its first block's share of the frame after its own arrival
class OfdmaUpstream {
 public:
  OfdmaUpstream(const OfdmaConfig& config, PcsUpstreamSource& pcs) : config_(config), pcs_(pcs) {}

  void add_member(const MemberSymbols& member, Cycle now);
  void add_burst(const UpstreamBurst& burst, Cycle now) { pcs_.add_burst(burst, now); }
  void tick(Cycle now);
  void clear() { frames_.clear(); }
  bool pending() const { return !frames_.empty(); }

  std::function<void(const ReceivedFrame&)> on_frame;
  int frames_delivered() const { return delivered_; }
  int frames_with_holes() const { return holes_; }

 private:
  void deliver(ReceivedFrame& frame, Cycle now);

  const OfdmaConfig& config_;
  PcsUpstreamSource& pcs_;
  std::deque<ReceivedFrame> frames_;
  int delivered_ = 0;
  int holes_ = 0;
};

struct OfdmaOnuSettings {
  // Round trip in cycles, split evenly between the two directions
  Cycle rtt_cycles = 31250;
  int pending_depth = 4;
  double load_bytes_per_cycle = 0.0;
  int queue_limit_bytes = 60000;
  // Processing time of a GATE, drawn uniformly in [nominal - jitter, nominal + jitter] TQ from its arrival
  int processing_tq = 2188;
  int jitter_tq = 625;
};

class OfdmaOnu : public OnuBase {
 public:
  OfdmaOnu(int index, const OfdmaOnuSettings& settings, const OfdmaConfig& config, Rng& rng, OfdmaUpstream& upstream);

  void deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq);
  void reset() {
    clear_registration();
    injected_.clear();
  }
  // New load whose arrivals begin now
  void set_load(double bytes_per_cycle, Cycle now);
  // Keeps its grants and sends nothing in them, so its frames may go without a start
  void set_mute(bool enable) { mute_ = enable; }
  // Ignores a GATE that the PCS held inside its frame past the start time, as the TDMA ONU does, instead of failing
  void set_ignore_held_gates(bool enable) { ignore_held_ = enable; }
  // Fills every member share with REPORTs, one every 4 TQ, and sends no data
  void set_report_flood(bool enable) { report_flood_ = enable; }
  // A second REPORT after the data of a member that carries data
  void set_two_reports(bool enable) { two_reports_ = enable; }
  // Extra frames after the REPORT of the next members, in place of their data, as many as each share holds
  void inject(const InjectedFrame& frame) { injected_.push_back(frame); }
  bool holds_injected() const { return !injected_.empty(); }

  int frames_sent() const { return frames_sent_; }
  int windows_missed() const { return windows_missed_; }
  Cycle shortest_slack() const { return shortest_slack_; }

 private:
  struct Grant {
    int64_t start_tq;
    int block_first;
    int block_last;
    uint8_t force_report;
    uint16_t lengths[NUM_QUEUES];
    bool ack_grant;
    Cycle transmit_at;
  };

  void on_discovery_gate(const DownstreamMpcp& message, Cycle now) override;
  void on_gate(const Received& received, Cycle now) override;
  void transmit_due(Cycle now) override;
  void drop_grants() override { grants_.clear(); }
  void send_burst(const UpstreamBurst& burst, Cycle now) override { upstream_.add_burst(burst, now); }
  void transmit(const Grant& grant, Cycle now);

  OfdmaOnuSettings settings_;
  const OfdmaConfig& config_;
  OfdmaUpstream& upstream_;

  std::vector<Grant> grants_;
  bool mute_ = false;
  bool ignore_held_ = false;
  bool report_flood_ = false;
  bool two_reports_ = false;
  std::deque<InjectedFrame> injected_;
  int frames_sent_ = 0;
  int windows_missed_ = 0;
  Cycle shortest_slack_ = INT64_MAX;
};

class OfdmaOnuPopulation {
 public:
  OfdmaOnuPopulation(const OfdmaConfig& config, Rng& rng, OfdmaUpstream& upstream)
      : config_(config), rng_(rng), upstream_(upstream) {}

  OfdmaOnu& add(const OfdmaOnuSettings& settings);
  void deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq);
  void tick(Cycle now);
  void reset();

  size_t size() const { return onus_.size(); }
  OfdmaOnu& operator[](size_t index) { return *onus_[index]; }
  OfdmaOnu* by_mac(uint64_t mac);
  OfdmaOnu* by_llid(int llid);
  bool all_active() const;

 private:
  const OfdmaConfig& config_;
  Rng& rng_;
  OfdmaUpstream& upstream_;
  std::vector<std::unique_ptr<OfdmaOnu>> onus_;
};

}  // namespace tb
