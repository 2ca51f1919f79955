// Token buckets, minimum grant and excess pool of the DBA, as bounds over uncertain operation times
#pragma once

#include <deque>
#include <string>
#include <vector>

#include "mpcp_codec.h"
#include "olt_config.h"
#include "tb_common.h"

namespace tb {

// Window part of a grant split over the reported queues in strict priority
struct GrantSplit {
  int total = 0;
  uint8_t bitmap = 0;
  uint16_t lengths[NUM_QUEUES] = {};
};
int64_t requested_bytes(const ReportFields& report);
GrantSplit split_grant(const ReportFields& report, int64_t total);

// What one sizing operation may give, from the buckets and the pool at the earliest and latest time it can have run
struct TokenBounds {
  int64_t committed_low = 0, committed_high = 0;  // whole bytes after refill
  int64_t peak_low = 0, peak_high = 0;
  int64_t pool_low = 0, pool_high = 0;
  int64_t window = 0;     // min(Q, max_window)
  int64_t threshold = 0;  // min(Q, min_grant_bytes)
  int64_t grant_low = 0, grant_high = 0;  // before the minimum-grant rule
  bool trimming = false;

  bool zero_allowed() const { return grant_low < threshold; }
  bool nonzero_allowed() const { return grant_high >= threshold; }
  bool exact() const { return grant_low == grant_high; }
  bool allows(int64_t total) const;
  std::string describe() const;
};

class TokenModel {
 public:
  explicit TokenModel(const OltConfig& config) : config_(config) {}

  void reset();

  // Activation fills both buckets. The operation runs between earliest and the LLID's first GATE.
  void activate(int llid, const SlaEntry& sla, int64_t earliest);
  void first_gate(int llid, int64_t gate);
  void deactivate(int llid, int64_t now);

  // A sizing operation seen at its trigger. Its contribution to the pool is W - Q, or a range of it when the bank
  // or the rule is in doubt. Returns a handle for the pool.
  int start_sizing(int llid, int64_t earliest, int64_t contribution_low, int64_t contribution_high,
                   int64_t draw_high, int64_t latest = INT64_MAX);
  void cancel(int handle);

  // Grant bounds of a sizing that ran between its start and latest (the GATE's acceptance)
  TokenBounds bounds(int llid, int handle, const SlaEntry& sla, const ReportFields& report, int64_t latest);
  // The grant the design issued: deduct it and record what it drew from the pool
  void commit(int llid, int handle, const SlaEntry& sla, const TokenBounds& bounds, int64_t total, int64_t latest);
  // Trimmed bytes given back by the timeline, at an operation between earliest and latest
  void refund(int llid, const SlaEntry& sla, int64_t bytes, int64_t earliest, int64_t latest);

  // A grant may arrive trimmed to the room before a fixed block
  void set_trimming(bool enable) { trimming_ = enable; }

  // Figures
  int checked() const { return checked_; }
  int exact_checks() const { return exact_; }
  int report_only() const { return report_only_; }
  int pool_draws() const { return pool_draws_; }
  int64_t widest() const { return widest_; }

 private:
  // One bucket is the minimum over the operations at which it may last have been clamped at its depth: each term is
  // base + R x (elapsed since the term) - (deductions since the term)
  struct Term {
    int64_t tq_low, tq_high;
    int64_t base_low, base_high;
    int64_t spent_low, spent_high;  // deductions before the term
  };
  struct Bucket {
    uint32_t rate = 0;
    uint32_t depth = 0;
    std::vector<Term> terms;
    int64_t spent_low = 0, spent_high = 0;
  };
  struct Llid {
    bool active = false;
    bool activation_open = false;
    Bucket committed, peak;
  };
  struct PoolEvent {
    int handle;
    int llid;
    int64_t earliest, latest;
    int64_t give_low, give_high;
    int64_t take_low, take_high;
  };

  int64_t tq(int64_t olt_cycle) const { return olt_cycle / CYCLES_PER_TQ; }
  int64_t service_cycle(int64_t olt_cycle) const;
  int64_t boundary(int64_t index) const;
  void follow(Bucket& bucket, uint32_t rate, uint32_t depth, int64_t earliest, int64_t latest);
  void level(const Bucket& bucket, int64_t earliest, int64_t latest, int64_t* low, int64_t* high) const;
  void deduct(Bucket& bucket, int64_t low, int64_t high, int64_t earliest, int64_t latest);
  void add_term(Bucket& bucket, Term term);
  void pool_bounds(const PoolEvent& own, int64_t latest, int64_t* low, int64_t* high) const;
  PoolEvent* find(int handle);
  void forget_old_events(int64_t now);

  const OltConfig& config_;
  Llid llids_[NUM_LLIDS];
  std::deque<PoolEvent> pool_;
  int next_handle_ = 0;
  bool trimming_ = false;

  int checked_ = 0;
  int exact_ = 0;
  int report_only_ = 0;
  int pool_draws_ = 0;
  int64_t widest_ = 0;
};

}  // namespace tb
