// Reference of the OFDMA scheduler: registration, grant sizing, frames, block ranges and wait-time targets
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <vector>

#include "mac_us_sink.h"
#include "mo_regs.h"
#include "mpcp_codec.h"
#include "ofdma_config.h"
#include "ofdma_onu.h"
#include "pcs_ds_sink.h"
#include "sched_model.h"
#include "tb_common.h"
#include "token_model.h"

namespace tb {

class OfdmaModel {
 public:
  explicit OfdmaModel(const OfdmaConfig& config) : config_(config), tokens_(config) {}

  std::function<Cycle(Cycle from, Cycle to)> data_blocking;
  std::function<void(const Deregistration&)> on_deregistration;
  std::function<void(Cycle strobe)> expect_strobe;
  std::function<int64_t(uint64_t mac)> rtt_of_mac;
  // A GATE the calendar explains, given its timestamp and wait time in TQ. True when it was a reservation member.
  std::function<bool(int llid, const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t timestamp,
                     int64_t wait)>
      fixed_gate;
  // Reservations of the calendar near [from, to), in time order: the placement block each is in (guard included),
  // its release, and the tail its release leaves
  struct ReservedSpan {
    int64_t begin = 0, end = 0, release = 0, tail = 0;
  };
  std::function<std::vector<ReservedSpan>(int64_t from, int64_t to)> reserved_spans;

  void set_time_offset(int64_t offset) { offset_ = offset; }
  void reset();

  void on_downstream(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_upstream_frame(const UpstreamFrame& frame, Cycle now);
  void on_receiver_burst(const ReceiverBurst& burst);
  void on_frame_start(Cycle now);
  void on_received_frame(const ReceivedFrame& frame);
  void tick(Cycle now);
  void finish(Cycle now);

  // Test settings
  void set_latency_limit(int cycles, bool add_data_in_flight) {
    latency_limit_ = cycles;
    latency_adds_data_ = add_data_in_flight;
  }
  void set_gate_timeout(int cycles) { gate_timeout_ = cycles; }
  // The latency limit also bounds a grant for a pending request, from its frame's start to its GATE
  void set_completion_latency(bool enable) { completion_latency_ = enable; }
  void set_service_check(bool enable) { service_check_ = enable; }
  // Late member GATEs may be moved: the latency bound then does not apply, and frames may be placed with the longer lead
  void allow_moves(bool allow) { moves_allowed_ = allow; }
  // Tables that a swap makes active at this boundary (OLT cycles). Grants sized near it may use either.
  void swap_tables_at(int64_t boundary, const std::vector<SlaEntry>& sla, const std::vector<LlidEntry>& llid) {
    swap_boundary_ = boundary;
    swap_sla_ = sla;
    swap_llid_ = llid;
  }
  struct SwapCounts {
    int before = 0, after = 0, either_old = 0, either_new = 0;
  };
  const SwapCounts& swap_counts() const { return swap_counts_; }
  // What became of every REPORT accepted from an active LLID
  struct ReportCounts {
    int accepted = 0, granted = 0, idle = 0, pended = 0, replaced = 0, served = 0, dropped = 0;
  };
  const ReportCounts& report_counts() const { return report_counts_; }
  int pending_requests() const;

  // Frames the test knows will have no burst start, such as one whose only member moved
  void allow_missing_frames(bool allow) { missing_allowed_ = allow; }
  // An ONU the test keeps from sending: frames whose live members are all such LLIDs may go missing
  void allow_missing_llid(int llid, bool allow) { llids_[llid].missing_allowed = allow; }
  // A REGISTER_REQ takes the lowest free LLID the pool holds, instead of one never used, so that an ONU can register
  // again on the LLID it lost
  void reuse_llids(bool enable) { reuse_llids_ = enable; }
  // GATEs held downstream far beyond the 300-cycle path, by moves or PCS stalls: a poll may leave any time after the
  // REPORT it raced, a grant's GATE may be lost, and a GATE held inside its frame may be decoded after its own frame
  // has started
  void allow_late_gates(bool enable) { late_gates_allowed_ = enable; }

  // A member of the reservation frame at A, whose group is scheduled at A* (OLT cycles)
  void reserve_member(int64_t arrival, int64_t scheduled, int llid, int block_first, int block_last, Cycle gate_cycle);
  // A count the test has seen happen, which the model cannot predict by itself
  void count(int counter) { counts_.global[counter]++; }
  // Software deregistration, with the REGISTER it owes
  void deregister(int llid, Cycle now, DeregCause cause = DeregCause::SOFTWARE);
  // An RTT that moves by the drift threshold raises the alarm and deregisters the LLID, instead of failing the test,
  // and a frame may start early or late
  void allow_drift(bool allow) { drift_allowed_ = allow; }
  bool active(int llid) const { return llids_[llid].state == Llid::State::ACTIVE; }
  uint8_t epoch(int llid) const { return llids_[llid].epoch; }
  // Arrival of the oldest frame the LLID holds a member in, or -1
  int64_t next_member_arrival(int llid) const {
    return llids_[llid].outstanding.empty() ? -1 : llids_[llid].outstanding.front();
  }
  // The frames an interval at the receiver meets, guard times included, or the windows
  bool clear_of_frames(int64_t from, int64_t length) const;

  struct Figures {
    int frames = 0;
    int frames_started = 0;
    int shared_frames = 0;
    int most_members = 0;
    int blocks_used = 0;
    int members_checked = 0;
    int tail_bound_frames = 0;
    int arrival_error_low = INT32_MAX, arrival_error_high = INT32_MIN;
    int stepped_members = 0;  // sent after a fiber delay step on a GATE of the old RTT
    int old_rtt_gates = 0;    // GATEs placed with the RTT from before its last change
    int64_t frame_gap_low = INT64_MAX, frame_gap_high = INT64_MIN;  // cycles after the previous frame's tail
    int trims = 0;
    int64_t refunded = 0;
    int polls = 0;
    int grants_from_reports = 0;
    int grants_from_pending = 0;
    int late_placed = 0;
    int slow_gates = 0;  // REPORT-driven GATEs beyond the latency bound, allowed only with moves
    int dropped = 0;  // grants whose GATE never came, allowed only with moves
    int lost = 0;     // grants replaced by the pending REPORT's, allowed only with late GATEs
    int held_gates = 0;  // GATEs decoded after their frame had started or gone missing
    int64_t discovery_lead_low = INT64_MAX;  // discovery GATE timestamp to window open, TQ
  };
  struct WaitRange {
    int64_t low = INT64_MAX, high = INT64_MIN;
    int count = 0;
  };

  const ModelCounts& counts() const { return counts_; }
  TokenModel& tokens() { return tokens_; }
  const Figures& figures() const { return figures_; }
  const std::vector<Cycle>& latencies() const { return latencies_; }
  const std::vector<Cycle>& completion_latencies() const { return completion_latencies_; }
  // Largest latency beyond its limit, negative when every one was within
  Cycle worst_latency_excess() const { return worst_excess_; }
  // Frames with a live member that started early or late
  int early_late() const { return early_late_; }
  const WaitRange& waits(int llid) const { return waits_[llid]; }
  int active_llids() const;
  int discovery_windows() const { return windows_seen_; }
  int64_t rtt(int llid) const { return llids_[llid].rtt; }
  // End of the last frame or window placed, guard included, in OLT cycles
  int64_t tail() const { return tail_; }
  bool quiet() const;
  // Wait times of the member GATEs of every frame, by frame arrival and LLID, with each GATE's timestamp
  struct MemberGate {
    int llid;
    int64_t timestamp_tq;
    int64_t wait_tq;
    Cycle sof;
  };
  const std::map<int64_t, std::vector<MemberGate>>& frame_gates() const { return frame_gates_; }

 private:
  enum class Kind { DYNAMIC, POLL, REG_ACK, FIXED };
  enum class Result { ON_TIME, EARLY_LATE, MISSING };

  struct Grant {
    ReportFields report;
    SlaEntry sla;
    uint8_t force = 0xFF;
    int era = 0;  // tables of the swap: 0 old, 1 new, -1 either
    SlaEntry other_sla;
    uint8_t other_force = 0xFF;
    Cycle issued = 0;
    Cycle trigger = 0;
    bool from_report = false;
    int pool_handle = -1;
    Cycle previous_grant = 0;
  };
  struct Member {
    Kind kind;
    int llid;
    int block_first, block_last;
    Cycle gate_cycle;
    uint8_t epoch;
    int64_t rtt = 0;  // the RTT its GATE was made with
  };
  struct Frame {
    int64_t arrival;  // OLT cycles, on a TQ edge unless reserved
    int64_t begin;    // receiver occupancy, and its end with the guard
    int64_t end;
    int64_t tail;     // earliest arrival of a dynamic frame after it
    bool reserved = false;
    std::vector<Member> members;
    Cycle first_gate = INT64_MAX;
    bool started = false;
    Result result = Result::ON_TIME;
    bool live = false;
  };
  struct Outcome {
    Result result;
    bool live;
    bool reserved;
  };
  struct Llid {
    enum class State { FREE, REGISTERING, ACTIVE } state = State::FREE;
    uint8_t epoch = 0;
    uint64_t mac = 0;
    int64_t rtt = 0;
    int64_t reference_rtt = 0;
    int64_t previous_rtt = 0;
    Cycle rtt_changed = INT64_MIN / 2;
    bool alarmed = false;
    bool ack_grant_seen = false;
    Cycle register_sent = 0;
    bool has_pending = false;
    ReportFields pending;
    std::optional<Grant> expected;
    std::deque<int64_t> outstanding;  // frame arrivals of members in service
    bool poll_due = false;
    Cycle last_grant = 0;
    Cycle last_gate = 0;
    bool missing_allowed = false;
    // Window closes counted when the LLID was taken and when it was freed, for the pool's hold rule
    int64_t allocated_closes = -1;
    int64_t freed_closes = -1;
    bool held = false;
  };
  struct Window {
    int64_t open, close;
    bool collision = false;
  };
  struct ExpectedRegister {
    uint64_t mac;
    int llid;
    uint8_t epoch;
    uint8_t flag;
    uint8_t pending;
    Cycle due;
  };

  int64_t olt(Cycle cycle) const { return cycle + offset_; }
  int64_t lead_cycles() const { return static_cast<int64_t>(CYCLES_PER_TQ) * config_.frame_lead_tq(); }
  bool in_service(const Llid& llid) const { return llid.expected.has_value() || !llid.outstanding.empty(); }
  void on_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_discovery_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_register(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_report(const UpstreamFrame& frame, Cycle now);
  void on_request(const UpstreamFrame& frame, Cycle now);
  void on_ack(const UpstreamFrame& frame, Cycle now);
  bool ranging(int llid, const UpstreamFrame& frame, Cycle now);
  bool issue(int llid, const ReportFields& report, Cycle now, bool from_report, Cycle trigger);
  bool check_size(int llid, const DownstreamMpcp& message, const DownstreamFrame& frame, int64_t total);
  Frame* frame_near(int64_t arrival);
  Frame& place_frame(int64_t arrival);
  void check_overlap(const Frame& frame);
  void check_placement(const Frame& frame);
  void complete(Frame& frame, Cycle now, Result result);
  void expire(Frame& frame, Cycle now);
  void resolve_held(int index, uint8_t epoch, Kind kind, Outcome& outcome, Cycle now);
  bool fits_split(const ReportFields& report, uint8_t force, const DownstreamMpcp& message, int64_t total) const;
  void close_windows(int64_t before);

  const OfdmaConfig& config_;
  int64_t offset_ = 0;
  Llid llids_[NUM_LLIDS];
  std::map<int64_t, Frame> frames_;
  std::map<int64_t, Outcome> outcomes_;  // completed frames, kept longer than the frames
  std::map<int64_t, std::vector<MemberGate>> frame_gates_;
  int64_t tail_ = INT64_MIN;  // OLT cycles
  std::deque<Window> windows_;
  std::deque<std::pair<int64_t, int64_t>> window_spans_;  // open, and close plus guard
  int windows_seen_ = 0;
  int64_t closes_ = 0;
  int exponent_ = 0;
  std::deque<ExpectedRegister> registers_;
  ModelCounts counts_;
  TokenModel tokens_;
  Figures figures_;
  WaitRange waits_[NUM_LLIDS];
  std::vector<Cycle> latencies_;
  std::vector<Cycle> completion_latencies_;
  bool completion_latency_ = false;
  Cycle worst_excess_ = INT64_MIN;

  int latency_limit_ = 300;
  bool latency_adds_data_ = false;
  int gate_timeout_ = 3000;
  bool service_check_ = true;
  bool moves_allowed_ = false;
  int64_t swap_boundary_ = INT64_MAX;
  std::vector<SlaEntry> swap_sla_;
  std::vector<LlidEntry> swap_llid_;
  SwapCounts swap_counts_;
  ReportCounts report_counts_;
  int era(int64_t olt_time) const;
  const LlidEntry& llid_entry(int index, bool fresh) const {
    return fresh ? swap_llid_[index] : config_.llid[index];
  }
  const SlaEntry& sla_entry(int index, bool fresh) const {
    const std::vector<SlaEntry>& table = fresh ? swap_sla_ : config_.sla;
    return table[llid_entry(index, fresh).sla_index % table.size()];
  }
  bool missing_allowed_ = false;
  bool drift_allowed_ = false;
  bool reuse_llids_ = false;
  bool late_gates_allowed_ = false;
  int early_late_ = 0;
  // A grant sized from the REPORT that raised a drift alarm may still take a frame that the model never sees
  int64_t unseen_frame_until_ = INT64_MIN;
  bool live(const Member& member) const {
    const Llid& llid = llids_[member.llid];
    return llid.state != Llid::State::FREE && llid.epoch == member.epoch;
  }
  struct Retired {
    int llid;
    uint8_t epoch;
    Cycle at;
  };
  std::deque<Retired> retired_;
  Cycle next_service_check_ = 0;
};

}  // namespace tb
