// OFDMA ONUs and the upstream receiver that gathers their symbols into shared frames
#pragma once

#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "mpcp_codec.h"
#include "ofdma_config.h"
#include "pcs_ds_sink.h"
#include "pcs_us_source.h"
#include "tb_common.h"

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

class OfdmaOnu {
 public:
  enum class State { UNREGISTERED, REQUESTED, REGISTERED, ACTIVE };

  OfdmaOnu(int index, const OfdmaOnuSettings& settings, const OfdmaConfig& config, Rng& rng, OfdmaUpstream& upstream);

  void deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq);
  void tick(Cycle now);
  void reset();

  void set_load(double bytes_per_cycle, Cycle now);
  void flush_queues();
  void set_discovery(bool enable) { discovery_enabled_ = enable; }
  // A REGISTER_REQ is sent only where the filter accepts its arrival and length at the receiver, in testbench cycles
  void set_request_filter(std::function<bool(Cycle arrival, Cycle length)> filter) { request_filter_ = std::move(filter); }

  int index() const { return index_; }
  uint64_t mac() const { return mac_; }
  Cycle rtt_cycles() const { return down_cycles_ + up_cycles_; }
  State state() const { return state_; }
  int llid() const { return llid_; }
  int frames_sent() const { return frames_sent_; }
  int reports_sent() const { return reports_sent_; }
  int attempts() const { return attempts_; }
  int windows_missed() const { return windows_missed_; }
  Cycle shortest_slack() const { return shortest_slack_; }

 private:
  struct Received {
    Cycle arrive_sof;
    Cycle process_at;
    DownstreamFrame frame;
    DownstreamMpcp message;
    int64_t reference_tq;
  };
  struct Grant {
    int64_t start_tq;
    int block_first;
    int block_last;
    uint8_t force_report;
    uint16_t lengths[NUM_QUEUES];
    bool ack_grant;
    Cycle transmit_at;
  };

  void process(const Received& received, Cycle now);
  void on_discovery_gate(const DownstreamMpcp& message, Cycle now);
  void on_register(const DownstreamMpcp& message, Cycle now);
  void on_gate(const Received& received, Cycle now);
  void transmit(const Grant& grant, Cycle now);
  void transmit_request(Cycle now);
  void arrivals(Cycle now);
  bool register_arrived(Cycle now) const;

  int index_;
  OfdmaOnuSettings settings_;
  const OfdmaConfig& config_;
  Rng& rng_;
  OfdmaUpstream& upstream_;
  uint64_t mac_;
  Cycle down_cycles_;
  Cycle up_cycles_;
  std::function<bool(Cycle arrival, Cycle length)> request_filter_;

  bool clock_valid_ = false;
  int64_t offset_ = 0;  // ONU time in cycles = testbench cycle + offset
  State state_ = State::UNREGISTERED;
  bool discovery_enabled_ = false;
  int llid_ = -1;
  uint8_t epoch_ = 0;
  uint16_t sync_time_ = 0;
  int failures_ = 0;
  int windows_to_skip_ = 0;
  int attempts_ = 0;
  int windows_missed_ = 0;
  int64_t request_tq_ = 0;
  bool request_pending_ = false;
  Cycle request_port_cycle_ = 0;

  std::deque<Received> received_;
  std::vector<Grant> grants_;
  std::deque<int> queues_[NUM_QUEUES];
  int64_t queue_bytes_[NUM_QUEUES] = {};
  Cycle next_arrival_[NUM_QUEUES] = {};

  int frames_sent_ = 0;
  int reports_sent_ = 0;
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
