#include "token_model.h"

#include <algorithm>

namespace tb {

namespace {

constexpr int64_t POOL_LIMIT = (int64_t(1) << 24) - 1;
constexpr int64_t OPEN = INT64_MAX;

// A sized grant that a deregistration overtook may still reach the DBA's write this long after the trigger
constexpr int64_t DEREGISTER_SLACK_CYCLES = 400;

int64_t best_effort_grant(int64_t window, int64_t committed, int64_t peak, int64_t pool, int64_t cap) {
  int64_t from_committed = std::min({window, committed, peak});
  int64_t from_pool = std::max<int64_t>(0, std::min({window - from_committed, cap, pool, peak - from_committed}));
  return from_committed + from_pool;
}

}  // namespace

int64_t requested_bytes(const ReportFields& report) {
  int64_t requested = 0;
  for (int queue = 0; queue < NUM_QUEUES; queue++)
    if (report.bitmap >> queue & 1) requested += report.lengths[queue];
  return requested;
}

GrantSplit split_grant(const ReportFields& report, int64_t total) {
  GrantSplit split;
  split.total = static_cast<int>(total);
  int64_t remaining = total;
  for (int queue = 0; queue < NUM_QUEUES; queue++) {
    int64_t length = (report.bitmap >> queue & 1) ? std::min<int64_t>(report.lengths[queue], remaining) : 0;
    split.lengths[queue] = static_cast<uint16_t>(length);
    remaining -= length;
    if (length > 0) split.bitmap |= static_cast<uint8_t>(1u << queue);
  }
  return split;
}

bool TokenBounds::allows(int64_t total) const {
  if (total == 0) return zero_allowed();
  if (!nonzero_allowed() || total > grant_high) return false;
  return total >= (trimming ? threshold : std::max(grant_low, threshold));
}

std::string TokenBounds::describe() const {
  return format("window %lld, committed %lld to %lld, peak %lld to %lld, pool %lld to %lld, grant %lld to %lld, "
                "minimum %lld",
                (long long)window, (long long)committed_low, (long long)committed_high, (long long)peak_low,
                (long long)peak_high, (long long)pool_low, (long long)pool_high, (long long)grant_low,
                (long long)grant_high, (long long)threshold);
}

void TokenModel::reset() {
  for (auto& llid : llids_) llid = Llid();
  pool_.clear();
}

// Service cycles

int64_t TokenModel::boundary(int64_t index) const {
  int64_t origin = static_cast<int64_t>(config_.time_load) * CYCLES_PER_TQ;
  return origin + index * CYCLES_PER_TQ * static_cast<int64_t>(config_.cycle_period) / 256;
}

int64_t TokenModel::service_cycle(int64_t olt_cycle) const {
  if (olt_cycle == OPEN) return OPEN;
  int64_t origin = static_cast<int64_t>(config_.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(config_.cycle_period);
  int64_t index = (olt_cycle - origin) * 256 / step;
  while (index > 0 && boundary(index) > olt_cycle) index--;
  while (boundary(index + 1) <= olt_cycle) index++;
  return index;
}

// Buckets

void TokenModel::activate(int index, const SlaEntry& sla, int64_t earliest) {
  Llid& llid = llids_[index];
  llid = Llid();
  llid.active = true;
  llid.activation_open = true;
  for (Bucket* bucket : {&llid.committed, &llid.peak}) {
    bool committed = bucket == &llid.committed;
    bucket->rate = committed ? sla.cir_rate : sla.pir_rate;
    bucket->depth = committed ? sla.cir_depth : sla.pir_depth;
    int64_t full = static_cast<int64_t>(bucket->depth) << 16;
    bucket->terms.push_back({tq(earliest), tq(OPEN), full, full, 0, 0});
  }
}

void TokenModel::first_gate(int index, int64_t gate) {
  Llid& llid = llids_[index];
  if (!llid.activation_open) return;
  llid.activation_open = false;
  for (Bucket* bucket : {&llid.committed, &llid.peak})
    for (auto& term : bucket->terms) term.tq_high = std::min(term.tq_high, tq(gate));
}

void TokenModel::deactivate(int index, int64_t now) {
  llids_[index] = Llid();
  for (auto& event : pool_) {
    if (event.llid != index || event.latest != OPEN) continue;
    event.latest = now + DEREGISTER_SLACK_CYCLES;
    event.take_low = 0;
  }
}

// A new rate or depth from a table swap: all we keep is that the bucket lies between empty and full
void TokenModel::follow(Bucket& bucket, uint32_t rate, uint32_t depth, int64_t earliest, int64_t latest) {
  if (bucket.rate == rate && bucket.depth == depth) return;
  int64_t full = static_cast<int64_t>(std::max(bucket.depth, depth)) << 16;
  bucket.terms.clear();
  bucket.terms.push_back({tq(earliest), tq(latest), 0, full, bucket.spent_low, bucket.spent_high});
  bucket.rate = rate;
  bucket.depth = depth;
}

void TokenModel::level(const Bucket& bucket, int64_t earliest, int64_t latest, int64_t* low, int64_t* high) const {
  int64_t rate = bucket.rate;
  int64_t full = static_cast<int64_t>(bucket.depth) << 16;
  int64_t least = full, most = full;
  for (const Term& term : bucket.terms) {
    int64_t shortest = std::max<int64_t>(0, tq(earliest) - term.tq_high);
    int64_t longest = std::max<int64_t>(0, tq(latest) - term.tq_low);
    least = std::min(least, term.base_low + rate * shortest - (bucket.spent_high - term.spent_high));
    most = std::min(most, term.base_high + rate * longest - (bucket.spent_low - term.spent_low));
  }
  *low = std::max<int64_t>(0, least) >> 16;
  *high = std::max<int64_t>(0, most) >> 16;
}

void TokenModel::add_term(Bucket& bucket, Term added) {
  int64_t rate = bucket.rate;
  for (const Term& term : bucket.terms) {
    int64_t most = term.base_high - added.base_low + rate * std::max<int64_t>(0, added.tq_high - term.tq_low) -
                   (added.spent_low - term.spent_low);
    if (most <= 0) return;
  }
  auto dominated = [&](const Term& term) {
    int64_t least = term.base_low - added.base_high + rate * std::max<int64_t>(0, added.tq_low - term.tq_high) -
                    (added.spent_high - term.spent_high);
    return least >= 0;
  };
  bucket.terms.erase(std::remove_if(bucket.terms.begin(), bucket.terms.end(), dominated), bucket.terms.end());
  bucket.terms.push_back(added);
}

// The refill clamps before the deduction, so the new term starts before it
void TokenModel::deduct(Bucket& bucket, int64_t low, int64_t high, int64_t earliest, int64_t latest) {
  if (low == 0 && high == 0) return;
  int64_t full = static_cast<int64_t>(bucket.depth) << 16;
  add_term(bucket, {tq(earliest), tq(latest), full, full, bucket.spent_low, bucket.spent_high});
  bucket.spent_low += low << 16;
  bucket.spent_high += high << 16;
}

// A refund clamps after the addition, so the new term starts after it
void TokenModel::refund(int index, const SlaEntry& sla, int64_t bytes, int64_t earliest, int64_t latest) {
  Llid& llid = llids_[index];
  if (!llid.active) return;
  follow(llid.committed, sla.cir_rate, sla.cir_depth, earliest, latest);
  follow(llid.peak, sla.pir_rate, sla.pir_depth, earliest, latest);
  std::vector<Bucket*> buckets = {&llid.committed};
  if (sla.sla_class == MO_CLASS_BEST_EFFORT) buckets.push_back(&llid.peak);
  for (Bucket* bucket : buckets) {
    bucket->spent_low -= bytes << 16;
    bucket->spent_high -= bytes << 16;
    int64_t full = static_cast<int64_t>(bucket->depth) << 16;
    add_term(*bucket, {tq(earliest), tq(latest), full, full, bucket->spent_low, bucket->spent_high});
  }
}

// Pool

TokenModel::PoolEvent* TokenModel::find(int handle) {
  for (auto& event : pool_)
    if (event.handle == handle) return &event;
  return nullptr;
}

void TokenModel::forget_old_events(int64_t now) {
  int64_t current = service_cycle(now);
  while (!pool_.empty()) {
    const PoolEvent& event = pool_.front();
    bool settled = event.latest != OPEN && service_cycle(event.latest) + 2 < current;
    bool abandoned = service_cycle(event.earliest) + 50 < current;
    if (!settled && !abandoned) break;
    pool_.pop_front();
  }
}

int TokenModel::start_sizing(int llid, int64_t earliest, int64_t contribution_low, int64_t contribution_high,
                             int64_t draw_high, int64_t latest) {
  forget_old_events(earliest);
  int handle = next_handle_++;
  pool_.push_back({handle, llid, earliest, latest, contribution_low, contribution_high, 0, draw_high});
  return handle;
}

void TokenModel::cancel(int handle) {
  for (auto event = pool_.begin(); event != pool_.end(); ++event)
    if (event->handle == handle) {
      pool_.erase(event);
      return;
    }
}

// An operation may see any contribution that can lie before it in its service cycle, its own included, because the
// order of the contribution and the draw inside one operation is not given
void TokenModel::pool_bounds(const PoolEvent& own, int64_t latest, int64_t* low, int64_t* high) const {
  int64_t least = POOL_LIMIT, most = 0;
  for (int64_t cycle = service_cycle(own.earliest); cycle <= service_cycle(latest); cycle++) {
    int64_t give_certain = 0, give_possible = own.give_high, take_certain = 0, take_possible = 0;
    for (const PoolEvent& event : pool_) {
      if (event.handle == own.handle) continue;
      int64_t first = service_cycle(event.earliest), last = service_cycle(event.latest);
      bool maybe_in = first <= cycle && cycle <= last;
      bool surely_in = first == cycle && last == cycle;
      if (maybe_in && event.earliest < latest) {
        give_possible += event.give_high;
        take_possible += event.take_high;
      }
      if (surely_in && event.latest < own.earliest) {
        give_certain += event.give_low;
        take_certain += event.take_low;
      }
    }
    least = std::min(least, std::max<int64_t>(0, std::min(POOL_LIMIT, give_certain) - take_possible));
    most = std::max(most, std::max<int64_t>(0, std::min(POOL_LIMIT, give_possible - take_certain)));
  }
  *low = least;
  *high = most;
}

// Sizing

TokenBounds TokenModel::bounds(int index, int handle, const SlaEntry& sla, const ReportFields& report,
                               int64_t latest) {
  Llid& llid = llids_[index];
  PoolEvent* event = find(handle);
  int64_t earliest = event ? event->earliest : latest - 300;
  follow(llid.committed, sla.cir_rate, sla.cir_depth, earliest, latest);
  follow(llid.peak, sla.pir_rate, sla.pir_depth, earliest, latest);

  TokenBounds result;
  int64_t requested = requested_bytes(report);
  result.window = std::min<int64_t>(requested, sla.max_window);
  result.threshold = std::min<int64_t>(requested, config_.min_grant_bytes);
  result.trimming = trimming_;
  level(llid.committed, earliest, latest, &result.committed_low, &result.committed_high);
  level(llid.peak, earliest, latest, &result.peak_low, &result.peak_high);
  if (sla.sla_class == MO_CLASS_BEST_EFFORT) {
    if (event) {
      pool_bounds(*event, latest, &result.pool_low, &result.pool_high);
    } else {
      result.pool_low = 0;
      result.pool_high = POOL_LIMIT;
    }
    result.grant_low = best_effort_grant(result.window, result.committed_low, result.peak_low, result.pool_low,
                                         sla.excess_cap);
    result.grant_high = best_effort_grant(result.window, result.committed_high, result.peak_high, result.pool_high,
                                          sla.excess_cap);
  } else {
    result.grant_low = std::min(result.window, result.committed_low);
    result.grant_high = std::min(result.window, result.committed_high);
  }
  return result;
}

void TokenModel::commit(int index, int handle, const SlaEntry& sla, const TokenBounds& bounds, int64_t total,
                        int64_t latest) {
  Llid& llid = llids_[index];
  PoolEvent* event = find(handle);
  int64_t earliest = event ? event->earliest : latest - 300;
  checked_++;
  if (bounds.exact() || (total == 0 && !bounds.nonzero_allowed())) exact_++;
  widest_ = std::max(widest_, bounds.grant_high - bounds.grant_low);
  if (total == 0) report_only_++;

  // A trimmed grant was sized larger, and the difference comes back later as a refund
  int64_t sized_high = bounds.trimming ? std::max(total, bounds.grant_high) : total;
  int64_t take_low = 0, take_high = 0;
  if (total > 0 && sla.sla_class == MO_CLASS_BEST_EFFORT) {
    int64_t committed_low = std::min({bounds.window, bounds.committed_low, bounds.peak_low});
    int64_t committed_high = std::min({bounds.window, bounds.committed_high, bounds.peak_high, sized_high});
    committed_low = std::max(committed_low, total - std::min<int64_t>(sla.excess_cap, bounds.pool_high));
    committed_low = std::min(committed_low, committed_high);
    int64_t given_back = sized_high - total;
    deduct(llid.committed, committed_low - given_back, committed_high, earliest, latest);
    deduct(llid.peak, total, sized_high, earliest, latest);
    take_low = std::max<int64_t>(0, total - committed_high);
    take_high = sized_high - committed_low;
    if (take_high > 0) pool_draws_++;
  } else if (total > 0) {
    deduct(llid.committed, total, sized_high, earliest, latest);
  }
  if (event) {
    event->latest = latest;
    event->take_low = take_low;
    event->take_high = take_high;
  }
}

}  // namespace tb
