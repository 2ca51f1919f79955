#include "sched_model.h"

#include <algorithm>

namespace tb {

namespace {

// Our copy of the last grant time is taken at the GATE, which a data frame can hold back
constexpr Cycle POLL_SLACK = MAX_FRAME_CYCLES + 600;

// A GATE already selected when its LLID is deregistered may still leave, a little after the trigger we see
constexpr Cycle STALE_GATE_SLACK = 40;

// Longest time from a REPORT's last beat or a burst start to the placement of its grant, with the completion path
constexpr Cycle SIZING_PATH_CYCLES = 200;

// A REPORT or burst start this close before a swap boundary may reach the table look-up on either side of it
constexpr Cycle SWAP_SLACK = 200;

// A grant sized this close before the stop may be discarded by the DBA instead
constexpr Cycle STOP_SLACK = 200;

// A discovery window is placed before its GATE leaves, which can wait behind a data frame stretched by ready gaps
// and the GATEs queued ahead of it. A deregistration this close before the GATE may fall inside the window.
constexpr Cycle WINDOW_PLACE_SLACK = 2 * MAX_FRAME_CYCLES + 2000;

const char* kind_name(int kind) {
  static const char* names[] = {"dynamic GATE", "poll GATE", "REGISTER_ACK GATE", "discovery window", "fixed GATE"};
  return names[kind];
}

}  // namespace

void SchedulerModel::reset() {
  check_placement();
  for (auto& llid : llids_) llid = Llid();
  registers_.clear();
  windows_.clear();
  window_history_.clear();
  exponent_ = 0;
  slots_.clear();
  checked_last_.reset();
  dropped_grants_.clear();
  counts_ = ModelCounts();
  report_counts_ = ReportCounts();
  swap_counts_ = SwapCounts();
  swap_.reset();
  tokens_.reset();
  offset_ = 0;
  moves_ = 0;
}

void SchedulerModel::set_stopped(bool stopped) {
  if (stopped_ && !stopped) {
    restarted_at_ = last_cycle_;
    for (auto& llid : llids_) {
      if (llid.state != Llid::State::ACTIVE) continue;
      llid.poll_due = true;
      llid.restart_either = llid.has_pending && !llid.in_service && !llid.expected;
    }
  }
  if (!stopped_ && stopped) {
    for (auto& llid : llids_) {
      if (llid.expected && last_cycle_ - llid.expected->issued < STOP_SLACK) llid.expected->maybe_discarded = true;
      if (llid.alternative && last_cycle_ - llid.alternative->issued < STOP_SLACK)
        llid.alternative->maybe_discarded = true;
    }
  }
  stopped_ = stopped;
}

void SchedulerModel::swap_tables_at(int64_t boundary, const std::vector<SlaEntry>& sla,
                                    const std::vector<LlidEntry>& llid) {
  swap_ = TableSwap{boundary, sla, llid};
  swap_counts_ = SwapCounts();
}

const LlidEntry& SchedulerModel::llid_entry(int index, bool swapped) const {
  if (swapped && swap_ && index < static_cast<int>(swap_->llid.size())) return swap_->llid[index];
  return config_.llid[index];
}

const SlaEntry& SchedulerModel::sla_entry(int index, bool swapped) const {
  const auto& table = swapped && swap_ ? swap_->sla : config_.sla;
  return table[llid_entry(index, swapped).sla_index % table.size()];
}

int SchedulerModel::pending_requests() const {
  int count = 0;
  for (const auto& llid : llids_)
    if (llid.has_pending) count++;
  return count;
}

int SchedulerModel::active_llids() const {
  int count = 0;
  for (const auto& llid : llids_)
    if (llid.state == Llid::State::ACTIVE) count++;
  return count;
}

bool SchedulerModel::quiet(Cycle now) const {
  for (const auto& llid : llids_)
    if (llid.expected || !llid.outstanding.empty() || llid.has_pending) return false;
  (void)now;
  return registers_.empty();
}

// Downstream control frames

void SchedulerModel::on_downstream(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  if (message.source != config_.olt_mac)
    fail(format("control frame at cycle %lld has source MAC %012llx", (long long)frame.sof_cycle,
                (unsigned long long)message.source));
  if (message.opcode == OPCODE_GATE && message.discovery()) {
    on_discovery_gate(frame, message, now);
  } else if (message.opcode == OPCODE_GATE) {
    on_gate(frame, message, now);
  } else if (message.opcode == OPCODE_REGISTER) {
    on_register(frame, message, now);
  } else {
    fail(format("control frame with opcode 0x%04x at ds_out, cycle %lld", message.opcode, (long long)frame.sof_cycle));
  }
}

void SchedulerModel::on_discovery_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  int64_t timestamp = unwrap_tq(message.timestamp, olt(now) / CYCLES_PER_TQ);
  int64_t start = unwrap_tq(message.start, timestamp);
  close_windows(start * CYCLES_PER_TQ);
  for (auto& llid : llids_)
    if (llid.state == Llid::State::FREE && !llid.held && llid.deregistered_at >= 0 &&
        frame.sof_cycle - llid.deregistered_at <= WINDOW_PLACE_SLACK)
      llid.maybe_held = true;

  if (frame.llid != LLID_BROADCAST || message.destination != MAC_CONTROL_DA)
    fail(format("discovery GATE at cycle %lld with LLID %04x and DA %012llx", (long long)frame.sof_cycle, frame.llid,
                (unsigned long long)message.destination));
  if (message.count != 1 || message.bitmap != 0)
    fail(format("discovery GATE at cycle %lld has grant count %d and bitmap %02x", (long long)frame.sof_cycle,
                message.count, message.bitmap));
  if (start - timestamp < config_.proc_margin_tq)
    fail(format("discovery GATE at cycle %lld leaves %lld TQ before its start, less than the processing margin",
                (long long)frame.sof_cycle, (long long)(start - timestamp)));
  if (message.random_range != config_.random_range_tq(exponent_) ||
      message.length_tq != config_.window_tq(exponent_))
    fail(format("discovery GATE at cycle %lld: random range %d and window %d TQ, expected %d and %d (exponent %d)",
                (long long)frame.sof_cycle, message.random_range, message.length_tq,
                config_.random_range_tq(exponent_), config_.window_tq(exponent_), exponent_));
  if (message.sync_time != config_.sync_tq)
    fail(format("discovery GATE sync time %d, configured %d", message.sync_time, config_.sync_tq));

  Window window;
  window.open = start * CYCLES_PER_TQ;
  window.close = window.open + CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq);
  windows_.push_back(window);
  window_history_.push_back({olt(frame.sof_cycle), window.open, window.close});
  add_slot({window.open, window.close - window.open, Kind::DISCOVERY, -1, frame.sof_cycle, 0});
  if (expect_strobe) expect_strobe(window.open - offset_ + PCS_RX_LATENCY_CYCLES - config_.brx_lead_cycles);
}

void SchedulerModel::on_register(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  (void)now;
  if (frame.llid != LLID_BROADCAST)
    fail(format("REGISTER at cycle %lld with sideband LLID %04x", (long long)frame.sof_cycle, frame.llid));
  // Deregistration by a timer is seen first as its REGISTER
  if (message.register_flag == REG_FLAG_DEREGISTER && message.llid < NUM_LLIDS) {
    bool explained = false;
    for (const auto& item : registers_) explained = explained || (item.llid == message.llid && item.flag == REG_FLAG_DEREGISTER);
    Llid& llid = llids_[message.llid];
    int64_t olt_now = olt(now);
    if (!explained && llid.state == Llid::State::ACTIVE &&
        olt_now >= llid.last_seen + CYCLES_PER_TQ * static_cast<int64_t>(config_.watchdog_timeout_tq) - 20)
      deregister(message.llid, now, DeregCause::WATCHDOG);
    else if (!explained && llid.state == Llid::State::REGISTERING && llid.register_sent >= 0 &&
             olt_now >= ack_deadline(llid) - 20)
      deregister(message.llid, now, DeregCause::ACK_TIMEOUT);
  }
  if (registers_.empty()) {
    fail(format("REGISTER for LLID %d at cycle %lld that no request explains", message.llid,
                (long long)frame.sof_cycle));
    return;
  }
  // Owed deregistering REGISTERs are one bit per LLID, so they can leave in another order than the deregistrations
  auto match = registers_.begin();
  bool deregistering = message.register_flag == REG_FLAG_DEREGISTER;
  for (auto item = registers_.begin(); item != registers_.end(); ++item)
    if ((item->flag == REG_FLAG_DEREGISTER) == deregistering && (!deregistering || item->llid == message.llid)) {
      match = item;
      break;
    }
  ExpectedRegister expected = *match;
  registers_.erase(match);
  if (expected.flag == REG_FLAG_ACCEPT && message.llid != expected.llid && message.llid == expected.other_llid &&
      llids_[expected.other_llid].state == Llid::State::FREE) {
    // The design held the first choice out of the pool, because it was freed after the window was placed
    Llid& first = llids_[expected.llid];
    Llid& taken = llids_[expected.other_llid];
    taken.state = Llid::State::REGISTERING;
    taken.epoch++;
    taken.mac = first.mac;
    taken.rtt = first.rtt;
    taken.reference_rtt = first.reference_rtt;
    taken.alarmed = false;
    taken.register_sent = -1;
    taken.ack_grant_seen = false;
    taken.held = true;
    first.state = Llid::State::FREE;
    first.epoch--;
    first.held = true;
    first.maybe_held = false;
    expected.llid = expected.other_llid;
    expected.epoch = taken.epoch;
  }
  if (message.destination != expected.mac || message.llid != expected.llid || message.register_flag != expected.flag ||
      message.epoch != expected.epoch ||
      (expected.flag == REG_FLAG_ACCEPT && message.pending_grants != expected.pending))
    fail(format("REGISTER at cycle %lld: DA %012llx LLID %d flag %d epoch %d pending %d, expected %012llx %d %d %d %d",
                (long long)frame.sof_cycle, (unsigned long long)message.destination, message.llid,
                message.register_flag, message.epoch, message.pending_grants, (unsigned long long)expected.mac,
                expected.llid, expected.flag, expected.epoch, expected.pending));
  if (expected.flag == REG_FLAG_ACCEPT && message.sync_time != config_.sync_tq)
    fail(format("REGISTER sync time %d, configured %d", message.sync_time, config_.sync_tq));
  if (expected.flag == REG_FLAG_ACCEPT && expected.llid < NUM_LLIDS)
    llids_[expected.llid].register_sent = olt(frame.eof_cycle);
}

void SchedulerModel::on_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  int index = frame.llid;
  if (index >= NUM_LLIDS || message.destination != MAC_CONTROL_DA) {
    fail(format("GATE at cycle %lld with sideband LLID %04x and DA %012llx", (long long)frame.sof_cycle, frame.llid,
                (unsigned long long)message.destination));
    return;
  }
  Llid& llid = llids_[index];

  // The monitor finds a burst missing when its late window closes, and the completion may serve the pending request
  // well before our own sweep for missing bursts
  expire(index, now, olt(frame.sof_cycle) - PCS_RX_LATENCY_CYCLES);
  if (message.epoch != llid.epoch && message.epoch == llid.old_epoch && llid.deregistered_at >= 0 &&
      frame.sof_cycle <= llid.deregistered_at + STALE_GATE_SLACK) {
    // Selected before the deregistration was visible; a burst in it is stale
    int64_t timestamp = unwrap_tq(message.timestamp, olt(now) / CYCLES_PER_TQ);
    int64_t start = unwrap_tq(message.start, timestamp);
    int64_t arrival = start * CYCLES_PER_TQ + llid.rtt;
    int64_t scheduled = 0;
    Kind kind = fixed_gate && fixed_gate(index, message, frame.sof_cycle, arrival, &scheduled) ? Kind::FIXED
                                                                                               : Kind::DYNAMIC;
    stale_gates_++;
    counts_.llid[index][MO_STAT_TX_GATES]++;
    add_slot({arrival, CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq), kind, index, frame.sof_cycle,
              llid.rtt});
    add_outstanding(llid, {kind, arrival, frame.sof_cycle, message.epoch, start * CYCLES_PER_TQ, llid.rtt, scheduled});
    if (expect_strobe) expect_strobe(arrival - offset_ + PCS_RX_LATENCY_CYCLES - config_.brx_lead_cycles);
    return;
  }
  if (llid.state == Llid::State::FREE || message.epoch != llid.epoch) {
    fail(format("GATE at cycle %lld for LLID %d epoch %d, which is %s with epoch %d", (long long)frame.sof_cycle, index,
                message.epoch, llid.state == Llid::State::FREE ? "free" : "registered", llid.epoch));
    return;
  }

  int64_t timestamp = unwrap_tq(message.timestamp, olt(now) / CYCLES_PER_TQ);
  int64_t start = unwrap_tq(message.start, timestamp);
  if (start - timestamp < config_.proc_margin_tq)
    fail(format("GATE for LLID %d at cycle %lld leaves %lld TQ before its start, less than the processing margin",
                index, (long long)frame.sof_cycle, (long long)(start - timestamp)));
  if (message.flags != 0 || message.count != popcount8(message.bitmap))
    fail(format("GATE for LLID %d at cycle %lld: flags %02x, count %d for bitmap %02x", index,
                (long long)frame.sof_cycle, message.flags, message.count, message.bitmap));

  // Fixed grants come from the calendar, not from the DBA
  if (llid.state == Llid::State::ACTIVE && fixed_gate) {
    int64_t arrival = start * CYCLES_PER_TQ + llid.rtt;
    int64_t scheduled = 0;
    if (fixed_gate(index, message, frame.sof_cycle, arrival, &scheduled)) {
      counts_.llid[index][MO_STAT_TX_GATES]++;
      add_slot({arrival, CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq), Kind::FIXED, index,
                frame.sof_cycle, llid.rtt});
      add_outstanding(llid, {Kind::FIXED, arrival, frame.sof_cycle, message.epoch, start * CYCLES_PER_TQ, llid.rtt,
                             scheduled});
      llid.last_gate = now;
      if (expect_strobe) expect_strobe(arrival - offset_ + PCS_RX_LATENCY_CYCLES - config_.brx_lead_cycles);
      return;
    }
  }

  Kind kind;
  std::optional<int64_t> earliest;
  bool poll_shape = message.bitmap == 0 && message.force_report == 0xFF && message.length_tq == config_.burst_tq(0);
  std::optional<ReportFields> raced;
  Cycle raced_until = 0;
  bool newer_pending = false;
  if (llid.state == Llid::State::ACTIVE && llid.restart_either && !llid.expected && llid.has_pending) {
    // The request held over the stop is either served now or dropped in favour of the restart poll
    llid.restart_either = false;
    llid.has_pending = false;
    if (poll_shape) {
      report_counts_.dropped++;
    } else {
      report_counts_.served++;
      issue(index, llid.pending, now, false, 0, restarted_at_);
    }
  }
  // A poll GATE waits downstream like any other, so the race is judged on the time the downstream let through
  Cycle race = 300;
  if (llid.expected && latency_adds_data_ && data_blocking) race += data_blocking(llid.expected->issued, now);
  // With drops a poll after a grant is either such a race or follows the grant's drop. We take it as the race,
  // because the request held as pending is then either served next or replaced by the one the design sized.
  if (drops_allowed_) race = INT64_MAX;
  if (llid.state == Llid::State::ACTIVE && llid.expected && llid.expected->bitmap != 0 && poll_shape &&
      now - llid.expected->issued < race && !report_only_fits(index, *llid.expected, message, frame.sof_cycle)) {
    // A sweep visit that reached the DBA just ahead of the REPORT: the poll goes out and the REPORT waits as the
    // pending request, which the order-free meeting allows
    const Expected& expected = *llid.expected;
    raced = expected.report;
    tokens_.cancel(expected.pool_handle);
    raced_until = expected.issued;
    counts_.llid[index][MO_STAT_GRANT_BYTES] -= std::min(expected.total, 0xFFFF);
    if (expected.from_report) grants_from_reports_--;
    else grants_from_pending_--;
    // The request goes back to waiting as the pending one
    if (expected.from_report) {
      report_counts_.granted--;
      report_counts_.pended++;
    } else {
      report_counts_.served--;
    }
    // REPORTs that came after it and waited as pending are newer, and the newest of them stays
    newer_pending = llid.has_pending;
    if (newer_pending) report_counts_.replaced++;
    llid.has_pending = false;
    llid.last_grant = expected.previous_grant;
    llid.in_service = false;
    llid.expected.reset();
    llid.alternative.reset();
  }
  if (drops_allowed_ && llid.state == Llid::State::ACTIVE && llid.expected && !fits_expected(*llid.expected, message)) {
    retire_dropped(index, now);
    if (llid.expected && !fits_expected(*llid.expected, message)) retire_dropped(index, now);
  }
  if (llid.state == Llid::State::REGISTERING) {
    kind = Kind::REG_ACK;
    if (llid.ack_grant_seen)
      fail(format("second GATE for LLID %d before its REGISTER_ACK (cycle %lld)", index, (long long)frame.sof_cycle));
    llid.ack_grant_seen = true;
    bool empty = message.bitmap == 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) empty = empty && message.lengths[queue] == 0;
    if (!empty || message.length_tq != config_.burst_tq(0))
      fail(format("REGISTER_ACK GATE for LLID %d: bitmap %02x, length %d TQ, expected an empty grant of %d TQ", index,
                  message.bitmap, message.length_tq, config_.burst_tq(0)));
  } else if (llid.expected) {
    kind = Kind::DYNAMIC;
    tokens_.first_gate(index, olt(frame.sof_cycle));
    // The total is checked against the buckets and the pool as they may have stood between the trigger and this GATE
    int64_t total = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
    auto matches = [&](const Expected& candidate, TokenBounds* bounds) {
      *bounds = tokens_.bounds(index, candidate.pool_handle, candidate.sla, candidate.report, olt(frame.sof_cycle));
      if (!bounds->allows(total)) return false;
      GrantSplit split = split_grant(candidate.report, total);
      bool same = message.bitmap == split.bitmap && message.force_report == candidate.force_report &&
                  message.length_tq == config_.burst_tq(static_cast<int>(total));
      for (int queue = 0; queue < NUM_QUEUES; queue++) same = same && message.lengths[queue] == split.lengths[queue];
      return same;
    };
    TokenBounds bounds, other_bounds;
    bool same = matches(*llid.expected, &bounds);
    bool beyond = total > bounds.grant_high;
    if (!same && llid.alternative) {
      // Sized on the other side of the swap, which the look-up timing allows
      if (matches(*llid.alternative, &other_bounds)) {
        counts_.llid[index][MO_STAT_GRANT_BYTES] +=
            std::min(llid.alternative->total, 0xFFFF) - std::min(llid.expected->total, 0xFFFF);
        llid.expected = llid.alternative;
        bounds = other_bounds;
        same = true;
      }
      beyond = beyond && total > other_bounds.grant_high;
    }
    llid.alternative.reset();
    Expected& expected = *llid.expected;
    // A grant trimmed before a reservation, whose sized amount the bounds give, had its refund before the next
    // sizing, and the DBA counted the sized amount
    int64_t sized = total;
    if (same && dynamic_gate && dynamic_gate(index, bounds, message, start * CYCLES_PER_TQ + llid.rtt)) {
      bounds.trimming = false;
      sized = bounds.grant_low;
    }
    tokens_.commit(index, expected.pool_handle, expected.sla, bounds, total, olt(frame.sof_cycle));
    counts_.llid[index][MO_STAT_GRANT_BYTES] += std::min<int64_t>(sized, 0xFFFF) - std::min(expected.total, 0xFFFF);
    expected.total = static_cast<int>(total);
    if (swap_) {
      if (expected.ambiguous)
        (expected.swapped ? swap_counts_.either_new : swap_counts_.either_old)++;
      else
        (expected.swapped ? swap_counts_.after : swap_counts_.before)++;
    }
    if (beyond) {
      fail(format("GATE for LLID %d at cycle %lld grants %lld bytes, beyond its tokens (%s)", index,
                  (long long)frame.sof_cycle, (long long)total, bounds.describe().c_str()));
    } else if (!same) {
      std::string seen, wanted;
      for (int queue = 0; queue < NUM_QUEUES; queue++) {
        seen += format(" %d", message.lengths[queue]);
        wanted += format(" %d", expected.report.lengths[queue]);
      }
      fail(format("GATE for LLID %d at cycle %lld: bitmap %02x force %02x length %d TQ queues%s, "
                  "expected force %02x from the report of bitmap %02x queues%s and %s",
                  index, (long long)frame.sof_cycle, message.bitmap, message.force_report, message.length_tq,
                  seen.c_str(), expected.force_report, expected.report.bitmap, wanted.c_str(),
                  bounds.describe().c_str()));
    }
    judge_move(index, expected.issued, expected.issued, start * CYCLES_PER_TQ + llid.rtt, frame.sof_cycle);
    if (expected.from_report) {
      Cycle latency = frame.sof_cycle - expected.report_end;
      latencies_.push_back(latency);
      Cycle limit = latency_limit_;
      if (latency_adds_data_ && data_blocking) limit += data_blocking(expected.report_end, frame.sof_cycle);
      worst_excess_ = std::max(worst_excess_, latency - limit);
      if (latency > limit)
        fail(format("REPORT-to-GATE latency %lld cycles for LLID %d (REPORT end at %lld), limit %lld",
                    (long long)latency, index, (long long)expected.report_end, (long long)limit));
      earliest = olt(expected.report_end) + llid.rtt + CYCLES_PER_TQ * config_.lead_tq();
    } else if (completion_latency_ && expected.report_end > 0) {
      Cycle latency = frame.sof_cycle - expected.report_end;
      completion_latencies_.push_back(latency);
      Cycle limit = latency_limit_;
      if (latency_adds_data_ && data_blocking) limit += data_blocking(expected.report_end, frame.sof_cycle);
      worst_excess_ = std::max(worst_excess_, latency - limit);
      if (latency > limit)
        fail(format("burst-start-to-GATE latency %lld cycles for LLID %d (burst start at %lld), limit %lld",
                    (long long)latency, index, (long long)expected.report_end, (long long)limit));
    }
    llid.expected.reset();
  } else {
    kind = Kind::POLL;
    polls_++;
    if (llid.state == Llid::State::ACTIVE) tokens_.first_gate(index, olt(frame.sof_cycle));
    bool empty = message.bitmap == 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) empty = empty && message.lengths[queue] == 0;
    if (!empty || message.force_report != 0xFF || message.length_tq != config_.burst_tq(0))
      fail(format("unexpected GATE for LLID %d at cycle %lld: bitmap %02x force %02x length %d TQ, "
                  "with no REPORT to explain it, and not a poll",
                  index, (long long)frame.sof_cycle, message.bitmap, message.force_report, message.length_tq));
    Cycle interval = static_cast<Cycle>(llid_entry(index, swapped_at(now)).poll_interval) * 64 * CYCLES_PER_TQ;
    if (llid.in_service || llid.has_pending)
      fail(format("poll GATE for LLID %d at cycle %lld while a grant is %s", index, (long long)frame.sof_cycle,
                  llid.in_service ? "in service" : "pending"));
    else if (!llid.poll_due && now - llid.last_grant < interval - POLL_SLACK)
      fail(format("poll GATE for LLID %d at cycle %lld only %lld cycles after its last grant, poll interval %lld",
                  index, (long long)frame.sof_cycle, (long long)(now - llid.last_grant), (long long)interval));
    llid.in_service = true;
    llid.poll_due = false;
    llid.last_grant = now;
    if (raced) {
      if (!newer_pending) llid.pending = *raced;
      llid.has_pending = true;
      // The poll was sized after the last completion and before the REPORT reached the DBA
      if (llid.completed >= 0)
        judge_move(index, llid.completed, raced_until, start * CYCLES_PER_TQ + llid.rtt, frame.sof_cycle);
    }
  }

  counts_.llid[index][MO_STAT_TX_GATES]++;
  int64_t arrival = start * CYCLES_PER_TQ + llid.rtt;
  if (earliest && arrival < *earliest)
    fail(format("GATE for LLID %d at cycle %lld places its burst %lld cycles before the placement rule allows", index,
                (long long)frame.sof_cycle, (long long)(*earliest - arrival)));
  add_slot({arrival, CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq), kind, index, frame.sof_cycle, llid.rtt});
  add_outstanding(llid, {kind, arrival, frame.sof_cycle, message.epoch, start * CYCLES_PER_TQ, llid.rtt});
  llid.last_gate = now;
  int held = 0;
  for (const auto& item : llid.outstanding)
    if (item.kind == Kind::DYNAMIC || item.kind == Kind::POLL) held++;
  max_grants_held_ = std::max(max_grants_held_, held);
  if (held > 1) fail(format("LLID %d holds %d grants at cycle %lld", index, held, (long long)now));
  if (expect_strobe) expect_strobe(arrival - offset_ + PCS_RX_LATENCY_CYCLES - config_.brx_lead_cycles);
}

// Timeline placement

void SchedulerModel::add_outstanding(Llid& llid, const Outstanding& entry) {
  auto position = std::upper_bound(llid.outstanding.begin(), llid.outstanding.end(), entry.arrival,
                                   [](int64_t arrival, const Outstanding& item) { return arrival < item.arrival; });
  llid.outstanding.insert(position, entry);
}

// A GATE is late when its first beat cannot be accepted at or before the latest egress of its placement. We take the
// latest placement the sizing time, the lead and the tail allow, and call the GATE late only when a data frame that
// started before the sizing held ds_out past that placement's latest egress. The builder then moves it, because its
// burst lies far ahead and the monitor takes the cancel.
void SchedulerModel::judge_move(int index, Cycle sized_from, Cycle sized_until, int64_t arrival, Cycle gate_cycle) {
  if (!data_spanning) return;
  const Llid& llid = llids_[index];
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(config_.lead_tq());
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
  int64_t earliest = olt(sized_until) + SIZING_PATH_CYCLES + llid.rtt + lead;

  // Grants sized earlier whose GATEs have not left yet may lie on the tail too, in the order they were sized
  std::vector<std::pair<Cycle, const Llid*>> ahead;
  for (const auto& other : llids_)
    if (&other != &llid && other.expected && other.expected->issued <= sized_until)
      ahead.push_back({other.expected->issued, &other});
  std::sort(ahead.begin(), ahead.end());
  int64_t end = tail();
  for (const auto& item : ahead)
    end = std::max(end, olt(item.first) + SIZING_PATH_CYCLES + item.second->rtt + lead) +
          CYCLES_PER_TQ * item.second->expected->length_tq + guard;
  int64_t start_tq = ceil_div(std::max(end, earliest) - llid.rtt, CYCLES_PER_TQ);
  int64_t latest_egress = CYCLES_PER_TQ * (start_tq - config_.proc_margin_tq - PCS_TX_LATENCY_TQ);
  if (!data_spanning(sized_from, latest_egress - offset_)) return;

  int64_t moved = olt(sized_from) + llid.rtt + lead + CYCLES_PER_TQ * (MAX_FRAME_CYCLES / CYCLES_PER_TQ);
  if (arrival < moved)
    fail(format("GATE for LLID %d at cycle %lld left after its latest egress, but its burst is placed %lld cycles "
                "before a move allows",
                index, (long long)gate_cycle, (long long)(moved - arrival)));
  counts_.global[MO_COUNT_GATE_MOVES]++;
  moves_++;
}

// With buckets that never limit a grant, a GATE for the expected grant carries exactly its window part
bool SchedulerModel::fits_expected(const Expected& expected, const DownstreamMpcp& message) const {
  int64_t total = 0;
  for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
  if (total != expected.total || message.force_report != expected.force_report) return false;
  GrantSplit split = split_grant(expected.report, total);
  bool same = message.bitmap == split.bitmap;
  for (int queue = 0; queue < NUM_QUEUES; queue++) same = same && message.lengths[queue] == split.lengths[queue];
  return same;
}

// The grant's GATE was dropped late, and its completion served the pending request. The design counted the grant's
// bytes when it sized it, so they stay counted.
void SchedulerModel::retire_dropped(int index, Cycle now) {
  Llid& llid = llids_[index];
  tokens_.cancel(llid.expected->pool_handle);
  llid.expected.reset();
  llid.alternative.reset();
  llid.in_service = false;
  llid.completed = now;
  dropped_grants_seen_++;
  if (llid.has_pending && !stopped_) {
    llid.has_pending = false;
    report_counts_.served++;
    issue(index, llid.pending, now, false, 0, now);
  }
}

void SchedulerModel::add_slot(const Slot& input) {
  Slot slot = input;
  slot.lead = CYCLES_PER_TQ * static_cast<int64_t>(config_.lead_tq());
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
  // A discovery window spans the reservations inside it
  auto spans = [](const Slot& a, const Slot& b) {
    return (a.kind == Kind::DISCOVERY && b.kind == Kind::FIXED) || (a.kind == Kind::FIXED && b.kind == Kind::DISCOVERY);
  };
  auto after = slots_.lower_bound(slot.arrival);
  while (after != slots_.end() && spans(slot, after->second)) ++after;
  if (after != slots_.end() && slot.arrival + slot.length_cycles + guard > after->second.arrival)
    fail(format("%s for LLID %d (GATE at cycle %lld) overlaps the %s at the receiver: [%lld, +%lld) then %lld",
                kind_name(static_cast<int>(slot.kind)), slot.llid, (long long)slot.gate_cycle,
                kind_name(static_cast<int>(after->second.kind)), (long long)slot.arrival,
                (long long)slot.length_cycles, (long long)after->second.arrival));
  // Behind a window and its reservations the slot before need not be the one that ends last
  after = slots_.lower_bound(slot.arrival);
  int looked = 0;
  for (auto before = after; before != slots_.begin() && looked < 64; looked++) {
    --before;
    const Slot& other = before->second;
    if (spans(slot, other)) continue;
    if (other.arrival + other.length_cycles + guard > slot.arrival) {
      fail(format("%s for LLID %d (GATE at cycle %lld) starts at %lld, inside the guard of the %s ending at %lld",
                  kind_name(static_cast<int>(slot.kind)), slot.llid, (long long)slot.gate_cycle,
                  (long long)slot.arrival, kind_name(static_cast<int>(other.kind)),
                  (long long)(other.arrival + other.length_cycles)));
      break;
    }
    if (other.kind != Kind::FIXED && other.kind != Kind::DISCOVERY) break;
  }
  slots_[slot.arrival] = slot;
  if (on_slot && slot.kind != Kind::DISCOVERY) on_slot(slot.arrival, slot.length_cycles, slot.llid);
}

bool SchedulerModel::outside_windows(int64_t arrival, int64_t length) const {
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
  for (const auto& entry : slots_) {
    const Slot& slot = entry.second;
    int64_t begin = slot.arrival - config_.early_window_cycles - guard;
    int64_t end = slot.arrival + std::max<int64_t>(slot.length_cycles, config_.late_window_cycles) + guard;
    if (arrival < end && begin < arrival + length) return false;
  }
  for (const auto& window : windows_)
    if (arrival < window.close && window.open < arrival + length) return false;
  return true;
}

bool SchedulerModel::outside_start_windows(int64_t arrival) const {
  for (const auto& entry : slots_) {
    const Slot& slot = entry.second;
    if (slot.kind == Kind::DISCOVERY) continue;
    if (arrival >= slot.arrival - config_.early_window_cycles && arrival <= slot.arrival + config_.late_window_cycles)
      return false;
  }
  for (const auto& window : windows_)
    if (arrival >= window.open && arrival < window.close) return false;
  return true;
}

int64_t SchedulerModel::tail() const {
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
  int64_t end = 0;
  for (const auto& entry : slots_) end = std::max(end, entry.second.arrival + entry.second.length_cycles + guard);
  return end;
}

bool SchedulerModel::quiet_except(int index, Cycle now, Cycle until, int64_t min_rtt) const {
  if (!windows_.empty()) return false;
  for (int other = 0; other < NUM_LLIDS; other++) {
    const Llid& llid = llids_[other];
    if (other == index || llid.rtt < min_rtt || (llid.state == Llid::State::FREE && llid.outstanding.empty())) continue;
    if (llid.state == Llid::State::REGISTERING || llid.expected || llid.has_pending) return false;
    for (const auto& entry : llid.outstanding)
      if (entry.arrival - offset_ + PCS_RX_LATENCY_CYCLES < until + config_.late_window_cycles) return false;
    // An idle LLID is polled once its interval has passed since the grant, which was sized a little before its GATE
    // left, and the compare may fall 63 TQ early
    Cycle interval = static_cast<Cycle>(llid_entry(other, swapped_at(now)).poll_interval) * 64 * CYCLES_PER_TQ;
    if (llid.state == Llid::State::ACTIVE && !llid.in_service &&
        (llid.poll_due || llid.last_grant + interval - 1200 < until))
      return false;
  }
  return true;
}

void SchedulerModel::check_placement() {
  // A slot is either packed behind the one before it or placed no later than its GATE allowed
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
  int64_t move_lead = CYCLES_PER_TQ * static_cast<int64_t>(MAX_FRAME_CYCLES / CYCLES_PER_TQ);
  int loose = 0;
  std::string first;
  const Slot* previous = checked_last_ ? &*checked_last_ : nullptr;
  for (const auto& entry : slots_) {
    const Slot& slot = entry.second;
    int64_t gap = previous ? slot.arrival - (previous->arrival + previous->length_cycles + guard) : INT64_MAX;
    // A reservation holds the receiver from 2 cycles before to 2 cycles after its calendar time
    bool packed = gap < CYCLES_PER_TQ + (previous && previous->kind == Kind::FIXED ? 4 : 0);
    // Behind a block whose GATEs have not been seen yet, or whose LLID was not active
    if (!packed && previous && reserved_end) {
      int64_t end = reserved_end(previous->arrival + previous->length_cycles, slot.arrival);
      packed = end >= 0 && slot.arrival - (end + guard) < CYCLES_PER_TQ;
    }
    for (const auto& dropped : dropped_grants_)
      packed = packed || (slot.arrival >= dropped.from && slot.arrival < dropped.until && gap <= dropped.gap);
    // A dropped grant keeps its place on the timeline, which we do not see, so with drops the rule is not judged
    int64_t latest = olt(slot.gate_cycle) + slot.rtt + slot.lead + CYCLES_PER_TQ;
    if (!packed && !drops_allowed_ && slot.arrival >= latest && slot.kind != Kind::FIXED) {
      if (slot.arrival < latest + move_lead) {
        if (!loose++)
          first = format(" (first: %s for LLID %d, GATE at cycle %lld, %lld cycles late, %lld cycles after the one before)",
                         kind_name(static_cast<int>(slot.kind)), slot.llid, (long long)slot.gate_cycle,
                         (long long)(slot.arrival - latest),
                         previous ? (long long)(slot.arrival - previous->arrival - previous->length_cycles - guard) : -1LL);
      } else {
        fail(format("%s for LLID %d (GATE at cycle %lld) placed %lld cycles later than the placement rule gives",
                    kind_name(static_cast<int>(slot.kind)), slot.llid, (long long)slot.gate_cycle,
                    (long long)(slot.arrival - latest)));
      }
    }
    if (!previous || slot.arrival + slot.length_cycles > previous->arrival + previous->length_cycles) previous = &slot;
  }
  if (previous) checked_last_ = *previous;
  int moves = expected_moves_ + moves_;
  if (loose > 2 * moves)
    fail(format("%d bursts placed later than the placement rule gives, with %d moves expected%s", loose, moves,
                first.c_str()));
}

// Upstream frames

void SchedulerModel::on_upstream_frame(const UpstreamFrame& frame, Cycle now) {
  bool unicast = frame.llid < NUM_LLIDS;
  const UpstreamClass& type = frame.type;
  if (!type.mpcpdu) {
    if (unicast && type.good) {
      counts_.llid[frame.llid][MO_STAT_RX_FRAMES]++;
      counts_.llid[frame.llid][MO_STAT_RX_BYTES] += frame.bytes.size();
    } else if (unicast) {
      counts_.llid[frame.llid][MO_STAT_ERRORS]++;
    }
    return;
  }
  if (type.drop != Drop::NONE) {
    counts_.global[static_cast<int>(type.drop)]++;
    if (unicast) counts_.llid[frame.llid][MO_STAT_ERRORS]++;
    return;
  }
  if (unicast) counts_.llid[frame.llid][MO_STAT_RX_MPCPDUS]++;
  if (type.opcode == OPCODE_REPORT) {
    on_report(frame.llid, frame, now);
  } else if (type.opcode == OPCODE_REGISTER_REQ) {
    on_request(frame, now);
  } else if (type.opcode == OPCODE_REGISTER_ACK) {
    on_ack(frame.llid, frame, now);
  }
}

void SchedulerModel::on_request(const UpstreamFrame& frame, Cycle now) {
  uint8_t flags = frame.bytes[REQ_OFS_FLAGS];
  if (flags == REQ_FLAG_DEREGISTER) {
    if (llids_[frame.llid].state != Llid::State::ACTIVE) {
      counts_.global[MO_COUNT_UNREGISTERED]++;
      return;
    }
    if (frame.bytes[REQ_OFS_EPOCH] != llids_[frame.llid].epoch) {
      counts_.global[MO_COUNT_STALE_MPCPDUS]++;
      return;
    }
    deregister(frame.llid, now, DeregCause::ONU_REQUEST);
    return;
  }
  int64_t arrival = olt(frame.sof_cycle) - PCS_RX_LATENCY_CYCLES;
  bool inside = false;
  size_t first = windows_.size() > 2 ? windows_.size() - 2 : 0;
  for (size_t index = first; index < windows_.size(); index++)
    if (windows_[index].open <= arrival && arrival < windows_[index].close) inside = true;
  if (!inside) {
    counts_.global[MO_COUNT_REQ_OUTSIDE_WINDOW]++;
    return;
  }
  // The lowest LLID in the pool. One freed while a window is open, or allocated in it, stays out until it closes.
  int free_llid = -1, certain_llid = -1;
  for (int index = 0; index < NUM_LLIDS && certain_llid < 0; index++) {
    const Llid& candidate = llids_[index];
    if (candidate.state != Llid::State::FREE || candidate.held) continue;
    if (free_llid < 0) free_llid = index;
    if (!candidate.maybe_held) certain_llid = index;
  }
  uint64_t mac = get48(frame.bytes, OFS_SA);
  if (free_llid < 0) {
    counts_.global[MO_COUNT_REGISTER_REFUSALS]++;
    registers_.push_back({mac, LLID_BROADCAST, 0, REG_FLAG_REFUSE, 0, now + 4000});
    return;
  }
  Llid& llid = llids_[free_llid];
  llid.state = Llid::State::REGISTERING;
  llid.epoch++;
  llid.mac = mac;
  llid.rtt = measured_rtt(frame);
  if (rtt_of_mac && rtt_of_mac(mac) != llid.rtt)
    fail(format("REGISTER_REQ of %012llx measures an RTT of %lld cycles, its ONU has %lld", (unsigned long long)mac,
                (long long)llid.rtt, (long long)rtt_of_mac(mac)));
  llid.reference_rtt = llid.rtt;
  llid.alarmed = false;
  llid.register_sent = -1;
  llid.ack_grant_seen = false;
  llid.held = true;
  llid.maybe_held = false;
  registers_.push_back({mac, free_llid, llid.epoch, REG_FLAG_ACCEPT, frame.bytes[REQ_OFS_PENDING_GRANTS], now + 4000,
                        certain_llid != free_llid ? certain_llid : -1});
}

void SchedulerModel::on_ack(int index, const UpstreamFrame& frame, Cycle now) {
  Llid& llid = llids_[index];
  uint8_t epoch = frame.bytes[ACK_OFS_EPOCH];
  if (llid.state != Llid::State::REGISTERING) {
    counts_.global[MO_COUNT_UNREGISTERED]++;
    return;
  }
  if (epoch != llid.epoch) {
    counts_.global[MO_COUNT_STALE_MPCPDUS]++;
    return;
  }
  if (frame.bytes[ACK_OFS_FLAG] != ACK_FLAG_ACK) {
    if (ranging(index, frame, now)) return;
    deregister(index, now, DeregCause::ACK_NACK);
    return;
  }
  // Registration completes before ranging sees the ACK, so an ACK that carries a drift registers and then
  // deregisters its LLID
  llid.register_sent = -1;
  llid.state = Llid::State::ACTIVE;
  tokens_.activate(index, sla_entry(index, swapped_at(now)), olt(frame.end_cycle));
  llid.restart_either = false;
  llid.poll_due = true;
  llid.last_gate = now;
  counts_.global[MO_COUNT_REGISTRATIONS]++;
  ranging(index, frame, now);
}

int64_t SchedulerModel::measured_rtt(const UpstreamFrame& frame) const {
  int64_t arrival = olt(frame.sof_cycle) - PCS_RX_LATENCY_CYCLES;
  int64_t stamp = unwrap_tq(get32(frame.bytes, OFS_TIMESTAMP), arrival / CYCLES_PER_TQ);
  return arrival - stamp * CYCLES_PER_TQ;
}

// RTT update and drift check of an accepted REPORT or REGISTER_ACK; true when it deregisters the LLID
bool SchedulerModel::ranging(int index, const UpstreamFrame& frame, Cycle now) {
  Llid& llid = llids_[index];
  llid.rtt = measured_rtt(frame);
  llid.last_seen = olt(frame.end_cycle);
  if (llid.alarmed || std::llabs(llid.rtt - llid.reference_rtt) < config_.drift_threshold_cycles) return false;
  llid.alarmed = true;
  counts_.global[MO_COUNT_DRIFT_ALARMS]++;
  counts_.llid[index][MO_STAT_ERRORS]++;
  deregister(index, now, DeregCause::DRIFT);
  return true;
}

void SchedulerModel::deregister(int index, Cycle now, DeregCause cause) {
  Llid& llid = llids_[index];
  if (llid.state == Llid::State::FREE) return;
  if (on_deregistration)
    on_deregistration({index, llid.epoch, cause, now, static_cast<int>(llid.outstanding.size())});
  llid.old_epoch = llid.epoch;
  llid.deregistered_at = now;
  // A grant sized or a poll issued shortly before is dropped at the builder, but its place on the timeline stays.
  // Behind it the next burst can wait for up to the largest RTT, the lead and the grant.
  int64_t grant_cycles = CYCLES_PER_TQ * static_cast<int64_t>(llid.expected ? llid.expected->length_tq
                                                                             : config_.burst_tq(0));
  int64_t lead_cycles = CYCLES_PER_TQ * static_cast<int64_t>(config_.lead_tq());
  int64_t largest_rtt = CYCLES_PER_TQ * static_cast<int64_t>(config_.disc_rtt_range_tq);
  dropped_grants_.push_back({olt(now) - 20000, olt(now) + largest_rtt + lead_cycles + CYCLES_PER_TQ * 0xFFFF,
                             largest_rtt + lead_cycles + grant_cycles + 2 * CYCLES_PER_TQ * config_.guard_tq});
  llid.register_sent = -1;
  tokens_.deactivate(index, olt(now));
  if (!windows_.empty()) llid.held = true;
  llid.state = Llid::State::FREE;
  llid.epoch++;
  llid.in_service = false;
  if (llid.has_pending) report_counts_.dropped++;
  llid.has_pending = false;
  llid.restart_either = false;
  llid.expected.reset();
  llid.alternative.reset();
  counts_.global[MO_COUNT_DEREGISTRATIONS]++;
  registers_.push_back({llid.mac, index, llid.epoch, REG_FLAG_DEREGISTER, 0, now + 4000});
}

void SchedulerModel::on_report(int index, const UpstreamFrame& frame, Cycle now) {
  Llid& llid = llids_[index];
  if (llid.state != Llid::State::ACTIVE) {
    counts_.global[MO_COUNT_UNREGISTERED]++;
    return;
  }
  if (frame.bytes[REPORT_OFS_EPOCH] != llid.epoch) {
    counts_.global[MO_COUNT_STALE_MPCPDUS]++;
    return;
  }
  ReportFields report;
  report.bitmap = frame.bytes[REPORT_OFS_BITMAP];
  report.count = frame.bytes[REPORT_OFS_QUEUE_COUNT];
  report.epoch = frame.bytes[REPORT_OFS_EPOCH];
  for (int queue = 0; queue < NUM_QUEUES; queue++)
    report.lengths[queue] = get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH + 2 * queue);
  bool in_service = llid.in_service;
  if (ranging(index, frame, now)) {
    // The REPORT races the deregistration to the DBA, and a grant sized first still counts its bytes
    auto grant = size(index, report, swapped_at(now));
    if (grant && !in_service) counts_.llid_optional[index][MO_STAT_GRANT_BYTES] += std::min(grant->total, 0xFFFF);
    return;
  }
  report_counts_.accepted++;
  if (stopped_) {
    report_counts_.discarded++;
    return;
  }
  if (llid.in_service) {
    report_counts_.pended++;
    if (llid.has_pending) report_counts_.replaced++;
    llid.pending = report;
    llid.has_pending = true;
    llid.restart_either = false;
    return;
  }
  if (issue(index, report, now, true, frame.end_cycle, frame.end_cycle)) {
    report_counts_.granted++;
    return;
  }
  report_counts_.idle++;
  // Whether a REPORT of zero bytes adds W to the pool is not settled, so the pool may or may not have it
  const SlaEntry& sla = sla_entry(index, swapped_at(now));
  bool sized_class = sla.sla_class == MO_CLASS_ASSURED || sla.sla_class == MO_CLASS_BEST_EFFORT;
  if (requested_bytes(report) == 0 && sized_class && llid_entry(index, swapped_at(now)).enable)
    tokens_.start_sizing(index, olt(frame.end_cycle), 0, sla.max_window, 0, olt(frame.end_cycle) + 3000);
}

// The window part, queue 0 first. The token model narrows it down when the GATE shows what the design chose.
std::optional<SchedulerModel::Expected> SchedulerModel::size(int index, const ReportFields& report,
                                                             bool swapped) const {
  const LlidEntry& entry = llid_entry(index, swapped);
  const SlaEntry& sla = sla_entry(index, swapped);
  if (!entry.enable || sla.sla_class == MO_CLASS_DISABLED || sla.sla_class == MO_CLASS_FIXED) return std::nullopt;
  int64_t requested = 0;
  for (int queue = 0; queue < NUM_QUEUES; queue++)
    if (report.bitmap >> queue & 1) requested += report.lengths[queue];
  if (requested == 0) return std::nullopt;

  Expected grant;
  grant.total = static_cast<int>(std::min<int64_t>(requested, sla.max_window));
  int remaining = grant.total;
  for (int queue = 0; queue < NUM_QUEUES; queue++) {
    int length = (report.bitmap >> queue & 1) ? std::min<int>(report.lengths[queue], remaining) : 0;
    grant.lengths[queue] = static_cast<uint16_t>(length);
    remaining -= length;
    if (length > 0) grant.bitmap |= static_cast<uint8_t>(1u << queue);
  }
  grant.force_report = entry.force_report ? entry.force_report : 0xFF;
  grant.length_tq = config_.burst_tq(grant.total);
  grant.swapped = swapped;
  grant.sla = sla;
  return grant;
}

// A REPORT-only grant from the minimum-grant rule has the shape of a poll when the force-report flags are 0xFF
bool SchedulerModel::report_only_fits(int index, const Expected& expected, const DownstreamMpcp& message, Cycle sof) {
  if (message.force_report != expected.force_report) return false;
  return tokens_.bounds(index, expected.pool_handle, expected.sla, expected.report, olt(sof)).zero_allowed();
}

bool SchedulerModel::issue(int index, const ReportFields& report, Cycle now, bool from_report, Cycle report_end,
                           Cycle earliest) {
  Llid& llid = llids_[index];
  // The bank select travels with the look-up, which follows the REPORT or the burst start by a few tens of cycles
  bool after = swapped_at(now);
  bool either = swap_ && !after && olt(now) >= swap_->boundary - SWAP_SLACK;
  auto sized = size(index, report, after);
  std::optional<Expected> other;
  if (either) other = size(index, report, true);
  if (either && sized.has_value() != other.has_value())
    fail(format("LLID %d gets a grant from only one bank of the swap, which the model cannot follow", index));
  if (!sized) return false;

  // Contribution to the excess pool, from whichever bank sized it
  int64_t requested = requested_bytes(report);
  int64_t give_low = INT64_MAX, give_high = 0, draw_high = 0;
  for (const auto* candidate : {&sized, &other}) {
    if (!candidate->has_value()) continue;
    const SlaEntry& sla = (*candidate)->sla;
    int64_t give = std::max<int64_t>(0, sla.max_window - requested);
    give_low = std::min(give_low, give);
    give_high = std::max(give_high, give);
    if (sla.sla_class == MO_CLASS_BEST_EFFORT)
      draw_high = std::max<int64_t>(draw_high, std::min<int64_t>(sla.excess_cap, sla.max_window));
  }
  sized->pool_handle = tokens_.start_sizing(index, olt(earliest), give_low, give_high, draw_high);
  if (other) other->pool_handle = sized->pool_handle;
  llid.alternative.reset();
  if (other) {
    sized->ambiguous = other->ambiguous = true;
    bool same = other->bitmap == sized->bitmap && other->force_report == sized->force_report &&
                other->length_tq == sized->length_tq && other->total == sized->total;
    for (int queue = 0; queue < NUM_QUEUES; queue++) same = same && other->lengths[queue] == sized->lengths[queue];
    if (!same) {
      other->issued = now;
      other->report = report;
      other->previous_grant = llid.last_grant;
      other->from_report = from_report;
      other->report_end = report_end;
      llid.alternative = other;
    }
  }
  Expected grant = *sized;
  grant.issued = now;
  grant.report = report;
  grant.previous_grant = llid.last_grant;
  grant.from_report = from_report;
  grant.report_end = report_end;
  llid.expected = grant;
  llid.in_service = true;
  llid.last_grant = now;
  counts_.llid[index][MO_STAT_GRANT_BYTES] += std::min(grant.total, 0xFFFF);
  if (from_report)
    grants_from_reports_++;
  else
    grants_from_pending_++;
  return true;
}

// Bursts and completions

void SchedulerModel::on_burst_start(const UpstreamBurst& burst, Cycle now) {
  if (burst.discovery) return;
  int64_t arrival = olt(now) - PCS_RX_LATENCY_CYCLES;
  if (burst.onu < 0) {
    if (!outside_start_windows(arrival)) {
      fail(format("test burst at cycle %lld lands in an expected window", (long long)now));
      return;
    }
    counts_.global[MO_COUNT_ROGUE_BURSTS]++;
    return;
  }
  Llid& llid = llids_[burst.llid];
  if (llid.outstanding.empty()) {
    fail(format("ONU burst for LLID %d at cycle %lld with no GATE outstanding", burst.llid, (long long)now));
    return;
  }
  Outstanding entry = llid.outstanding.front();
  int64_t difference = arrival - entry.arrival;
  // The delay the burst took on the fiber. A burst launched before a delay step keeps the old one, and one
  // launched after it arrives with the new one while the GATE was still placed with the old RTT.
  int64_t true_rtt = burst.rtt;
  if (entry.start + true_rtt != arrival)
    fail(format("burst for LLID %d arrives at %lld, its ONU start and RTT give %lld", burst.llid, (long long)arrival,
                (long long)(entry.start + true_rtt)));
  if (true_rtt == entry.rtt && difference != 0)
    fail(format("burst for LLID %d arrives at %lld, its GATE placed it at %lld", burst.llid, (long long)arrival,
                (long long)entry.arrival));
  int tolerance = config_.on_time_tol_cycles;
  bool on_time = std::llabs(difference) <= tolerance;
  bool in_window = difference >= -static_cast<int64_t>(config_.early_window_cycles) &&
                   difference <= static_cast<int64_t>(config_.late_window_cycles);
  if (!in_window) {
    fail(format("burst for LLID %d arrives %lld cycles off its entry, outside its windows", burst.llid,
                (long long)difference));
    return;
  }
  if (entry.epoch != llid.epoch) {
    llid.outstanding.pop_front();
    counts_.global[MO_COUNT_STALE_BURSTS]++;
    return;
  }
  if (entry.kind == Kind::FIXED && fixed_arrival) fixed_arrival(burst.llid, entry.scheduled, arrival);
  complete(burst.llid, now, on_time ? Result::ON_TIME : Result::EARLY_LATE);
}

void SchedulerModel::complete(int index, Cycle now, Result result) {
  Llid& llid = llids_[index];
  Outstanding entry = llid.outstanding.front();
  llid.outstanding.pop_front();
  counts_.llid[index][result == Result::ON_TIME ? MO_STAT_BURSTS_OK : MO_STAT_BURSTS_BAD]++;
  if (result == Result::MISSING) counts_.global[MO_COUNT_MISSING_BURSTS]++;
  if (result == Result::EARLY_LATE) early_late_++;
  if (entry.kind != Kind::DYNAMIC && entry.kind != Kind::POLL) return;
  llid.in_service = false;
  llid.completed = now;
  // A stopped DBA issues nothing, and the request waits for the restart
  if (llid.has_pending && !stopped_) {
    llid.has_pending = false;
    report_counts_.served++;
    Cycle earliest = result == Result::MISSING ? entry.arrival - offset_ + PCS_RX_LATENCY_CYCLES : now - 2;
    issue(index, llid.pending, now, false, result == Result::MISSING ? 0 : now, earliest);
  }
}

// Entries whose late window closed before the receiver time given complete as missing
void SchedulerModel::expire(int index, Cycle now, int64_t before) {
  Llid& llid = llids_[index];
  while (!llid.outstanding.empty() && llid.outstanding.front().arrival + config_.late_window_cycles < before) {
    if (llid.outstanding.front().epoch != llid.epoch) {
      llid.outstanding.pop_front();
      continue;
    }
    if (!llid.missing_allowed)
      fail(format("no burst from LLID %d for its GATE at cycle %lld", index,
                  (long long)llid.outstanding.front().gate_cycle));
    complete(index, now, Result::MISSING);
  }
}

void SchedulerModel::on_receiver_burst(const ReceiverBurst& burst) {
  int64_t arrival = olt(burst.start_cycle) - PCS_RX_LATENCY_CYCLES;
  bool in_window = false;
  for (auto& window : windows_) {
    if (window.open <= arrival && arrival < window.close) {
      in_window = true;
      window.any_burst = true;
      if (burst.bad_frames > 0 || burst.good_frames == 0) window.collision = true;
    }
  }

  // A reserved burst in a window with a bad frame is damaged. The damage is counted globally only, and the
  // entry's own result keeps its per-LLID count.
  if (!in_window || burst.bad_frames == 0) return;
  auto slot = slots_.lower_bound(arrival - 2);
  if (slot == slots_.end() || slot->second.kind != Kind::FIXED || slot->first > arrival + 2) return;
  counts_.global[MO_COUNT_DAMAGED_FIXED]++;
}

void SchedulerModel::close_windows(int64_t before) {
  while (!windows_.empty() && windows_.front().close <= before) {
    const Window& window = windows_.front();
    if (window.collision) {
      counts_.global[MO_COUNT_COLLISIONS]++;
      exponent_ = std::min<int>(exponent_ + 1, config_.disc_max_exponent);
    } else {
      exponent_ = std::max(exponent_ - 1, 0);
    }
    windows_.pop_front();
    windows_closed_++;
    for (auto& llid : llids_) llid.held = llid.maybe_held = false;
  }
}

void SchedulerModel::tick(Cycle now) {
  last_cycle_ = now;
  if ((now & 63) != 0) return;
  int64_t olt_now = olt(now);
  if (on_tick) on_tick(now);

  // Windows closed and settled
  while (!windows_.empty() && windows_.front().close + 400 < olt_now) close_windows(windows_.front().close);

  for (int index = 0; index < NUM_LLIDS; index++) {
    Llid& llid = llids_[index];
    if (llid.state == Llid::State::FREE && llid.outstanding.empty()) continue;
    bool overdue = llid.expected && now - llid.expected->issued > gate_timeout_ +
                                                                    (latency_adds_data_ ? MAX_FRAME_CYCLES + 100 : 0);
    if (overdue && llid.expected->maybe_discarded) {
      // Discarded at the stop with its request
      const Expected& expected = *llid.expected;
      tokens_.cancel(expected.pool_handle);
      counts_.llid[index][MO_STAT_GRANT_BYTES] -= std::min(expected.total, 0xFFFF);
      if (expected.from_report) {
        grants_from_reports_--;
        report_counts_.granted--;
        report_counts_.discarded++;
      } else {
        grants_from_pending_--;
        report_counts_.served--;
        report_counts_.dropped++;
      }
      llid.last_grant = expected.previous_grant;
      llid.in_service = false;
      llid.expected.reset();
      llid.alternative.reset();
      stop_discards_++;
    } else if (overdue && drops_allowed_) {
      retire_dropped(index, now);
    } else if (overdue) {
      fail(format("no GATE for LLID %d within %d cycles of its grant (sized at cycle %lld)", index, gate_timeout_,
                  (long long)llid.expected->issued));
      llid.expected.reset();
      llid.alternative.reset();
    }
    expire(index, now, olt_now - PCS_RX_LATENCY_CYCLES - 200);

    // Timers the walk must have found by now
    int64_t watchdog = llid.last_seen + CYCLES_PER_TQ * static_cast<int64_t>(config_.watchdog_timeout_tq);
    if (llid.state == Llid::State::ACTIVE && olt_now > watchdog + timer_walk_)
      deregister(index, now, DeregCause::WATCHDOG);
    if (llid.state == Llid::State::REGISTERING && llid.register_sent >= 0 &&
        olt_now > ack_deadline(llid) + timer_walk_)
      deregister(index, now, DeregCause::ACK_TIMEOUT);
  }

  if (!registers_.empty() && now > registers_.front().due) {
    fail(format("no REGISTER for LLID %d by cycle %lld", registers_.front().llid, (long long)now));
    registers_.pop_front();
  }

  if (service_check_ && now >= next_service_check_) {
    next_service_check_ = now + 1024;
    for (int index = 0; index < NUM_LLIDS; index++) {
      const Llid& llid = llids_[index];
      if (llid.state != Llid::State::ACTIVE) continue;
      Cycle interval = static_cast<Cycle>(llid_entry(index, swapped_at(now)).service_interval) * 64 * CYCLES_PER_TQ;
      if (now - llid.last_gate > interval)
        fail(format("LLID %d not granted for %lld cycles, service interval %lld", index,
                    (long long)(now - llid.last_gate), (long long)interval));
    }
  }

  // Old slots can be checked and dropped
  if (slots_.size() > 4096) {
    std::map<int64_t, Slot> keep;
    auto middle = std::next(slots_.begin(), static_cast<long>(slots_.size() - 64));
    keep.insert(middle, slots_.end());
    slots_.erase(middle, slots_.end());
    check_placement();
    slots_ = keep;
  }
}

void SchedulerModel::finish(Cycle now) {
  (void)now;
  close_windows(olt(now));
  check_placement();
}

}  // namespace tb
