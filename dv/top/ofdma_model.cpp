#include "ofdma_model.h"

#include <algorithm>

namespace tb {

namespace {

// Our copy of the last grant time is taken at the GATE, which a data frame can hold back
constexpr Cycle POLL_SLACK = MAX_FRAME_CYCLES + 600;

// A poll that the sweep issued just ahead of a REPORT goes out first, and the REPORT waits as the pending request
constexpr Cycle POLL_RACE = 300;

// A GATE can carry the RTT from before the last change for this long after it, and a poll looked its RTT up at
// least this long before it left
constexpr Cycle RTT_CHANGE_REACH = 20000;
constexpr Cycle POLL_LOOKUP = 20;

}  // namespace

void OfdmaModel::reset() {
  for (auto& llid : llids_) llid = Llid();
  frames_.clear();
  outcomes_.clear();
  frame_gates_.clear();
  window_spans_.clear();
  tail_ = INT64_MIN;
  windows_.clear();
  closes_ = 0;
  exponent_ = 0;
  registers_.clear();
  retired_.clear();
  counts_ = ModelCounts();
  early_late_ = 0;
  unseen_frame_until_ = INT64_MIN;
  tokens_.reset();
  offset_ = 0;
}

int OfdmaModel::active_llids() const {
  int count = 0;
  for (const auto& llid : llids_)
    if (llid.state == Llid::State::ACTIVE) count++;
  return count;
}

bool OfdmaModel::quiet() const {
  for (const auto& llid : llids_)
    if (llid.expected || !llid.outstanding.empty() || llid.has_pending) return false;
  for (const auto& entry : frames_)
    if (!entry.second.started) return false;
  return registers_.empty();
}

// Downstream control frames

void OfdmaModel::on_downstream(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  if (message.source != config_.olt_mac)
    fail(format("control frame at cycle %lld has source MAC %012llx", (long long)frame.sof_cycle,
                (unsigned long long)message.source));
  if (message.opcode == OPCODE_GATE && message.discovery())
    on_discovery_gate(frame, message, now);
  else if (message.opcode == OPCODE_GATE)
    on_gate(frame, message, now);
  else if (message.opcode == OPCODE_REGISTER)
    on_register(frame, message, now);
  else
    fail(format("control frame with opcode 0x%04x at ds_out, cycle %lld", message.opcode, (long long)frame.sof_cycle));
}

void OfdmaModel::on_discovery_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  int64_t timestamp = unwrap_tq(message.timestamp, olt(now) / CYCLES_PER_TQ);
  int64_t start = unwrap_tq(message.start, timestamp);
  close_windows(start * CYCLES_PER_TQ);
  if (frame.llid != LLID_BROADCAST || message.destination != MAC_CONTROL_DA)
    fail(format("discovery GATE at cycle %lld with LLID %04x and DA %012llx", (long long)frame.sof_cycle, frame.llid,
                (unsigned long long)message.destination));
  if (message.random_range != config_.random_range_tq(exponent_) || message.length_tq != config_.window_tq(exponent_))
    fail(format("discovery GATE at cycle %lld: random range %d and window %d TQ, expected %d and %d (exponent %d)",
                (long long)frame.sof_cycle, message.random_range, message.length_tq,
                config_.random_range_tq(exponent_), config_.window_tq(exponent_), exponent_));
  // Like a member GATE, it must leave every ONU its processing margin plus the equalization margin
  figures_.discovery_lead_low = std::min(figures_.discovery_lead_low, start - timestamp);
  if (start - timestamp < config_.wait_minimum_tq())
    fail(format("discovery GATE at cycle %lld leaves %lld TQ before its window, below proc_margin_tq + eq_margin_tq = "
                "%d TQ",
                (long long)frame.sof_cycle, (long long)(start - timestamp), config_.wait_minimum_tq()));

  Window window;
  window.open = start * CYCLES_PER_TQ;
  window.close = window.open + CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq);
  if (tail_ != INT64_MIN && window.open < tail_)
    fail(format("discovery window at %lld opens %lld cycles before the end of the frame or window ahead of it",
                (long long)window.open, (long long)(tail_ - window.open)));
  tail_ = std::max(tail_, window.close + CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq));
  windows_.push_back(window);
  window_spans_.push_back({window.open, window.close + CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq)});
  while (window_spans_.size() > 16) window_spans_.pop_front();
  windows_seen_++;
  if (expect_strobe) expect_strobe(window.open - offset_ + PCS_RX_LATENCY_CYCLES - config_.brx_lead_cycles);
}

void OfdmaModel::on_register(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  (void)now;
  if (frame.llid != LLID_BROADCAST)
    fail(format("REGISTER at cycle %lld with sideband LLID %04x", (long long)frame.sof_cycle, frame.llid));
  if (registers_.empty()) {
    fail(format("REGISTER for LLID %d at cycle %lld that no request explains", message.llid, (long long)frame.sof_cycle));
    return;
  }
  ExpectedRegister expected = registers_.front();
  registers_.pop_front();
  // The pending-grant echo and the sync time are given for an accept only
  bool accept = expected.flag == REG_FLAG_ACCEPT;
  if (message.destination != expected.mac || message.llid != expected.llid || message.register_flag != expected.flag ||
      message.epoch != expected.epoch || (accept && message.pending_grants != expected.pending) ||
      (accept && message.sync_time != config_.sync_tq))
    fail(format("REGISTER at cycle %lld: DA %012llx LLID %d flag %d epoch %d pending %d, expected %012llx %d %d %d %d",
                (long long)frame.sof_cycle, (unsigned long long)message.destination, message.llid,
                message.register_flag, message.epoch, message.pending_grants, (unsigned long long)expected.mac,
                expected.llid, expected.flag, expected.epoch, expected.pending));
  if (expected.llid < NUM_LLIDS) llids_[expected.llid].register_sent = frame.eof_cycle;
}

OfdmaModel::Frame* OfdmaModel::frame_near(int64_t arrival) {
  int64_t reach = config_.frame_cycles() / 2;
  auto after = frames_.lower_bound(arrival - reach);
  if (after != frames_.end() && std::llabs(after->first - arrival) < reach) return &after->second;
  return nullptr;
}

// A dynamic frame holds the receiver from A to its tail, which has the guard and the TQ of member rounding. A
// reservation frame holds it from A - 2 to A + L + 2 cycles and the guard after that.
void OfdmaModel::check_overlap(const Frame& frame) {
  auto after = frames_.upper_bound(frame.arrival);
  auto before = frames_.lower_bound(frame.arrival);
  if (before != frames_.begin() && std::prev(before)->second.end > frame.begin)
    fail(format("%s frame at %lld starts %lld cycles before the end of the %s frame at %lld, guard included",
                frame.reserved ? "reservation" : "dynamic", (long long)frame.arrival,
                (long long)(std::prev(before)->second.end - frame.begin),
                std::prev(before)->second.reserved ? "reservation" : "dynamic", (long long)std::prev(before)->first));
  if (after != frames_.end() && after->second.begin < frame.end)
    fail(format("%s frame at %lld overlaps the %s frame at %lld, guard included",
                frame.reserved ? "reservation" : "dynamic", (long long)frame.arrival,
                after->second.reserved ? "reservation" : "dynamic", (long long)after->first));
}

OfdmaModel::Frame& OfdmaModel::place_frame(int64_t arrival) {
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
  int64_t spacing = config_.frame_cycles() + guard + CYCLES_PER_TQ;
  Frame placed;
  placed.arrival = arrival;
  placed.begin = arrival;
  placed.end = arrival + spacing;
  placed.tail = placed.end;
  check_overlap(placed);
  for (const auto& span : window_spans_)
    if (arrival < span.second && span.first < arrival + spacing)
      fail(format("frame at %lld overlaps the discovery window at %lld, guard included", (long long)arrival,
                  (long long)span.first));
  tail_ = std::max(tail_, arrival + spacing);

  Frame& frame = frames_[arrival];
  frame = placed;
  figures_.frames++;
  if (expect_strobe) expect_strobe(arrival - offset_ + PCS_RX_LATENCY_CYCLES - config_.brx_lead_cycles);
  return frame;
}

void OfdmaModel::reserve_member(int64_t arrival, int64_t scheduled, int llid, int block_first, int block_last,
                                Cycle gate_cycle) {
  auto known = frames_.find(arrival);
  if (known == frames_.end()) {
    int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
    Frame placed;
    placed.arrival = arrival;
    placed.reserved = true;
    placed.begin = arrival - 2;
    placed.end = arrival + config_.frame_cycles() + guard + 2;
    // The tail its release left, at the TQ edge a dynamic frame after it takes
    placed.tail = CYCLES_PER_TQ * ceil_div(scheduled + config_.frame_cycles() + 2 + guard, CYCLES_PER_TQ);
    Frame* near = frame_near(arrival);
    if (near)
      fail(format("reservation frame at %lld lands on the %s frame at %lld", (long long)arrival,
                  near->reserved ? "reservation" : "dynamic", (long long)near->arrival));
    check_overlap(placed);
    known = frames_.emplace(arrival, placed).first;
    figures_.frames++;
  }
  Frame& frame = known->second;
  if (!frame.reserved) {
    fail(format("LLID %d reservation member in the dynamic frame at %lld", llid, (long long)arrival));
    return;
  }
  if (frame.started) fail(format("LLID %d reservation GATE at cycle %lld for a frame that has started", llid,
                                 (long long)gate_cycle));
  for (const auto& other : frame.members)
    if (!(block_last < other.block_first || other.block_last < block_first))
      fail(format("LLID %d gets blocks %d to %d in the reservation frame at %lld, LLID %d already has %d to %d", llid,
                  block_first, block_last, (long long)arrival, other.llid, other.block_first, other.block_last));
  frame.members.push_back({Kind::FIXED, llid, block_first, block_last, gate_cycle, llids_[llid].epoch, llids_[llid].rtt});
  frame.first_gate = std::min(frame.first_gate, gate_cycle);
  figures_.blocks_used += block_last - block_first + 1;
  figures_.members_checked++;
}

bool OfdmaModel::clear_of_frames(int64_t from, int64_t length) const {
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
  for (const auto& entry : frames_)
    if (from < entry.second.end + guard && entry.second.begin - guard < from + length) return false;
  for (const auto& span : window_spans_)
    if (from < span.second + guard && span.first - guard < from + length) return false;
  return true;
}

void OfdmaModel::deregister(int index, Cycle now, DeregCause cause) {
  Llid& llid = llids_[index];
  if (llid.state == Llid::State::FREE) return;
  if (on_deregistration)
    on_deregistration({index, llid.epoch, cause, now, static_cast<int>(llid.outstanding.size())});
  if (cause == DeregCause::DRIFT) {
    int64_t spacing = config_.frame_cycles() + CYCLES_PER_TQ * (static_cast<int64_t>(config_.guard_tq) + 1);
    unseen_frame_until_ = olt(now) + 2 * spacing;
  }
  retired_.push_back({index, llid.epoch, now});
  while (retired_.size() > 16) retired_.pop_front();
  tokens_.deactivate(index, olt(now));
  llid.state = Llid::State::FREE;
  llid.epoch++;
  llid.held = !windows_.empty() || llid.allocated_closes == closes_;
  llid.freed_closes = closes_;
  llid.expected.reset();
  if (llid.has_pending) report_counts_.dropped++;
  llid.has_pending = false;
  counts_.global[MO_COUNT_DEREGISTRATIONS]++;
  registers_.push_back({llid.mac, index, llid.epoch, REG_FLAG_DEREGISTER, 0, now + 4000});
}

// Placed at max(tail, now + frame lead), and asked for no later than its first GATE left. This is judged at the
// frame's start, when the GATEs of every frame ahead of it have been seen.
void OfdmaModel::check_placement(const Frame& frame) {
  int64_t previous_end = INT64_MIN;
  if (frame.reserved) return;
  figures_.frames_started++;
  auto position = frames_.find(frame.arrival);
  if (position != frames_.begin() && position != frames_.end()) previous_end = std::prev(position)->second.tail;
  for (const auto& span : window_spans_)
    if (span.first < frame.arrival) previous_end = std::max(previous_end, span.second);

  int64_t move_lead = moves_allowed_ ? CYCLES_PER_TQ * static_cast<int64_t>(MOVE_LEAD_TQ) : 0;
  int64_t latest = olt(frame.first_gate) + lead_cycles() + move_lead + CYCLES_PER_TQ;
  if (previous_end != INT64_MIN) latest = std::max(latest, previous_end);
  if (olt(frame.first_gate) < unseen_frame_until_)
    latest += config_.frame_cycles() + CYCLES_PER_TQ * (static_cast<int64_t>(config_.guard_tq) + 1);

  // A reservation released before the frame was placed has moved the tail past it, and a frame that does not fit
  // before a block passes it. This holds whether or not the reservation was sent.
  if (reserved_spans) {
    int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(config_.guard_tq);
    int64_t spacing = config_.frame_cycles() + guard + CYCLES_PER_TQ;
    int64_t placed_by = olt(frame.first_gate);
    for (const auto& span : reserved_spans(latest - lead_cycles() - 4 * spacing, frame.arrival + spacing)) {
      if (frame.arrival < span.end && span.begin < frame.arrival + spacing)
        fail(format("dynamic frame at %lld overlaps the reservation block from %lld to %lld, guard included",
                    (long long)frame.arrival, (long long)span.begin, (long long)span.end));
      if (span.release <= placed_by) latest = std::max(latest, span.tail);
      if (latest < span.end && CYCLES_PER_TQ * ceil_div(latest, CYCLES_PER_TQ) + spacing > span.begin)
        latest = CYCLES_PER_TQ * ceil_div(span.end, CYCLES_PER_TQ);
    }
  }
  if (frame.arrival > latest) {
    if (moves_allowed_)
      figures_.late_placed++;
    else
      fail(format("frame at %lld (first GATE at cycle %lld) placed %lld cycles later than the placement rule gives",
                  (long long)frame.arrival, (long long)frame.first_gate, (long long)(frame.arrival - latest)));
  } else if (moves_allowed_ && frame.arrival > olt(frame.first_gate) + lead_cycles() + CYCLES_PER_TQ &&
             frame.arrival > previous_end) {
    figures_.late_placed++;
  }
  if (previous_end != INT64_MIN) {
    int64_t gap = frame.arrival - previous_end;
    figures_.frame_gap_low = std::min(figures_.frame_gap_low, gap);
    figures_.frame_gap_high = std::max(figures_.frame_gap_high, gap);
    if (gap == 0) figures_.tail_bound_frames++;
  }
}

void OfdmaModel::on_gate(const DownstreamFrame& frame, const DownstreamMpcp& message, Cycle now) {
  int index = frame.llid;
  if (index >= NUM_LLIDS || message.destination != MAC_CONTROL_DA) {
    fail(format("GATE at cycle %lld with sideband LLID %04x and DA %012llx", (long long)frame.sof_cycle, frame.llid,
                (unsigned long long)message.destination));
    return;
  }
  Llid& llid = llids_[index];
  // A GATE the builder had already selected leaves just after its LLID is deregistered
  for (const auto& retired : retired_)
    if (retired.llid == index && retired.epoch == message.epoch && now - retired.at < 300) {
      counts_.llid[index][MO_STAT_TX_GATES]++;
      return;
    }
  if (llid.state == Llid::State::FREE || message.epoch != llid.epoch) {
    fail(format("GATE at cycle %lld for LLID %d epoch %d, which is %s with epoch %d", (long long)frame.sof_cycle, index,
                message.epoch, llid.state == Llid::State::FREE ? "free" : "registered", llid.epoch));
    return;
  }

  int64_t timestamp = unwrap_tq(message.timestamp, olt(now) / CYCLES_PER_TQ);
  int64_t wait = static_cast<int32_t>(message.start);
  int64_t target = timestamp + wait;
  int block_first = frame.bytes[48], block_last = frame.bytes[49];
  int64_t total = 0;
  for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
  bool pad = true;
  for (int offset = 50; offset < OFS_FCS; offset++) pad = pad && frame.bytes[offset] == 0;

  if (llid.state == Llid::State::ACTIVE && fixed_gate && fixed_gate(index, frame, message, timestamp, wait)) {
    counts_.llid[index][MO_STAT_TX_GATES]++;
    llid.last_gate = now;
    return;
  }

  if (wait < config_.wait_minimum_tq())
    fail(format("GATE for LLID %d at cycle %lld waits %lld TQ, below proc_margin_tq + eq_margin_tq = %d TQ", index,
                (long long)frame.sof_cycle, (long long)wait, config_.wait_minimum_tq()));
  if (message.length_tq != config_.frame_tq())
    fail(format("GATE for LLID %d at cycle %lld grants %d TQ, the frame is %d TQ", index, (long long)frame.sof_cycle,
                message.length_tq, config_.frame_tq()));
  if (message.flags != 0 || message.count != popcount8(message.bitmap) || !pad)
    fail(format("GATE for LLID %d at cycle %lld: flags %02x, count %d for bitmap %02x, pad %s", index,
                (long long)frame.sof_cycle, message.flags, message.count, message.bitmap, pad ? "zero" : "not zero"));
  if (block_first > block_last || block_last >= OFDMA_BLOCKS ||
      block_last - block_first + 1 != config_.blocks_for(total))
    fail(format("GATE for LLID %d at cycle %lld: SC-INI %d, SC-FIN %d for %lld bytes, which need %d blocks", index,
                (long long)frame.sof_cycle, block_first, block_last, (long long)total, config_.blocks_for(total)));

  // Which grant this is
  Kind kind;
  Cycle trigger = -1;
  Cycle sized_at = frame.sof_cycle - POLL_LOOKUP;
  bool poll_shape = message.bitmap == 0 && message.force_report == 0xFF && total == 0;
  // A grant served from a pending REPORT whose GATE was lost: the DBA polls the LLID once the drop completes
  if (late_gates_allowed_ && llid.state == Llid::State::ACTIVE && llid.expected && poll_shape &&
      !llid.expected->from_report) {
    tokens_.cancel(llid.expected->pool_handle);
    llid.expected.reset();
    figures_.lost++;
  }
  if (llid.state == Llid::State::REGISTERING) {
    kind = Kind::REG_ACK;
    if (llid.ack_grant_seen)
      fail(format("second GATE for LLID %d before its REGISTER_ACK (cycle %lld)", index, (long long)frame.sof_cycle));
    llid.ack_grant_seen = true;
    if (message.bitmap != 0 || total != 0)
      fail(format("REGISTER_ACK GATE for LLID %d: bitmap %02x and %lld bytes, expected an empty grant", index,
                  message.bitmap, (long long)total));
    trigger = llid.register_sent;
  } else if (llid.expected && poll_shape && llid.expected->from_report &&
             (late_gates_allowed_ || now - llid.expected->issued < POLL_RACE)) {
    kind = Kind::POLL;
    tokens_.cancel(llid.expected->pool_handle);
    if (!llid.has_pending) llid.pending = llid.expected->report;
    llid.has_pending = true;
    llid.last_grant = llid.expected->previous_grant;
    llid.expected.reset();
    figures_.grants_from_reports--;
    report_counts_.granted--;
    report_counts_.pended++;
    figures_.polls++;
  } else if (llid.expected) {
    kind = Kind::DYNAMIC;
    // The expected grant's GATE was lost, its drop served the pending REPORT, and this GATE carries that one
    const LlidEntry& entry = config_.llid[index];
    uint8_t pending_force = entry.force_report ? entry.force_report : 0xFF;
    if (late_gates_allowed_ && llid.has_pending && requested_bytes(llid.pending) > 0 &&
        !fits_split(llid.expected->report, llid.expected->force, message, total) &&
        fits_split(llid.pending, pending_force, message, total)) {
      tokens_.cancel(llid.expected->pool_handle);
      llid.expected.reset();
      llid.has_pending = false;
      report_counts_.served++;
      figures_.lost++;
      if (!issue(index, llid.pending, now, false, now)) {
        fail(format("LLID %d: the pending REPORT of a lost grant sizes no grant", index));
        return;
      }
      // The DBA sized it when the lost grant's drop completed, at a time we do not know
      llid.expected->trigger = -1;
    }
    trigger = llid.expected->trigger;
    sized_at = llid.expected->issued;
    tokens_.first_gate(index, olt(frame.sof_cycle));
    if (!moves_allowed_ || llid.expected->from_report) {
      Cycle latency = frame.sof_cycle - llid.expected->trigger;
      Cycle limit = latency_limit_;
      if (latency_adds_data_ && data_blocking) limit += data_blocking(llid.expected->trigger, frame.sof_cycle);
      if (llid.expected->from_report) latencies_.push_back(latency);
      if ((llid.expected->from_report || completion_latency_) && trigger >= 0)
        worst_excess_ = std::max(worst_excess_, latency - limit);
      if (!llid.expected->from_report && completion_latency_ && trigger >= 0) {
        completion_latencies_.push_back(latency);
        if (latency > limit)
          fail(format("frame-start-to-GATE latency %lld cycles for LLID %d (frame start at %lld), limit %lld",
                      (long long)latency, index, (long long)llid.expected->trigger, (long long)limit));
      }
      if (llid.expected->from_report && latency > limit) {
        if (moves_allowed_)
          figures_.slow_gates++;
        else
          fail(format("REPORT-to-GATE latency %lld cycles for LLID %d (REPORT end at %lld), limit %lld",
                      (long long)latency, index, (long long)llid.expected->trigger, (long long)limit));
      }
    }
    check_size(index, message, frame, total);
    llid.expected.reset();
  } else {
    kind = Kind::POLL;
    figures_.polls++;
    tokens_.first_gate(index, olt(frame.sof_cycle));
    Cycle interval = static_cast<Cycle>(config_.llid[index].poll_interval) * 64 * CYCLES_PER_TQ;
    if (!poll_shape)
      fail(format("unexpected GATE for LLID %d at cycle %lld: bitmap %02x force %02x, %lld bytes, with no REPORT to "
                  "explain it, and not a poll",
                  index, (long long)frame.sof_cycle, message.bitmap, message.force_report, (long long)total));
    // A late poll may have been sized before the pending REPORT reached the DBA, which serves it at the poll's
    // completion
    else if (in_service(llid) || (llid.has_pending && !late_gates_allowed_))
      fail(format("poll GATE for LLID %d at cycle %lld while a grant is %s", index, (long long)frame.sof_cycle,
                  in_service(llid) ? "in service" : "pending"));
    else if (!llid.poll_due && now - llid.last_grant < interval - POLL_SLACK)
      fail(format("poll GATE for LLID %d at cycle %lld only %lld cycles after its last grant, poll interval %lld", index,
                  (long long)frame.sof_cycle, (long long)(now - llid.last_grant), (long long)interval));
    llid.poll_due = false;
    llid.last_grant = now;
  }
  counts_.llid[index][MO_STAT_TX_GATES]++;

  // The frame this member belongs to, from its target and the RTT ranging measured. Shortly after the RTT changed,
  // a grant sized before the change was placed with the old RTT, and one that joins a known frame shows which.
  int64_t rtt = llid.rtt;
  int64_t arrival = CYCLES_PER_TQ * implied_arrival_tq(target, rtt);
  if (llid.previous_rtt != llid.rtt && now - llid.rtt_changed < RTT_CHANGE_REACH) {
    int64_t earlier = CYCLES_PER_TQ * implied_arrival_tq(target, llid.previous_rtt);
    Frame* current = frame_near(arrival);
    Frame* before = frame_near(earlier);
    bool current_fits = current && current->arrival == arrival;
    bool before_fits = before && before->arrival == earlier;
    if ((before_fits && !current_fits) || (!before_fits && !current_fits && sized_at < llid.rtt_changed)) {
      rtt = llid.previous_rtt;
      arrival = earlier;
      figures_.old_rtt_gates++;
    }
  }
  Frame* shared = frame_near(arrival);
  if (shared && shared->arrival != arrival) {
    int64_t expected_wait = wait_target_tq(shared->arrival / CYCLES_PER_TQ, rtt) - timestamp;
    fail(format("GATE for LLID %d at cycle %lld waits %lld TQ, the model expects %lld TQ for the frame at %lld with an "
                "RTT of %lld cycles",
                index, (long long)frame.sof_cycle, (long long)wait, (long long)expected_wait,
                (long long)shared->arrival, (long long)rtt));
    arrival = shared->arrival;
  }
  if (shared && shared->reserved) {
    fail(format("GATE for LLID %d at cycle %lld puts a %s grant into the reservation frame at %lld", index,
                (long long)frame.sof_cycle, kind == Kind::POLL ? "poll" : kind == Kind::REG_ACK ? "REGISTER_ACK" : "dynamic",
                (long long)shared->arrival));
    return;
  }
  // A GATE held inside its frame by a stall until after the frame started or went missing
  if (late_gates_allowed_ && !(shared && !shared->started)) {
    Outcome* outcome = nullptr;
    if (shared) {
      auto known = outcomes_.find(shared->arrival);
      if (known == outcomes_.end())
        known = outcomes_.emplace(shared->arrival, Outcome{shared->result, shared->live, shared->reserved}).first;
      outcome = &known->second;
    } else {
      int64_t reach = config_.frame_cycles() / 2;
      auto done = outcomes_.lower_bound(arrival - reach);
      if (done != outcomes_.end() && std::llabs(done->first - arrival) < reach) outcome = &done->second;
    }
    if (outcome) {
      resolve_held(index, message.epoch, kind, *outcome, now);
      if (shared) {
        shared->live = outcome->live;
        shared->members.push_back({kind, index, block_first, block_last, frame.sof_cycle, message.epoch, rtt});
      }
      return;
    }
  }
  Frame& member_frame = shared ? *shared : place_frame(arrival);
  member_frame.first_gate = std::min(member_frame.first_gate, frame.sof_cycle);

  // A member joined before its frame closed at A - frame lead, and the one that opened it asked at or after its
  // trigger. A move reaches a frame at least the move lead before its close.
  if (trigger >= 0) {
    int64_t close = member_frame.arrival - lead_cycles();
    if (block_first == 0 && close < olt(trigger) - 1)
      fail(format("frame at %lld opened for LLID %d closes at %lld, before the grant's trigger at %lld, so its lead is "
                  "short",
                  (long long)member_frame.arrival, index, (long long)close, (long long)olt(trigger)));
    if (block_first > 0 && olt(trigger) > close + 1)
      fail(format("LLID %d joined the frame at %lld after its close at %lld (trigger at %lld)", index,
                  (long long)member_frame.arrival, (long long)close, (long long)olt(trigger)));
  }
  for (const auto& other : member_frame.members)
    if (!(block_last < other.block_first || other.block_last < block_first))
      fail(format("LLID %d gets blocks %d to %d in the frame at %lld, LLID %d already has %d to %d", index, block_first,
                  block_last, (long long)member_frame.arrival, other.llid, other.block_first, other.block_last));
  member_frame.members.push_back({kind, index, block_first, block_last, frame.sof_cycle, message.epoch, rtt});
  frame_gates_[member_frame.arrival].push_back({index, timestamp, wait, frame.sof_cycle});
  int members = static_cast<int>(member_frame.members.size());
  if (members == 2) figures_.shared_frames++;
  figures_.most_members = std::max(figures_.most_members, members);
  figures_.blocks_used += block_last - block_first + 1;
  figures_.members_checked++;
  WaitRange& range = waits_[index];
  range.low = std::min(range.low, wait);
  range.high = std::max(range.high, wait);
  range.count++;

  llid.outstanding.push_back(member_frame.arrival);
  llid.last_gate = now;
  if (kind != Kind::REG_ACK && llid.outstanding.size() > 1)
    fail(format("LLID %d holds %zu grants at cycle %lld", index, llid.outstanding.size(), (long long)now));

  // A GATE held inside its frame past the frame's time: no start can come for the frame any more
  if (late_gates_allowed_ &&
      member_frame.arrival + config_.late_window_cycles + 200 < olt(now) - PCS_RX_LATENCY_CYCLES) {
    figures_.held_gates++;
    expire(member_frame, now);
    // The DBA served the pending REPORT when the frame went missing, long before we could tell
    if (llid.expected && !llid.expected->from_report && llid.expected->issued == now) llid.expected->trigger = -1;
  }
}

// The member of a GATE decoded after its frame completed takes the frame's result, as the allocator's walk gave
// it. When it is the frame's only live member, the frame's event is the one the walk raised for it.
void OfdmaModel::resolve_held(int index, uint8_t epoch, Kind kind, Outcome& outcome, Cycle now) {
  Llid& llid = llids_[index];
  figures_.held_gates++;
  llid.last_gate = now;
  bool live = llid.state != Llid::State::FREE && llid.epoch == epoch;
  if (live) counts_.llid[index][outcome.result == Result::ON_TIME ? MO_STAT_BURSTS_OK : MO_STAT_BURSTS_BAD]++;
  if (live && !outcome.live) {
    outcome.live = true;
    if (outcome.result != Result::MISSING) counts_.global[MO_COUNT_STALE_BURSTS]--;
    if (outcome.result == Result::MISSING) counts_.global[MO_COUNT_MISSING_BURSTS]++;
    if (outcome.result == Result::EARLY_LATE) early_late_++;
    if (outcome.result != Result::ON_TIME && outcome.reserved) counts_.global[MO_COUNT_DAMAGED_FIXED]++;
  }
  if (kind == Kind::FIXED || kind == Kind::REG_ACK || llid.state != Llid::State::ACTIVE) return;
  if (!in_service(llid) && llid.has_pending) {
    llid.has_pending = false;
    report_counts_.served++;
    if (issue(index, llid.pending, now, false, now)) {
      figures_.grants_from_pending++;
      llid.expected->trigger = -1;
    }
  }
}

bool OfdmaModel::fits_split(const ReportFields& report, uint8_t force, const DownstreamMpcp& message,
                            int64_t total) const {
  GrantSplit split = split_grant(report, total);
  bool same = message.bitmap == split.bitmap && message.force_report == force;
  for (int queue = 0; queue < NUM_QUEUES; queue++) same = same && message.lengths[queue] == split.lengths[queue];
  return same;
}

bool OfdmaModel::check_size(int index, const DownstreamMpcp& message, const DownstreamFrame& frame, int64_t total) {
  Llid& llid = llids_[index];
  Grant& grant = *llid.expected;
  int64_t gate_time = olt(frame.sof_cycle);
  TokenBounds bounds = tokens_.bounds(index, grant.pool_handle, grant.sla, grant.report, gate_time);
  uint8_t force = grant.force;
  int tables = grant.era;
  if (grant.era < 0) {
    // Sized near the boundary: the tables that explain the GATE are the ones the DBA used
    TokenBounds other = tokens_.bounds(index, grant.pool_handle, grant.other_sla, grant.report, gate_time);
    bool old_fits = bounds.allows(std::min<int64_t>(total, config_.trim_limit())) && message.force_report == force;
    if (!old_fits && other.allows(std::min<int64_t>(total, config_.trim_limit())) &&
        message.force_report == grant.other_force) {
      bounds = other;
      grant.sla = grant.other_sla;
      force = grant.other_force;
      tables = 1;
    } else {
      tables = 0;
    }
  }
  if (swap_boundary_ != INT64_MAX) {
    if (grant.era == 0) swap_counts_.before++;
    else if (grant.era == 1) swap_counts_.after++;
    else if (tables == 0) swap_counts_.either_old++;
    else swap_counts_.either_new++;
  }

  // A grant beyond 64 blocks arrives cut to what 64 blocks hold, and the DBA counted its full size
  int64_t limit = config_.trim_limit();
  int64_t sized = total;
  bool trimmed = false;
  if (total == limit && bounds.grant_high > limit) {
    sized = std::max(limit + 1, bounds.exact() ? bounds.grant_low : bounds.grant_high);
    trimmed = true;
  }
  bool fine = true;
  if (!bounds.allows(sized)) {
    fail(format("GATE for LLID %d at cycle %lld grants %lld bytes (%lld before the trim), beyond its tokens (%s)", index,
                (long long)frame.sof_cycle, (long long)total, (long long)sized, bounds.describe().c_str()));
    fine = false;
  }
  GrantSplit split = split_grant(grant.report, total);
  bool same = message.bitmap == split.bitmap && message.force_report == force;
  for (int queue = 0; queue < NUM_QUEUES; queue++) same = same && message.lengths[queue] == split.lengths[queue];
  if (fine && !same) {
    std::string seen, wanted;
    for (int queue = 0; queue < NUM_QUEUES; queue++) {
      seen += format(" %d", message.lengths[queue]);
      wanted += format(" %d", split.lengths[queue]);
    }
    fail(format("GATE for LLID %d at cycle %lld: bitmap %02x force %02x queues%s, expected bitmap %02x force %02x "
                "queues%s",
                index, (long long)frame.sof_cycle, message.bitmap, message.force_report, seen.c_str(), split.bitmap,
                force, wanted.c_str()));
    fine = false;
  }
  tokens_.commit(index, grant.pool_handle, grant.sla, bounds, sized, gate_time);
  if (trimmed) {
    figures_.trims++;
    figures_.refunded += sized - total;
    tokens_.refund(index, grant.sla, sized - total, olt(grant.issued), gate_time);
  }
  counts_.llid[index][MO_STAT_GRANT_BYTES] += std::min<int64_t>(sized, 0xFFFF);
  return fine;
}

// Upstream frames

void OfdmaModel::on_upstream_frame(const UpstreamFrame& frame, Cycle now) {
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
  if (type.opcode == OPCODE_REPORT)
    on_report(frame, now);
  else if (type.opcode == OPCODE_REGISTER_REQ)
    on_request(frame, now);
  else if (type.opcode == OPCODE_REGISTER_ACK)
    on_ack(frame, now);
}

// RTT update and drift check of an accepted REPORT or REGISTER_ACK; true when the alarm deregisters the LLID
bool OfdmaModel::ranging(int index, const UpstreamFrame& frame, Cycle now) {
  Llid& llid = llids_[index];
  int64_t arrival = olt(frame.sof_cycle) - PCS_RX_LATENCY_CYCLES;
  int64_t stamp = unwrap_tq(get32(frame.bytes, OFS_TIMESTAMP), arrival / CYCLES_PER_TQ);
  int64_t measured = arrival - stamp * CYCLES_PER_TQ;
  if (measured != llid.rtt) {
    llid.previous_rtt = llid.rtt;
    llid.rtt_changed = now;
  }
  llid.rtt = measured;
  if (llid.alarmed || std::llabs(llid.rtt - llid.reference_rtt) < config_.drift_threshold_cycles) return false;
  llid.alarmed = true;
  counts_.global[MO_COUNT_DRIFT_ALARMS]++;
  if (!drift_allowed_) {
    fail(format("LLID %d measures an RTT of %lld cycles against its reference of %lld, a drift the ONUs never make",
                index, (long long)llid.rtt, (long long)llid.reference_rtt));
    return false;
  }
  counts_.llid[index][MO_STAT_ERRORS]++;
  deregister(index, now, DeregCause::DRIFT);
  return true;
}

void OfdmaModel::on_request(const UpstreamFrame& frame, Cycle now) {
  if (frame.bytes[REQ_OFS_FLAGS] != REQ_FLAG_REGISTER) {
    fail(format("deregistering REGISTER_REQ at cycle %lld, which no OFDMA test sends", (long long)frame.sof_cycle));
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
  uint64_t mac = get48(frame.bytes, OFS_SA);
  // A freed LLID is held out of the pool while the window it was freed or taken in is open
  int free_llid = -1;
  for (int index = 0; index < NUM_LLIDS && free_llid < 0; index++) {
    const Llid& candidate = llids_[index];
    if (candidate.state != Llid::State::FREE) continue;
    bool pooled = reuse_llids_ ? !candidate.held || closes_ > candidate.freed_closes : candidate.epoch == 0;
    if (pooled) free_llid = index;
  }
  if (free_llid < 0) {
    counts_.global[MO_COUNT_REGISTER_REFUSALS]++;
    registers_.push_back({mac, LLID_BROADCAST, 0, REG_FLAG_REFUSE, 0, now + 4000});
    return;
  }
  Llid& llid = llids_[free_llid];
  int64_t stamp = unwrap_tq(get32(frame.bytes, OFS_TIMESTAMP), arrival / CYCLES_PER_TQ);
  uint8_t epoch = llid.epoch;
  llid = Llid();
  llid.state = Llid::State::REGISTERING;
  llid.epoch = static_cast<uint8_t>(epoch + 1);
  llid.allocated_closes = closes_;
  llid.mac = mac;
  llid.rtt = arrival - stamp * CYCLES_PER_TQ;
  llid.reference_rtt = llid.rtt;
  if (rtt_of_mac && rtt_of_mac(mac) != llid.rtt)
    fail(format("REGISTER_REQ of %012llx measures an RTT of %lld cycles, its ONU has %lld", (unsigned long long)mac,
                (long long)llid.rtt, (long long)rtt_of_mac(mac)));
  registers_.push_back({mac, free_llid, llid.epoch, REG_FLAG_ACCEPT, frame.bytes[REQ_OFS_PENDING_GRANTS], now + 4000});
}

void OfdmaModel::on_ack(const UpstreamFrame& frame, Cycle now) {
  int index = frame.llid;
  Llid& llid = llids_[index];
  if (llid.state != Llid::State::REGISTERING) {
    counts_.global[MO_COUNT_UNREGISTERED]++;
    return;
  }
  if (frame.bytes[ACK_OFS_EPOCH] != llid.epoch) {
    counts_.global[MO_COUNT_STALE_MPCPDUS]++;
    return;
  }
  llid.state = Llid::State::ACTIVE;
  const SlaEntry& sla = sla_entry(index, era(olt(frame.end_cycle)) == 1);
  tokens_.activate(index, sla, olt(frame.end_cycle));
  llid.poll_due = true;
  llid.last_gate = now;
  counts_.global[MO_COUNT_REGISTRATIONS]++;
  ranging(index, frame, now);
}

void OfdmaModel::on_report(const UpstreamFrame& frame, Cycle now) {
  int index = frame.llid;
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
  if (ranging(index, frame, now)) return;
  report_counts_.accepted++;
  if (in_service(llid)) {
    if (llid.has_pending) report_counts_.replaced++;
    report_counts_.pended++;
    llid.pending = report;
    llid.has_pending = true;
    return;
  }
  if (issue(index, report, now, true, frame.end_cycle)) {
    figures_.grants_from_reports++;
    report_counts_.granted++;
  } else {
    report_counts_.idle++;
  }
}

// The DBA looks its tables up a few cycles after the REPORT's last beat, so a REPORT that close to the boundary may
// be sized on either bank
int OfdmaModel::era(int64_t olt_time) const {
  if (swap_boundary_ == INT64_MAX || olt_time < swap_boundary_ - 200) return 0;
  return olt_time < swap_boundary_ + 200 ? -1 : 1;
}

int OfdmaModel::pending_requests() const {
  int count = 0;
  for (const auto& llid : llids_) count += llid.has_pending;
  return count;
}

bool OfdmaModel::issue(int index, const ReportFields& report, Cycle now, bool from_report, Cycle trigger) {
  Llid& llid = llids_[index];
  int tables = era(olt(trigger));
  const LlidEntry& entry = llid_entry(index, tables == 1);
  const SlaEntry& sla = sla_entry(index, tables == 1);
  bool sized_class = sla.sla_class == MO_CLASS_ASSURED || sla.sla_class == MO_CLASS_BEST_EFFORT;
  if (!entry.enable || !sized_class) return false;
  int64_t requested = requested_bytes(report);
  if (requested == 0) {
    // Whether a REPORT of zero bytes adds W to the pool is not settled, so the pool may or may not have it
    tokens_.start_sizing(index, olt(trigger), 0, sla.max_window, 0, olt(trigger) + 3000);
    return false;
  }
  int64_t give = std::max<int64_t>(0, sla.max_window - requested);
  int64_t draw = sla.sla_class == MO_CLASS_BEST_EFFORT ? std::min<int64_t>(sla.excess_cap, sla.max_window) : 0;
  Grant grant;
  grant.report = report;
  grant.sla = sla;
  grant.force = entry.force_report ? entry.force_report : 0xFF;
  grant.era = tables;
  if (tables < 0) {
    const LlidEntry& other = llid_entry(index, true);
    grant.other_sla = sla_entry(index, true);
    grant.other_force = other.force_report ? other.force_report : 0xFF;
  }
  grant.issued = now;
  grant.trigger = trigger;
  grant.from_report = from_report;
  grant.pool_handle = tokens_.start_sizing(index, olt(trigger), give, give, draw);
  grant.previous_grant = llid.last_grant;
  llid.expected = grant;
  llid.last_grant = now;
  return true;
}

// Frames at the receiver

void OfdmaModel::on_received_frame(const ReceivedFrame& frame) {
  for (const auto& member : frame.members) {
    int64_t arrival = olt(member.arrival);
    Frame* known = frame_near(arrival);
    if (!known) {
      fail(format("LLID %d sends symbols arriving at %lld, in no frame the GATEs placed", member.llid,
                  (long long)arrival));
      continue;
    }
    // A member sent after a step of its fiber delay, on a GATE made with the old RTT, is off by the step
    const Member* listed = nullptr;
    for (const auto& entry : known->members)
      if (entry.llid == member.llid && entry.block_first == member.block_first && entry.block_last == member.block_last)
        listed = &entry;
    if (!listed) {
      fail(format("LLID %d sends on blocks %d to %d in the frame at %lld, which its GATE did not give", member.llid,
                  member.block_first, member.block_last, (long long)known->arrival));
      continue;
    }
    int64_t step = member.rtt - listed->rtt;
    int error = static_cast<int>(arrival - known->arrival - step);
    if (step != 0) figures_.stepped_members++;
    figures_.arrival_error_low = std::min(figures_.arrival_error_low, error);
    figures_.arrival_error_high = std::max(figures_.arrival_error_high, error);
    if (std::abs(error) > 2)
      fail(format("LLID %d symbols arrive %d cycles from the frame time %lld%s, outside the two cycles of rounding",
                  member.llid, error, (long long)known->arrival,
                  step ? format(" less the %lld cycle step of its fiber", (long long)step).c_str() : ""));
  }
}

void OfdmaModel::on_frame_start(Cycle now) {
  int64_t arrival = olt(now) - PCS_RX_LATENCY_CYCLES;
  Frame* frame = frame_near(arrival);
  int64_t offset = frame ? arrival - frame->arrival : 0;
  // Only a step of an ONU's fiber delay makes a frame early or late
  int64_t early = drift_allowed_ ? config_.early_window_cycles : config_.on_time_tol_cycles;
  int64_t late = drift_allowed_ ? config_.late_window_cycles : config_.on_time_tol_cycles;
  if (!frame || offset < -early || offset > late) {
    fail(format("frame burst starts at %lld, %s for no frame the model placed", (long long)arrival,
                drift_allowed_ ? "in the windows" : "on time"));
    return;
  }
  if (frame->started) {
    fail(format("second burst start for the frame at %lld", (long long)frame->arrival));
    return;
  }
  complete(*frame, now, std::llabs(offset) <= config_.on_time_tol_cycles ? Result::ON_TIME : Result::EARLY_LATE);
}

void OfdmaModel::complete(Frame& frame, Cycle now, Result result) {
  bool missing = result == Result::MISSING;
  bool bad = result != Result::ON_TIME;
  frame.started = true;
  check_placement(frame);
  // A member whose LLID is registered under the member's epoch is live and counts the frame's result, in dynamic and
  // reservation frames alike. A frame with no live member raises no event, and its start counts as a stale burst.
  bool any_live = false;
  for (const auto& member : frame.members) {
    if (!live(member)) continue;
    any_live = true;
    counts_.llid[member.llid][bad ? MO_STAT_BURSTS_BAD : MO_STAT_BURSTS_OK]++;
  }
  if (bad && any_live) {
    if (missing) counts_.global[MO_COUNT_MISSING_BURSTS]++;
    else early_late_++;
    if (frame.reserved) counts_.global[MO_COUNT_DAMAGED_FIXED]++;
  }
  if (!missing && !any_live) counts_.global[MO_COUNT_STALE_BURSTS]++;
  frame.result = result;
  frame.live = any_live;
  outcomes_[frame.arrival] = {result, any_live, frame.reserved};
  while (outcomes_.size() > 4096) outcomes_.erase(outcomes_.begin());
  for (const auto& member : frame.members) {
    if (member.kind == Kind::FIXED) continue;
    Llid& llid = llids_[member.llid];
    auto position = std::find(llid.outstanding.begin(), llid.outstanding.end(), frame.arrival);
    if (position == llid.outstanding.end()) continue;
    llid.outstanding.erase(position);
    if (member.kind == Kind::REG_ACK || llid.state != Llid::State::ACTIVE) continue;
    if (!in_service(llid) && llid.has_pending) {
      llid.has_pending = false;
      report_counts_.served++;
      if (issue(member.llid, llid.pending, now, false, now)) figures_.grants_from_pending++;
    }
  }
}

void OfdmaModel::expire(Frame& frame, Cycle now) {
  bool excused = missing_allowed_;
  for (const auto& member : frame.members) excused = excused && llids_[member.llid].state != Llid::State::ACTIVE;
  bool silent = true;
  for (const auto& member : frame.members) silent = silent && (!live(member) || llids_[member.llid].missing_allowed);
  excused = excused || silent;
  if (!excused) fail(format("no burst start for the %s frame at %lld", frame.reserved ? "reservation" : "dynamic",
                            (long long)frame.arrival));
  complete(frame, now, Result::MISSING);
}

void OfdmaModel::on_receiver_burst(const ReceiverBurst& burst) {
  int64_t arrival = olt(burst.start_cycle) - PCS_RX_LATENCY_CYCLES;
  for (auto& window : windows_)
    if (window.open <= arrival && arrival < window.close && (burst.bad_frames > 0 || burst.good_frames == 0))
      window.collision = true;
}

void OfdmaModel::close_windows(int64_t before) {
  while (!windows_.empty() && windows_.front().close <= before) {
    if (windows_.front().collision) {
      counts_.global[MO_COUNT_COLLISIONS]++;
      exponent_ = std::min<int>(exponent_ + 1, config_.disc_max_exponent);
    } else {
      exponent_ = std::max(exponent_ - 1, 0);
    }
    windows_.pop_front();
    closes_++;
  }
}

void OfdmaModel::tick(Cycle now) {
  if ((now & 63) != 0) return;
  int64_t olt_now = olt(now);
  while (!windows_.empty() && windows_.front().close + 400 < olt_now) close_windows(windows_.front().close);

  for (auto& entry : frames_) {
    Frame& frame = entry.second;
    if (frame.started || frame.arrival + config_.late_window_cycles + 200 >= olt_now - PCS_RX_LATENCY_CYCLES) continue;
    expire(frame, now);
  }
  while (frames_.size() > 64 && frames_.begin()->second.started) frames_.erase(frames_.begin());
  while (frame_gates_.size() > 4096) frame_gates_.erase(frame_gates_.begin());

  for (int index = 0; index < NUM_LLIDS; index++) {
    Llid& llid = llids_[index];
    if (llid.expected && now - llid.expected->issued > gate_timeout_ + (latency_adds_data_ ? MAX_FRAME_CYCLES + 100 : 0)) {
      // A moved GATE found late again is dropped, and its completion serves the pending request
      if (moves_allowed_) {
        figures_.dropped++;
        llid.expected.reset();
        if (llid.has_pending && llid.outstanding.empty()) {
          llid.has_pending = false;
          if (issue(index, llid.pending, now, false, now)) figures_.grants_from_pending++;
        }
        continue;
      }
      fail(format("no GATE for LLID %d within %d cycles of its grant (sized at cycle %lld)", index, gate_timeout_,
                  (long long)llid.expected->issued));
      llid.expected.reset();
    }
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
      Cycle interval = static_cast<Cycle>(config_.llid[index].service_interval) * 64 * CYCLES_PER_TQ;
      if (now - llid.last_gate > interval)
        fail(format("LLID %d not granted for %lld cycles, service interval %lld", index,
                    (long long)(now - llid.last_gate), (long long)interval));
    }
  }
}

void OfdmaModel::finish(Cycle now) { close_windows(olt(now)); }

}  // namespace tb
