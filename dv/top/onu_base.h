// The ONU side of MPCP that the TDMA and OFDMA ONU models share: its clock, registration with backoff, and the
// upstream queues
#pragma once

#include <deque>
#include <functional>

#include "mpcp_codec.h"
#include "olt_config.h"
#include "pcs_ds_sink.h"
#include "pcs_us_source.h"
#include "tb_common.h"

namespace tb {

// An extra frame a test puts into the next burst after the REPORT
struct InjectedFrame {
  std::vector<uint8_t> bytes;
  uint16_t llid = 0;
  int cut_beats = -1;  // a cut frame is followed by the next one at once, or ends the burst
};

class OnuBase {
 public:
  enum class State { UNREGISTERED, REQUESTED, REGISTERED, ACTIVE };

  OnuBase(int index, uint64_t mac, Cycle down_cycles, Cycle up_cycles, const OltConfig& config, Rng& rng);
  virtual ~OnuBase() = default;

  void tick(Cycle now);
  void flush_queues();
  // Frames of one length put in a queue at once, up to the queue limit, so that the next REPORT carries them
  void add_frames(int queue, int length, int count);
  void set_discovery(bool enable) { discovery_enabled_ = enable; }
  // A step in the upstream fiber delay, which the next RTT measurement shows
  void add_upstream_delay(Cycle cycles) { up_cycles_ += cycles; }
  // Takes the first REGISTER_REQ delay from the drawn one on that this accepts, given the receiver slot in testbench
  // cycles at us_in without the PCS latency, and sends no request in a window where it accepts none
  void set_request_filter(std::function<bool(Cycle arrival, Cycle length)> filter) { request_filter_ = std::move(filter); }

  int index() const { return index_; }
  uint64_t mac() const { return mac_; }
  double load() const { return load_; }
  Cycle rtt_cycles() const { return down_cycles_ + up_cycles_; }
  Cycle down_cycles() const { return down_cycles_; }
  Cycle up_cycles() const { return up_cycles_; }
  int64_t clock_offset() const { return offset_; }
  State state() const { return state_; }
  int llid() const { return llid_; }
  uint8_t epoch() const { return epoch_; }
  int reports_sent() const { return reports_sent_; }
  int gates_ignored() const { return gates_ignored_; }
  int attempts() const { return attempts_; }

 protected:
  struct Received {
    Cycle process_at;
    Cycle arrive_sof;
    DownstreamFrame frame;
    DownstreamMpcp message;
    int64_t reference_tq;
  };

  // Build-specific steps
  virtual void on_discovery_gate(const DownstreamMpcp& message, Cycle now) = 0;
  virtual void on_gate(const Received& received, Cycle now) = 0;
  // Sends every grant whose time has come
  virtual void transmit_due(Cycle now) = 0;
  virtual void drop_grants() = 0;
  virtual void send_burst(const UpstreamBurst& burst, Cycle now) = 0;

  void process(const Received& received, Cycle now);
  // A REGISTER that has arrived but is still being processed holds the backoff back
  bool register_on_its_way(Cycle now) const;
  void on_register(const DownstreamMpcp& message, Cycle now);
  void transmit_request(Cycle now);
  void arrivals(Cycle now);
  int frame_length();
  void clear_registration();

  int index_;
  const OltConfig& base_config_;
  Rng& rng_;
  uint64_t mac_;
  Cycle down_cycles_;
  Cycle up_cycles_;

  // Traffic
  double load_ = 0.0;  // offered upstream load of all eight queues
  int queue_limit_bytes_ = 60000;
  int frame_bytes_ = 0;  // frames of this one length into queue 0 only, instead of the mix over all eight queues
  int pending_depth_ = 4;

  bool clock_valid_ = false;
  int64_t offset_ = 0;  // ONU time in cycles = testbench cycle + offset
  State state_ = State::UNREGISTERED;
  bool discovery_enabled_ = true;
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
  std::deque<int> queues_[NUM_QUEUES];
  int64_t queue_bytes_[NUM_QUEUES] = {};
  Cycle next_arrival_[NUM_QUEUES] = {};

  int reports_sent_ = 0;
  int gates_ignored_ = 0;
};

}  // namespace tb
