// Transaction-level reference of registration, plain limited-service DBA and timeline placement
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <vector>

#include "mac_us_sink.h"
#include "mpcp_codec.h"
#include "olt_config.h"
#include "pcs_ds_sink.h"
#include "pcs_us_source.h"
#include "mo_regs.h"
#include "tb_common.h"
#include "token_model.h"

namespace tb {

struct ModelCounts {
  uint64_t global[MO_NUM_GLOBAL_COUNTERS] = {};
  uint64_t llid[NUM_LLIDS][8] = {};
  // Amounts the design may or may not have counted, where the specification leaves the order free
  uint64_t llid_optional[NUM_LLIDS][8] = {};
};

enum class DeregCause { ONU_REQUEST, SOFTWARE, WATCHDOG, DRIFT, ACK_TIMEOUT, ACK_NACK };

struct Deregistration {
  int llid;
  uint8_t old_epoch;
  DeregCause cause;
  Cycle cycle;
  int outstanding;
};

class SchedulerModel {
 public:
  explicit SchedulerModel(const OltConfig& config) : config_(config), tokens_(config) {}

  // Hooks into the rest of the testbench
  std::function<int64_t(uint64_t mac)> rtt_of_mac;
  std::function<Cycle(Cycle from, Cycle to)> data_blocking;
  std::function<void(Cycle strobe)> expect_strobe;
  // One data frame held ds_out from before the first cycle given to the second or later
  std::function<bool(Cycle from, Cycle to)> data_spanning;

  void set_time_offset(int64_t offset) { offset_ = offset; }
  void reset();

  void on_downstream(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_upstream_frame(const UpstreamFrame& frame, Cycle now);
  void on_receiver_burst(const ReceiverBurst& burst);
  void on_burst_start(const UpstreamBurst& burst, Cycle now);
  void tick(Cycle now);
  void finish(Cycle now);

  // Test settings
  void set_latency_limit(int cycles, bool add_data_in_flight) {
    latency_limit_ = cycles;
    latency_adds_data_ = add_data_in_flight;
  }
  void set_gate_timeout(int cycles) { gate_timeout_ = cycles; }
  // Cycles after a timeout by which the watchdog and ACK timeout walk must have deregistered the LLID
  void set_timer_walk(Cycle cycles) { timer_walk_ = cycles; }
  // Also hold grants served from a pending request to the latency limit, counted from the burst start
  void set_completion_latency(bool enable) { completion_latency_ = enable; }
  void set_service_check(bool enable) { service_check_ = enable; }
  void set_expected_moves(int moves) { expected_moves_ = moves; }
  // Late GATEs may be dropped after their move, so a grant whose GATE never comes, or is overtaken by a poll or by a
  // GATE of another size, was dropped and has completed. Only for service levels whose buckets never limit a grant.
  void allow_drops(bool allow) { drops_allowed_ = allow; }
  int dropped_grants() const { return dropped_grants_seen_; }
  // REPORTs that reach the DBA while the scheduler is stopped are discarded, and a restart makes every LLID due. A
  // grant sized in the last cycles before the stop may have been discarded with its request, and if its GATE never
  // comes the LLID is taken as idle.
  void set_stopped(bool stopped);
  // Service-level and LLID tables that a swap makes active at a boundary, in OLT cycles
  void swap_tables_at(int64_t boundary, const std::vector<SlaEntry>& sla, const std::vector<LlidEntry>& llid);
  // An event a test observed that the model cannot see by itself
  void count(int global_counter) { counts_.global[global_counter]++; }
  // Software deregistration, with the cycle the DEREG_COMMAND write completed
  void deregister_software(int llid, Cycle now) { deregister(llid, now, DeregCause::SOFTWARE); }
  // An ONU that is expected to leave its grants unused
  void allow_missing(int llid, bool allow) { llids_[llid].missing_allowed = allow; }
  std::function<void(const Deregistration&)> on_deregistration;
  std::function<void(int64_t arrival, int64_t length, int llid)> on_slot;

  // Calendar hooks
  // A unicast GATE the calendar takes as a fixed grant, with the scheduled arrival of its reservation
  std::function<bool(int llid, const DownstreamMpcp& message, Cycle sof, int64_t arrival, int64_t* scheduled)>
      fixed_gate;
  // Every dynamic GATE the token bounds allow. A grant below them must be a trim, and the hook returns true for a
  // trim whose sized amount the bounds give exactly.
  std::function<bool(int llid, const TokenBounds& bounds, const DownstreamMpcp& message, int64_t arrival)>
      dynamic_gate;
  std::function<void(int llid, int64_t scheduled, int64_t arrival)> fixed_arrival;
  // End of the last reservation that holds the receiver within [from, to), or -1
  std::function<int64_t(int64_t from, int64_t to)> reserved_end;
  std::function<void(Cycle now)> on_tick;

  struct ReportCounts {
    int accepted = 0;
    int discarded = 0;  // reached the DBA while the scheduler was stopped
    int granted = 0;
    int idle = 0;
    int pended = 0;
    int replaced = 0;
    int served = 0;
    int dropped = 0;  // pending when the LLID was deregistered
  };
  // Grants sized around a swap, by the bank the design used
  struct SwapCounts {
    int before = 0;
    int after = 0;
    int either_old = 0;
    int either_new = 0;
  };

  const ModelCounts& counts() const { return counts_; }
  TokenModel& tokens() { return tokens_; }
  const TokenModel& tokens() const { return tokens_; }
  const ReportCounts& report_counts() const { return report_counts_; }
  const SwapCounts& swap_counts() const { return swap_counts_; }
  int pending_requests() const;
  const std::vector<Cycle>& latencies() const { return latencies_; }
  const std::vector<Cycle>& completion_latencies() const { return completion_latencies_; }
  Cycle worst_latency_excess() const { return worst_excess_; }
  int active_llids() const;
  int grants_from_reports() const { return grants_from_reports_; }
  int grants_from_pending() const { return grants_from_pending_; }
  int polls() const { return polls_; }
  int discovery_windows() const { return static_cast<int>(windows_.size()) + windows_closed_; }
  // Every discovery window since reset, in OLT cycles: its GATE's first beat, and its open and close at the receiver
  struct WindowRecord {
    int64_t gate;
    int64_t open;
    int64_t close;
  };
  const std::vector<WindowRecord>& window_history() const { return window_history_; }
  bool windows_open() const { return !windows_.empty(); }
  int max_grants_held() const { return max_grants_held_; }
  int early_late() const { return early_late_; }
  int stale_gates() const { return stale_gates_; }
  int stop_discards() const { return stop_discards_; }
  int outstanding(int llid) const { return static_cast<int>(llids_[llid].outstanding.size()); }
  int64_t next_arrival(int llid) const {
    return llids_[llid].outstanding.empty() ? -1 : llids_[llid].outstanding.front().arrival;
  }
  bool in_service(int llid) const { return llids_[llid].in_service || llids_[llid].expected.has_value(); }
  bool has_pending(int llid) const { return llids_[llid].has_pending; }
  int64_t rtt(int llid) const { return llids_[llid].rtt; }
  uint8_t epoch(int llid) const { return llids_[llid].epoch; }
  bool registered(int llid) const { return llids_[llid].state != Llid::State::FREE; }
  bool active(int llid) const { return llids_[llid].state == Llid::State::ACTIVE; }
  // A burst at this receiver time would fall in no expected window
  bool outside_windows(int64_t arrival, int64_t length) const;
  // A burst start at this receiver time is in no entry's early or late window and in no discovery window, so the
  // monitor classifies it as rogue
  bool outside_start_windows(int64_t arrival) const;
  // No LLID but the one given, among those with at least the RTT given, can have a grant sized before the cycle given
  bool quiet_except(int llid, Cycle now, Cycle until, int64_t min_rtt) const;
  // End of the last burst we know to be placed, guard included, in OLT cycles
  int64_t tail() const;
  bool quiet(Cycle now) const;

 private:
  enum class Kind { DYNAMIC, POLL, REG_ACK, DISCOVERY, FIXED };
  enum class Result { ON_TIME, EARLY_LATE, MISSING };

  struct Expected {
    uint8_t bitmap = 0;
    uint8_t force_report = 0;
    uint16_t lengths[NUM_QUEUES] = {};
    int total = 0;
    int length_tq = 0;
    Cycle issued = 0;
    bool from_report = false;
    Cycle report_end = 0;
    ReportFields report;
    Cycle previous_grant = 0;
    bool swapped = false;    // sized from the tables of the swap
    bool ambiguous = false;  // sized so close to the swap that either bank is right
    SlaEntry sla;
    int pool_handle = -1;
    bool maybe_discarded = false;  // sized just before a stop, so the DBA may have discarded it
  };
  struct TableSwap {
    int64_t boundary;
    std::vector<SlaEntry> sla;
    std::vector<LlidEntry> llid;
  };
  struct Outstanding {
    Kind kind;
    int64_t arrival;  // OLT time in cycles
    Cycle gate_cycle;
    uint8_t epoch;
    int64_t start;  // ONU start time in cycles
    int64_t rtt;
    int64_t scheduled = 0;  // calendar time of a fixed grant
  };
  struct Llid {
    enum class State { FREE, REGISTERING, ACTIVE } state = State::FREE;
    uint8_t epoch = 0;
    uint64_t mac = 0;
    int64_t rtt = 0;
    bool ack_grant_seen = false;
    bool in_service = false;
    bool has_pending = false;
    ReportFields pending;
    std::optional<Expected> expected;
    std::optional<Expected> alternative;
    bool restart_either = false;  // a pending request held over a stop, which the design may serve or drop
    bool poll_due = false;
    Cycle last_grant = 0;
    Cycle last_gate = 0;
    Cycle completed = -1;  // the last completion that took a grant out of service
    std::deque<Outstanding> outstanding;
    int64_t reference_rtt = 0;
    bool alarmed = false;
    bool missing_allowed = false;
    int64_t last_seen = 0;    // OLT cycles of the last accepted MPCPDU
    int64_t register_sent = -1;  // OLT cycles, while REGISTERING
    uint8_t old_epoch = 0;
    Cycle deregistered_at = -1;
    // Out of the pool until the open discovery window closes, or perhaps so when the window was placed around
    // the deregistration
    bool held = false;
    bool maybe_held = false;
  };
  struct Slot {
    int64_t arrival;
    int64_t length_cycles;
    Kind kind;
    int llid;
    Cycle gate_cycle;
    int64_t rtt;
    int64_t lead = 0;  // cycles, as configured when the GATE left
  };
  // Receiver time after a deregistration in which a grant the design placed and then dropped as stale can have
  // pushed the tail, with the largest gap it can leave
  struct DroppedGrant {
    int64_t from;
    int64_t until;
    int64_t gap;
  };
  struct Window {
    int64_t open;
    int64_t close;
    bool collision = false;
    bool any_burst = false;
  };
  struct ExpectedRegister {
    uint64_t mac;
    int llid;
    uint8_t epoch;
    uint8_t flag;
    uint8_t pending;
    Cycle due;
    int other_llid = -1;  // the LLID the design takes instead if it held the expected one out of the pool
  };

  int64_t olt(Cycle cycle) const { return cycle + offset_; }
  // The walk compares with the timeout register as it reads now, which software may change during the wait
  int64_t ack_deadline(const Llid& llid) const {
    return llid.register_sent + CYCLES_PER_TQ * static_cast<int64_t>(config_.ack_timeout_tq);
  }
  void on_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_discovery_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_register(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now);
  void on_report(int llid, const UpstreamFrame& frame, Cycle now);
  void on_request(const UpstreamFrame& frame, Cycle now);
  void on_ack(int llid, const UpstreamFrame& frame, Cycle now);
  bool swapped_at(Cycle now) const { return swap_ && olt(now) >= swap_->boundary; }
  const LlidEntry& llid_entry(int index, bool swapped) const;
  const SlaEntry& sla_entry(int index, bool swapped) const;
  std::optional<Expected> size(int llid, const ReportFields& report, bool swapped) const;
  bool issue(int llid, const ReportFields& report, Cycle now, bool from_report, Cycle report_end, Cycle earliest);
  bool report_only_fits(int llid, const Expected& expected, const DownstreamMpcp& message, Cycle sof);
  void deregister(int llid, Cycle now, DeregCause cause);
  int64_t measured_rtt(const UpstreamFrame& frame) const;
  bool ranging(int llid, const UpstreamFrame& frame, Cycle now);
  void complete(int llid, Cycle now, Result result);
  void judge_move(int llid, Cycle sized_from, Cycle sized_until, int64_t arrival, Cycle gate_cycle);
  bool fits_expected(const Expected& expected, const DownstreamMpcp& message) const;
  void retire_dropped(int llid, Cycle now);
  void expire(int llid, Cycle now, int64_t before);
  void add_slot(const Slot& slot);
  void add_outstanding(Llid& llid, const Outstanding& entry);
  void close_windows(int64_t before);
  void check_placement();

  const OltConfig& config_;
  int64_t offset_ = 0;
  Llid llids_[NUM_LLIDS];
  std::deque<ExpectedRegister> registers_;
  std::deque<Window> windows_;
  int windows_closed_ = 0;
  std::vector<WindowRecord> window_history_;
  int exponent_ = 0;
  std::map<int64_t, Slot> slots_;
  // The burst ending last among those already checked, which the next check packs the first kept slot behind
  std::optional<Slot> checked_last_;
  std::vector<DroppedGrant> dropped_grants_;
  ModelCounts counts_;
  ReportCounts report_counts_;
  SwapCounts swap_counts_;
  std::optional<TableSwap> swap_;
  TokenModel tokens_;
  Cycle restarted_at_ = 0;
  Cycle last_cycle_ = 0;

  int latency_limit_ = 300;
  bool latency_adds_data_ = false;
  int gate_timeout_ = 3000;
  // The walk finds an expiry up to 1,024 cycles late on an idle unit, and its REGISTER queues last. A software
  // deregistration does not wait for the walk: the model applies it when the DEREG_COMMAND write completes.
  Cycle timer_walk_ = 1024 + 40;
  bool service_check_ = true;
  int expected_moves_ = 0;
  int moves_ = 0;
  bool drops_allowed_ = false;
  int dropped_grants_seen_ = 0;
  std::vector<Cycle> latencies_;
  std::vector<Cycle> completion_latencies_;
  bool completion_latency_ = false;
  Cycle worst_excess_ = 0;
  int grants_from_reports_ = 0;
  int grants_from_pending_ = 0;
  int polls_ = 0;
  int max_grants_held_ = 0;
  int early_late_ = 0;
  bool stopped_ = false;
  int stale_gates_ = 0;
  int stop_discards_ = 0;
  Cycle next_service_check_ = 0;
};

}  // namespace tb
