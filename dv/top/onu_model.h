// ONU population: fiber delays, queues, processing jitter and the ONU side of MPCP
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "mpcp_codec.h"
#include "olt_config.h"
#include "pcs_ds_sink.h"
#include "pcs_us_source.h"
#include "tb_common.h"

namespace tb {

struct OnuSettings {
  double distance_km = 10.0;
  int pending_depth = 4;
  double load_bytes_per_cycle = 0.2;  // offered upstream load of all eight queues
  int queue_limit_bytes = 60000;
  bool two_reports = false;
  // Fill every burst with REPORTs, one every 4 TQ, and send no data
  bool report_flood = false;
  // Chance that a burst's REPORT carries a random bitmap and lengths instead of the queues, zero lengths included
  double random_reports = 0.0;
  // Frames of this one length into queue 0 only, instead of the mix over all eight queues
  int frame_bytes = 0;
};

// An extra frame a test puts into the next burst after the REPORT
struct InjectedFrame {
  std::vector<uint8_t> bytes;
  uint16_t llid = 0;
  int cut_beats = -1;  // a cut frame is followed by the next one at once, or ends the burst
};

class Onu {
 public:
  enum class State { UNREGISTERED, REQUESTED, REGISTERED, ACTIVE };

  Onu(int index, const OnuSettings& settings, const OltConfig& config, Rng& rng, PcsUpstreamSource& upstream);

  void deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq);
  void tick(Cycle now);
  void reset();

  // Test controls
  void set_load(double bytes_per_cycle) { settings_.load_bytes_per_cycle = bytes_per_cycle; }
  void set_frame_bytes(int bytes) { settings_.frame_bytes = bytes; }
  // Load whose arrivals begin now rather than at the ONU's next burst
  void start_load(double bytes_per_cycle, Cycle now) {
    set_load(bytes_per_cycle);
    arrivals(now);
  }
  void flush_queues();
  void inject(const InjectedFrame& frame) { injected_.push_back(frame); }
  void set_two_reports(bool enable) { settings_.two_reports = enable; }
  void set_report_flood(bool enable) { settings_.report_flood = enable; }
  void set_random_reports(double chance) { settings_.random_reports = chance; }
  void set_discovery(bool enable) { discovery_enabled_ = enable; }
  void add_upstream_delay(Cycle cycles) { up_cycles_ += cycles; }
  void set_silent(bool enable) { silent_ = enable; }
  void set_ack_flag(uint8_t flag) { ack_flag_ = flag; }
  void request_deregistration() { deregister_next_ = true; }
  // Takes the first REGISTER_REQ delay from the drawn one on that this accepts, given the receiver slot in testbench
  // cycles at us_in without the PCS latency, and sends no request in a window where it accepts none
  void set_request_filter(std::function<bool(Cycle arrival, Cycle length)> filter) { request_filter_ = std::move(filter); }

  int index() const { return index_; }
  uint64_t mac() const { return mac_; }
  double distance_km() const { return settings_.distance_km; }
  double load() const { return settings_.load_bytes_per_cycle; }
  bool silent() const { return silent_; }
  Cycle rtt_cycles() const { return down_cycles_ + up_cycles_; }
  Cycle down_cycles() const { return down_cycles_; }
  Cycle up_cycles() const { return up_cycles_; }
  int64_t clock_offset() const { return offset_; }
  State state() const { return state_; }
  int llid() const { return llid_; }
  uint8_t epoch() const { return epoch_; }
  int bursts_sent() const { return bursts_sent_; }
  int reports_sent() const { return reports_sent_; }
  int gates_ignored() const { return gates_ignored_; }
  int attempts() const { return attempts_; }

 private:
  struct Received {
    Cycle process_at;
    Cycle arrive_sof;
    DownstreamFrame frame;
    DownstreamMpcp message;
    int64_t reference_tq;
  };
  struct Grant {
    int64_t start_tq;
    int length_tq;
    uint8_t bitmap;
    uint8_t force_report;
    uint16_t lengths[NUM_QUEUES];
    bool ack_grant;
    Cycle transmit_at;
  };
  struct QueuedFrame {
    int length;
  };

  void process(const Received& received, Cycle now);
  void on_discovery_gate(const DownstreamMpcp& message, Cycle now);
  void on_gate(const DownstreamMpcp& message, Cycle now);
  void on_register(const DownstreamMpcp& message, Cycle now);
  void transmit_grant(const Grant& grant, Cycle now);
  void transmit_request(Cycle now);
  void arrivals(Cycle now);
  int frame_length();

  int index_;
  OnuSettings settings_;
  const OltConfig& config_;
  Rng& rng_;
  PcsUpstreamSource& upstream_;
  uint64_t mac_;
  Cycle down_cycles_;
  Cycle up_cycles_;

  bool clock_valid_ = false;
  int64_t offset_ = 0;  // ONU time in cycles = testbench cycle + offset

  State state_ = State::UNREGISTERED;
  bool discovery_enabled_ = true;
  bool silent_ = false;
  uint8_t ack_flag_ = ACK_FLAG_ACK;
  bool deregister_next_ = false;
  int llid_ = -1;
  uint8_t epoch_ = 0;
  uint16_t sync_time_ = 0;
  int failures_ = 0;
  int windows_to_skip_ = 0;
  int attempts_ = 0;
  int64_t request_tq_ = 0;
  Cycle request_port_cycle_ = 0;
  bool request_pending_ = false;
  std::function<bool(Cycle arrival, Cycle length)> request_filter_;

  std::deque<Received> received_;
  std::vector<Grant> grants_;
  std::deque<QueuedFrame> queues_[NUM_QUEUES];
  int64_t queue_bytes_[NUM_QUEUES] = {};
  Cycle next_arrival_[NUM_QUEUES] = {};
  Cycle arrivals_done_ = 0;
  std::deque<InjectedFrame> injected_;

  int bursts_sent_ = 0;
  int reports_sent_ = 0;
  int gates_ignored_ = 0;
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
