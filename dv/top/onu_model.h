// ONU population: fiber delays, queues, processing jitter and the ONU side of MPCP
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "onu_base.h"

namespace tb {

struct OnuSettings {
  double distance_km = 10.0;
  int pending_depth = 4;
  double load_bytes_per_cycle = 0.2;  // offered upstream load of all eight queues
  int queue_limit_bytes = 60000;
  bool two_reports = false;
  // Fill every burst with REPORTs, one every flood_spacing_tq, and send no data
  bool report_flood = false;
  int flood_spacing_tq = 4;
  // Chance that a burst's REPORT carries a random bitmap and lengths instead of the queues, zero lengths included
  double random_reports = 0.0;
  // Frames of this one length into queue 0 only, instead of the mix over all eight queues
  int frame_bytes = 0;
};

class Onu : public OnuBase {
 public:
  Onu(int index, const OnuSettings& settings, const OltConfig& config, Rng& rng, PcsUpstreamSource& upstream);

  void deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq);
  void reset();

  // Test controls
  void set_load(double bytes_per_cycle) { load_ = bytes_per_cycle; }
  void set_frame_bytes(int bytes) { frame_bytes_ = bytes; }
  // Load whose arrivals begin now rather than at the ONU's next burst
  void start_load(double bytes_per_cycle, Cycle now) {
    set_load(bytes_per_cycle);
    arrivals(now);
  }
  void inject(const InjectedFrame& frame) { injected_.push_back(frame); }
  bool holds_injected() const { return !injected_.empty(); }
  void set_two_reports(bool enable) { settings_.two_reports = enable; }
  void set_report_flood(bool enable) { settings_.report_flood = enable; }
  void set_flood_spacing(int tq) { settings_.flood_spacing_tq = tq; }
  void set_random_reports(double chance) { settings_.random_reports = chance; }
  void set_silent(bool enable) { silent_ = enable; }
  void set_ack_flag(uint8_t flag) { ack_flag_ = flag; }
  void request_deregistration() { deregister_next_ = true; }

  double distance_km() const { return settings_.distance_km; }
  bool silent() const { return silent_; }
  int bursts_sent() const { return bursts_sent_; }

 private:
  struct Grant {
    int64_t start_tq;
    int length_tq;
    uint8_t bitmap;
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
  void transmit_grant(const Grant& grant, Cycle now);

  OnuSettings settings_;
  const OltConfig& config_;
  PcsUpstreamSource& upstream_;

  bool silent_ = false;
  uint8_t ack_flag_ = ACK_FLAG_ACK;
  bool deregister_next_ = false;

  std::vector<Grant> grants_;
  std::deque<InjectedFrame> injected_;
  int bursts_sent_ = 0;
};

class OnuPopulation {
 public:
  OnuPopulation(const OltConfig& config, Rng& rng, PcsUpstreamSource& upstream)
      : config_(config), rng_(rng), upstream_(upstream) {}

  Onu& add(const OnuSettings& settings);
  void deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq);
  void tick(Cycle now);
  void reset();

  size_t size() const { return onus_.size(); }
  Onu& operator[](size_t index) { return *onus_[index]; }
  Onu* by_mac(uint64_t mac);
  bool all_active() const;

 private:
  const OltConfig& config_;
  Rng& rng_;
  PcsUpstreamSource& upstream_;
  std::vector<std::unique_ptr<Onu>> onus_;
};

}  // namespace tb
