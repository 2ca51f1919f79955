#include "ofdma_onu.h"

#include <algorithm>

#include "crc32.h"

namespace tb {

namespace {

// Arrivals of two members of one frame differ by at most four cycles when both are within two of the frame. A member
// sent after a delay step of its fiber, on a GATE made with the old RTT, arrives late by the step as well.
constexpr Cycle MEMBER_SPREAD = 40;
// Room left at the end of a member's share, for a neighbour that arrives up to four cycles earlier
constexpr Cycle WINDOW_SLACK = 5;

int round_up4(int value) { return (value + 3) & ~3; }

}  // namespace

// Receiver

void OfdmaUpstream::add_member(const MemberSymbols& member, Cycle now) {
  if (member.arrival + PCS_RX_LATENCY_CYCLES <= now + 3) {
    fail(format("ONU %d sent its symbols too late for the receiver (arrival %lld, now %lld)", member.onu,
                (long long)member.arrival, (long long)now));
    return;
  }
  for (auto& frame : frames_)
    if (std::llabs(frame.members.front().arrival - member.arrival) <= MEMBER_SPREAD) {
      frame.members.push_back(member);
      return;
    }
  ReceivedFrame frame;
  frame.members.push_back(member);
  auto position = std::upper_bound(frames_.begin(), frames_.end(), frame, [](const ReceivedFrame& a, const ReceivedFrame& b) {
    return a.members.front().arrival < b.members.front().arrival;
  });
  frames_.insert(position, frame);
}

void OfdmaUpstream::tick(Cycle now) {
  while (!frames_.empty()) {
    Cycle first = INT64_MAX;
    for (const auto& member : frames_.front().members) first = std::min(first, member.arrival);
    if (first + PCS_RX_LATENCY_CYCLES - now > 3) break;
    ReceivedFrame frame = frames_.front();
    frames_.pop_front();
    frame.port_start = first + PCS_RX_LATENCY_CYCLES;
    deliver(frame, now);
  }
}

void OfdmaUpstream::deliver(ReceivedFrame& frame, Cycle now) {
  std::sort(frame.members.begin(), frame.members.end(),
            [](const MemberSymbols& a, const MemberSymbols& b) { return a.block_first < b.block_first; });

  // Block ranges of the members that sent
  int next_block = 0;
  bool hole = false;
  for (const auto& member : frame.members) {
    if (member.block_first < next_block)
      fail(format("frame at port cycle %lld: ONU %d sends on blocks %d to %d, which another member already uses",
                  (long long)frame.port_start, member.onu, member.block_first, member.block_last));
    if (member.block_first > next_block) hole = true;
    next_block = member.block_last + 1;
  }
  if (hole) holes_++;

  UpstreamBurst burst;
  burst.onu = FRAME_BURST;
  burst.start = frame.port_start;
  burst.laser_end = frame.port_start;
  for (const auto& member : frame.members) {
    burst.laser_end = std::max(burst.laser_end, member.window_end);
    for (const auto& item : member.frames) burst.frames.push_back(item);
  }
  std::sort(burst.frames.begin(), burst.frames.end(), [](const PortFrame& a, const PortFrame& b) { return a.sof < b.sof; });
  Cycle end = frame.port_start;
  for (const auto& item : burst.frames) {
    if (item.sof < end)
      fail(format("frame at port cycle %lld: two members' frames meet at us_in at cycle %lld", (long long)frame.port_start,
                  (long long)item.sof));
    end = item.sof + item.delivered();
  }
  burst.end = std::max(end, frame.port_start + 1);
  burst.laser_end = std::max(burst.laser_end, burst.end);
  delivered_++;
  if (on_frame) on_frame(frame);
  pcs_.add_burst(burst, now);
}

// ONU

OfdmaOnu::OfdmaOnu(int index, const OfdmaOnuSettings& settings, const OfdmaConfig& config, Rng& rng,
                   OfdmaUpstream& upstream)
    : OnuBase(index, 0x02005F000000ull | static_cast<uint64_t>(index + 1), settings.rtt_cycles / 2,
              settings.rtt_cycles - settings.rtt_cycles / 2, config, rng),
      settings_(settings),
      config_(config),
      upstream_(upstream) {
  load_ = settings.load_bytes_per_cycle;
  queue_limit_bytes_ = settings.queue_limit_bytes;
  pending_depth_ = settings.pending_depth;
  discovery_enabled_ = false;
}

void OfdmaOnu::set_load(double bytes_per_cycle, Cycle now) {
  load_ = bytes_per_cycle;
  for (auto& next : next_arrival_) next = 0;
  arrivals(now);
}

void OfdmaOnu::deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq) {
  Received received;
  received.arrive_sof = frame.sof_cycle + CYCLES_PER_TQ * PCS_TX_LATENCY_TQ + down_cycles_;
  int low = CYCLES_PER_TQ * std::max(4, settings_.processing_tq - settings_.jitter_tq);
  int high = CYCLES_PER_TQ * (settings_.processing_tq + settings_.jitter_tq);
  received.process_at = received.arrive_sof + rng_.range(low, high);
  if (!received_.empty()) received.process_at = std::max(received.process_at, received_.back().process_at);
  received.frame = frame;
  received.message = message;
  received.reference_tq = reference_tq;
  received_.push_back(received);
}

void OfdmaOnu::transmit_due(Cycle now) {
  while (!grants_.empty() && grants_.front().transmit_at <= now) {
    Grant grant = grants_.front();
    grants_.erase(grants_.begin());
    if (grant.transmit_at < now) {
      fail(format("ONU %d missed its start time at cycle %lld", index_, (long long)grant.transmit_at));
      continue;
    }
    if (!mute_) transmit(grant, now);
  }
}

void OfdmaOnu::on_discovery_gate(const DownstreamMpcp& message, Cycle now) {
  if (state_ != State::UNREGISTERED || !discovery_enabled_) return;
  if (windows_to_skip_ > 0) {
    windows_to_skip_--;
    return;
  }
  int64_t local_tq = (now + offset_) / CYCLES_PER_TQ;
  int64_t start = unwrap_tq(message.start, local_tq);
  int spread = std::max(0, static_cast<int>(message.random_range) - config_.burst_tq(0));
  request_tq_ = start + rng_.range(0, spread);

  // A discovery GATE that reaches the ONU after its window opens is answered later in the range or not at all
  int64_t ready_tq = local_tq + 1;
  if (request_tq_ < ready_tq) {
    if (ready_tq > start + spread) {
      windows_missed_++;
      return;
    }
    request_tq_ = rng_.range(ready_tq, start + spread);
  }
  if (request_filter_) {
    int64_t low = std::max(start, ready_tq);
    int64_t span = start + spread - low;
    int64_t drawn = rng_.range(0, span);
    bool found = false;
    for (int64_t step = 0; step <= span && !found; step++) {
      request_tq_ = low + (drawn + step) % (span + 1);
      found = request_filter_(request_tq_ * CYCLES_PER_TQ - offset_ + up_cycles_, CYCLES_PER_TQ * config_.burst_tq(0));
    }
    if (!found) return;
  }
  request_pending_ = true;
  state_ = State::REQUESTED;
  attempts_++;
}

void OfdmaOnu::on_gate(const Received& received, Cycle now) {
  const DownstreamMpcp& message = received.message;
  int64_t timestamp = unwrap_tq(message.timestamp, (received.arrive_sof + offset_) / CYCLES_PER_TQ);
  int64_t wait = static_cast<int32_t>(message.start);
  if (wait < config_.wait_minimum_tq())
    fail(format("ONU %d: GATE for LLID %d waits %lld TQ, below the processing margin plus equalization margin of %d TQ",
                index_, llid_, (long long)wait, config_.wait_minimum_tq()));

  Grant grant;
  grant.start_tq = timestamp + wait;
  grant.block_first = received.frame.bytes[48];
  grant.block_last = received.frame.bytes[49];
  grant.force_report = message.force_report;
  for (int queue = 0; queue < NUM_QUEUES; queue++) grant.lengths[queue] = message.lengths[queue];
  grant.ack_grant = state_ == State::REGISTERED;
  grant.transmit_at = grant.start_tq * CYCLES_PER_TQ - offset_;

  Cycle slack = grant.transmit_at - now;
  // The frame left in time, but a stall inside it kept the GATE from the ONU until after its start time
  if (slack < 0 && ignore_held_ && received.frame.eof_cycle - received.frame.sof_cycle >= MPCPDU_BEATS) {
    gates_ignored_++;
    return;
  }
  shortest_slack_ = std::min(shortest_slack_, slack);
  if (slack < 0) {
    fail(format("ONU %d: GATE for LLID %d processed %lld cycles after its start time (wait %lld TQ)", index_, llid_,
                (long long)-slack, (long long)wait));
    return;
  }
  if (grant.block_last < grant.block_first || grant.block_last >= OFDMA_BLOCKS) {
    fail(format("ONU %d: GATE for LLID %d gives blocks %d to %d", index_, llid_, grant.block_first, grant.block_last));
    return;
  }
  if (static_cast<int>(grants_.size()) >= pending_depth_)
    fail(format("ONU %d: GATE received with %zu grants pending, more than the %d declared", index_, grants_.size(),
                pending_depth_));
  if (grant.ack_grant) state_ = State::ACTIVE;
  auto position = std::upper_bound(grants_.begin(), grants_.end(), grant,
                                   [](const Grant& a, const Grant& b) { return a.transmit_at < b.transmit_at; });
  grants_.insert(position, grant);
}

void OfdmaOnu::transmit(const Grant& grant, Cycle now) {
  MemberSymbols member;
  member.onu = index_;
  member.llid = static_cast<uint16_t>(llid_);
  member.start_tq = grant.start_tq;
  member.arrival = now + up_cycles_;
  member.block_first = grant.block_first;
  member.block_last = grant.block_last;
  int blocks = grant.block_last - grant.block_first + 1;
  Cycle share = static_cast<Cycle>(CYCLES_PER_TQ) * config_.block_tq();
  Cycle window_start = member.arrival + PCS_RX_LATENCY_CYCLES + grant.block_first * share;
  member.window_end = window_start + blocks * share;
  member.rtt = rtt_cycles();
  uint32_t first_tq = static_cast<uint32_t>(grant.start_tq + grant.block_first * config_.block_tq());
  uint16_t sideband = static_cast<uint16_t>(llid_);
  frames_sent_++;

  PortFrame first;
  first.sof = window_start;
  first.llid = sideband;
  if (grant.ack_grant) {
    first.bytes = encode_register_ack(mac_, first_tq, ACK_FLAG_ACK, epoch_, sideband, sync_time_);
    member.frames.push_back(first);
    upstream_.add_member(member, now);
    return;
  }

  // Whole frames from each granted queue, within the member's bytes and its share of the port
  arrivals(now);
  int64_t room = static_cast<int64_t>(blocks) * config_.block_bytes() - REPORT_WIRE_BYTES;
  Cycle cursor = window_start + REPORT_WIRE_BYTES / 4;
  std::vector<std::pair<int, Cycle>> sending;
  bool carries_data = !report_flood_ && injected_.empty();
  for (int queue = 0; queue < NUM_QUEUES && carries_data; queue++) {
    int budget = grant.lengths[queue];
    while (!queues_[queue].empty()) {
      int length = queues_[queue].front();
      int wire = round_up4(length + FRAME_GAP_BYTES);
      if (wire > budget || wire > room || cursor + beats_of(length) > member.window_end - WINDOW_SLACK) break;
      budget -= wire;
      room -= wire;
      queues_[queue].pop_front();
      queue_bytes_[queue] -= length + FRAME_GAP_BYTES;
      sending.push_back({length, cursor});
      cursor += wire / 4;
    }
  }

  ReportFields report;
  report.epoch = epoch_;
  report.bitmap = grant.force_report;
  for (int queue = 0; queue < NUM_QUEUES; queue++) {
    int64_t bytes = std::min<int64_t>(queue_bytes_[queue], 0xFFFF);
    if (bytes > 0) report.bitmap |= static_cast<uint8_t>(1u << queue);
    report.lengths[queue] = static_cast<uint16_t>(bytes);
  }
  report.count = static_cast<uint8_t>(popcount8(report.bitmap));
  first.bytes = encode_report(mac_, first_tq, report);
  member.frames.push_back(first);
  reports_sent_++;

  for (const auto& item : sending) {
    PortFrame frame;
    frame.sof = item.second;
    frame.llid = sideband;
    frame.bytes = make_payload(rng_, item.first, 0x020000000001ull, mac_, 0x0800);
    member.frames.push_back(frame);
  }

  // Extra REPORTs on TQ edges of the member's share, stamped with the ONU time at which they leave
  auto add_report = [&](Cycle at) {
    PortFrame frame;
    frame.sof = at;
    frame.llid = sideband;
    frame.bytes = encode_report(mac_, static_cast<uint32_t>(first_tq + (at - window_start) / CYCLES_PER_TQ), report);
    member.frames.push_back(frame);
    reports_sent_++;
  };
  if (two_reports_ && !sending.empty()) {
    Cycle at = window_start + ceil_div(cursor - window_start, CYCLES_PER_TQ) * CYCLES_PER_TQ;
    if (at + MPCPDU_BEATS <= member.window_end - WINDOW_SLACK) add_report(at);
  }
  const Cycle spacing = 4 * CYCLES_PER_TQ;
  for (Cycle at = window_start + spacing; report_flood_ && at + MPCPDU_BEATS <= member.window_end - WINDOW_SLACK;
       at += spacing)
    add_report(at);

  // Injected frames on TQ edges after the REPORT, and those that do not fit wait for the next member
  while (!injected_.empty()) {
    const InjectedFrame& extra = injected_.front();
    Cycle at = window_start + ceil_div(cursor - window_start, CYCLES_PER_TQ) * CYCLES_PER_TQ;
    int beats = extra.cut_beats >= 0 ? extra.cut_beats : beats_of(static_cast<int>(extra.bytes.size()));
    if (at + beats > member.window_end - WINDOW_SLACK) break;
    PortFrame frame;
    frame.sof = at;
    frame.llid = extra.llid;
    frame.bytes = extra.bytes;
    frame.cut_beats = extra.cut_beats;
    member.frames.push_back(frame);
    cursor = at + (extra.cut_beats >= 0 ? extra.cut_beats
                                         : beats_of(static_cast<int>(extra.bytes.size()) + FRAME_GAP_BYTES));
    injected_.pop_front();
  }
  upstream_.add_member(member, now);
}

// Population

OfdmaOnu& OfdmaOnuPopulation::add(const OfdmaOnuSettings& settings) {
  onus_.push_back(std::make_unique<OfdmaOnu>(static_cast<int>(onus_.size()), settings, config_, rng_, upstream_));
  return *onus_.back();
}

void OfdmaOnuPopulation::deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq) {
  for (auto& onu : onus_) onu->deliver(frame, message, reference_tq);
}

void OfdmaOnuPopulation::tick(Cycle now) {
  for (auto& onu : onus_) onu->tick(now);
}

void OfdmaOnuPopulation::reset() {
  for (auto& onu : onus_) onu->reset();
}

OfdmaOnu* OfdmaOnuPopulation::by_mac(uint64_t mac) {
  for (auto& onu : onus_)
    if (onu->mac() == mac) return onu.get();
  return nullptr;
}

OfdmaOnu* OfdmaOnuPopulation::by_llid(int llid) {
  for (auto& onu : onus_)
    if (onu->llid() == llid && onu->state() != OfdmaOnu::State::UNREGISTERED) return onu.get();
  return nullptr;
}

bool OfdmaOnuPopulation::all_active() const {
  for (const auto& onu : onus_)
    if (onu->state() != OfdmaOnu::State::ACTIVE) return false;
  return true;
}

}  // namespace tb
