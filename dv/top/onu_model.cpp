#include "onu_model.h"

#include <algorithm>
#include <cmath>

#include "crc32.h"

namespace tb {

namespace {

constexpr double FIBER_NS_PER_KM = 4900.0;
constexpr double CYCLE_NS = 3.2;

int round_up4(int value) { return (value + 3) & ~3; }

double one_way_cycles(const OnuSettings& settings) { return settings.distance_km * FIBER_NS_PER_KM / CYCLE_NS; }

}  // namespace

// The upstream wavelength is a little slower than the downstream one
Onu::Onu(int index, const OnuSettings& settings, const OltConfig& config, Rng& rng, PcsUpstreamSource& upstream)
    : OnuBase(index, 0x02005E000000ull | static_cast<uint64_t>(index + 1),
              static_cast<Cycle>(std::llround(one_way_cycles(settings))),
              static_cast<Cycle>(std::llround(one_way_cycles(settings) * 1.0002)), config, rng),
      settings_(settings),
      config_(config),
      upstream_(upstream) {
  load_ = settings.load_bytes_per_cycle;
  queue_limit_bytes_ = settings.queue_limit_bytes;
  frame_bytes_ = settings.frame_bytes;
  pending_depth_ = settings.pending_depth;
}

void Onu::reset() {
  clear_registration();
  injected_.clear();
}

void Onu::deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq) {
  Received received;
  received.arrive_sof = frame.sof_cycle + CYCLES_PER_TQ * PCS_TX_LATENCY_TQ + down_cycles_;
  Cycle arrive_end = received.arrive_sof + MPCPDU_BEATS - 1;
  int longest = CYCLES_PER_TQ * config_.proc_margin_tq - MPCPDU_BEATS - 5;
  int jitter = static_cast<int>(rng_.range(longest * 3 / 10, longest));
  received.process_at = arrive_end + 1 + jitter;
  if (!received_.empty()) received.process_at = std::max(received.process_at, received_.back().process_at);
  received.frame = frame;
  received.message = message;
  received.reference_tq = reference_tq;
  received_.push_back(received);
}

void Onu::transmit_due(Cycle now) {
  while (!grants_.empty() && grants_.front().transmit_at <= now) {
    Grant grant = grants_.front();
    grants_.erase(grants_.begin());
    if (grant.transmit_at < now) {
      fail(format("ONU %d missed its grant at cycle %lld", index_, (long long)grant.transmit_at));
      continue;
    }
    transmit_grant(grant, now);
  }
}

void Onu::on_discovery_gate(const DownstreamMpcp& message, Cycle now) {
  if (state_ != State::UNREGISTERED || !discovery_enabled_) return;
  if (windows_to_skip_ > 0) {
    windows_to_skip_--;
    return;
  }
  int64_t local_tq = (now + offset_) / CYCLES_PER_TQ;
  int64_t start = unwrap_tq(message.start, local_tq);
  int request_tq = config_.burst_tq(0);
  int spread = std::max(0, static_cast<int>(message.random_range) - request_tq);
  request_tq_ = start + rng_.range(0, spread);
  if (request_filter_) {
    // From the drawn delay on, the first one the filter takes, or no request in this window
    int64_t drawn = request_tq_ - start;
    bool found = false;
    for (int64_t step = 0; step <= spread && !found; step++) {
      request_tq_ = start + (drawn + step) % (spread + 1);
      found = request_filter_(request_tq_ * CYCLES_PER_TQ - offset_ + up_cycles_, CYCLES_PER_TQ * config_.burst_tq(0));
    }
    if (!found) return;
  }
  if (request_tq_ * CYCLES_PER_TQ - offset_ <= now) {
    fail(format("ONU %d: discovery window start has passed when the discovery GATE is processed", index_));
    return;
  }
  request_pending_ = true;
  state_ = State::REQUESTED;
  attempts_++;
}

void Onu::on_gate(const Received& received, Cycle now) {
  const DownstreamMpcp& message = received.message;
  int64_t local_tq = (now + offset_) / CYCLES_PER_TQ;
  int64_t timestamp = unwrap_tq(message.timestamp, local_tq);
  int64_t start = unwrap_tq(message.start, timestamp);
  if (start - timestamp < config_.proc_margin_tq)
    fail(format("ONU %d: GATE for LLID %d arrived %lld TQ before its start, the processing margin is %d TQ", index_,
                llid_, (long long)(start - timestamp), config_.proc_margin_tq));
  if (static_cast<int>(grants_.size()) >= pending_depth_)
    fail(format("ONU %d: GATE received with %zu grants pending, more than the %d declared", index_, grants_.size(),
                pending_depth_));

  Grant grant;
  grant.start_tq = start;
  grant.length_tq = message.length_tq;
  grant.bitmap = message.bitmap;
  grant.force_report = message.force_report;
  for (int queue = 0; queue < NUM_QUEUES; queue++) grant.lengths[queue] = message.lengths[queue];
  grant.ack_grant = state_ == State::REGISTERED;
  grant.transmit_at = start * CYCLES_PER_TQ - offset_;
  // A GATE whose frame the PCS held past the start time left in time but is of no use, and the burst goes missing
  if (grant.transmit_at <= now && received.frame.eof_cycle - received.frame.sof_cycle >= MPCPDU_BEATS) {
    gates_ignored_++;
    return;
  }
  if (grant.ack_grant) state_ = State::ACTIVE;
  if (grant.transmit_at <= now) {
    fail(format("ONU %d: GATE processed after its start time", index_));
    return;
  }
  auto position = std::upper_bound(grants_.begin(), grants_.end(), grant,
                                   [](const Grant& a, const Grant& b) { return a.transmit_at < b.transmit_at; });
  grants_.insert(position, grant);
}

void Onu::transmit_grant(const Grant& grant, Cycle now) {
  UpstreamBurst burst;
  burst.onu = index_;
  burst.llid = static_cast<uint16_t>(llid_);
  burst.epoch = epoch_;
  burst.start = now + up_cycles_ + PCS_RX_LATENCY_CYCLES;
  burst.rtt = rtt_cycles();
  burst.laser_end = burst.start + CYCLES_PER_TQ * grant.length_tq;
  Cycle data_start = burst.start + CYCLES_PER_TQ * (config_.laser_on_tq + config_.sync_tq);
  Cycle capacity_end = burst.laser_end - CYCLES_PER_TQ * config_.laser_off_tq;
  uint32_t first_tq = static_cast<uint32_t>(grant.start_tq + config_.laser_on_tq + config_.sync_tq);
  uint16_t sideband = static_cast<uint16_t>(llid_);

  if (grant.ack_grant) {
    PortFrame ack;
    ack.sof = data_start;
    ack.llid = sideband;
    ack.bytes = encode_register_ack(mac_, first_tq, ack_flag_, epoch_, sideband, sync_time_);
    burst.frames.push_back(ack);
    burst.end = ack.sof + MPCPDU_BEATS;
    upstream_.add_burst(burst, now);
    bursts_sent_++;
    return;
  }

  // Data by queue within each queue's grant, whole frames only
  arrivals(now);
  struct Sending {
    int queue;
    int length;
  };
  std::vector<Sending> sending;
  for (int queue = 0; queue < NUM_QUEUES && !settings_.report_flood; queue++) {
    int budget = grant.lengths[queue];
    while (!queues_[queue].empty() && round_up4(queues_[queue].front() + FRAME_GAP_BYTES) <= budget) {
      int length = queues_[queue].front();
      budget -= round_up4(length + FRAME_GAP_BYTES);
      queues_[queue].pop_front();
      queue_bytes_[queue] -= length + FRAME_GAP_BYTES;
      sending.push_back({queue, length});
    }
  }

  // Extra MPCPDUs go after the data, each on a TQ edge of the ONU clock
  std::vector<InjectedFrame> extras(injected_.begin(), injected_.end());
  injected_.clear();
  // A deregistering REGISTER_REQ rides behind the data, stamped like a second REPORT
  int deregister_request = -1;
  if (deregister_next_) {
    deregister_next_ = false;
    deregister_request = static_cast<int>(extras.size());
    extras.push_back({encode_register_req(mac_, 0, REQ_FLAG_DEREGISTER, 0, epoch_), sideband, -1});
  }
  // The second REPORT goes only into a grant that carries data
  int second_reports = settings_.two_reports && !sending.empty() ? 1 : 0;

  auto layout_end = [&](const std::vector<Sending>& list) {
    Cycle cursor = data_start + MPCPDU_BEATS + 5;
    for (const auto& item : list) cursor += (item.length + FRAME_GAP_BYTES + 3) / 4;
    Cycle last = cursor - 1;
    for (int extra = 0; extra < static_cast<int>(extras.size()) + second_reports; extra++) {
      cursor = data_start + ceil_div(cursor - data_start, CYCLES_PER_TQ) * CYCLES_PER_TQ;
      int bytes = extra < static_cast<int>(extras.size()) ? static_cast<int>(extras[extra].bytes.size()) : MPCPDU_BYTES;
      int beats = extra < static_cast<int>(extras.size()) && extras[extra].cut_beats >= 0 ? extras[extra].cut_beats
                                                                                         : beats_of(bytes);
      last = cursor + beats - 1;
      cursor += beats < beats_of(bytes) ? beats : beats_of(bytes + FRAME_GAP_BYTES);
    }
    return last;
  };
  while (!sending.empty() && layout_end(sending) >= capacity_end) {
    Sending item = sending.back();
    sending.pop_back();
    queues_[item.queue].push_front(item.length);
    queue_bytes_[item.queue] += item.length + FRAME_GAP_BYTES;
  }
  if (second_reports && layout_end(sending) >= capacity_end) second_reports = 0;
  while (!extras.empty() && layout_end(sending) >= capacity_end) {
    if (static_cast<int>(extras.size()) - 1 == deregister_request) {
      deregister_next_ = true;
      deregister_request = -1;
    } else {
      injected_.push_front(extras.back());
    }
    extras.pop_back();
  }
  if (layout_end(sending) >= capacity_end)
    fail(format("ONU %d: burst contents do not fit the %d TQ grant", index_, grant.length_tq));

  // REPORT of what is left after this burst
  ReportFields report;
  report.epoch = epoch_;
  report.bitmap = grant.force_report;
  for (int queue = 0; queue < NUM_QUEUES; queue++) {
    int64_t bytes = std::min<int64_t>(queue_bytes_[queue], 0xFFFF);
    if (bytes > 0) report.bitmap |= static_cast<uint8_t>(1u << queue);
    report.lengths[queue] = static_cast<uint16_t>(bytes);
  }
  report.count = static_cast<uint8_t>(popcount8(report.bitmap));
  if (settings_.random_reports > 0 && rng_.chance(settings_.random_reports)) {
    report.bitmap = static_cast<uint8_t>(rng_.range(0, 255));
    bool empty = rng_.chance(0.25);
    for (int queue = 0; queue < NUM_QUEUES; queue++) {
      bool reported = (report.bitmap >> queue & 1) && !empty && !rng_.chance(0.3);
      report.lengths[queue] = reported ? static_cast<uint16_t>(rng_.range(64, 6000)) : 0;
    }
    report.count = static_cast<uint8_t>(popcount8(report.bitmap));
  }

  if (!silent_) {
    PortFrame first;
    first.sof = data_start;
    first.llid = sideband;
    first.bytes = encode_report(mac_, first_tq, report);
    burst.frames.push_back(first);
    reports_sent_++;
  }

  Cycle cursor = data_start + MPCPDU_BEATS + 5;
  for (const auto& item : sending) {
    PortFrame frame;
    frame.sof = cursor;
    frame.llid = sideband;
    frame.bytes = make_payload(rng_, item.length, 0x020000000001ull, mac_, 0x0800);
    burst.frames.push_back(frame);
    cursor += (item.length + FRAME_GAP_BYTES + 3) / 4;
  }
  Cycle last_beat = cursor - 1;
  for (int extra = 0; extra < static_cast<int>(extras.size()) + second_reports; extra++) {
    cursor = data_start + ceil_div(cursor - data_start, CYCLES_PER_TQ) * CYCLES_PER_TQ;
    PortFrame frame;
    frame.sof = cursor;
    if (extra == deregister_request) {
      frame.bytes = extras[extra].bytes;
      frame.bytes.resize(OFS_FCS);
      put32(frame.bytes, OFS_TIMESTAMP, static_cast<uint32_t>(grant.start_tq + (cursor - burst.start) / CYCLES_PER_TQ));
      append_fcs(frame.bytes);
      frame.llid = sideband;
    } else if (extra < static_cast<int>(extras.size())) {
      frame.bytes = extras[extra].bytes;
      frame.llid = extras[extra].llid;
      frame.cut_beats = extras[extra].cut_beats;
    } else {
      uint32_t timestamp = static_cast<uint32_t>(grant.start_tq + (cursor - burst.start) / CYCLES_PER_TQ);
      frame.bytes = encode_report(mac_, timestamp, report);
      frame.llid = sideband;
      reports_sent_++;
    }
    last_beat = cursor + frame.delivered() - 1;
    if (frame.cut_beats >= 0)
      cursor += frame.cut_beats;
    else
      cursor += beats_of(static_cast<int>(frame.bytes.size()) + FRAME_GAP_BYTES);
    burst.frames.push_back(frame);
  }
  // The flood repeats the first REPORT on every TQ edge of its spacing up to the end of the grant
  const Cycle spacing = settings_.flood_spacing_tq * CYCLES_PER_TQ;
  for (Cycle cursor = data_start + spacing; settings_.report_flood && !silent_ && cursor + MPCPDU_BEATS <= capacity_end;
       cursor += spacing) {
    PortFrame frame;
    frame.sof = cursor;
    frame.llid = sideband;
    frame.bytes = encode_report(mac_, static_cast<uint32_t>(first_tq + (cursor - data_start) / CYCLES_PER_TQ), report);
    burst.frames.push_back(frame);
    reports_sent_++;
    last_beat = cursor + MPCPDU_BEATS - 1;
  }
  burst.end = last_beat + 1;
  upstream_.add_burst(burst, now);
  bursts_sent_++;
}

Onu& OnuPopulation::add(const OnuSettings& settings) {
  onus_.push_back(std::make_unique<Onu>(static_cast<int>(onus_.size()), settings, config_, rng_, upstream_));
  return *onus_.back();
}

void OnuPopulation::deliver(const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t reference_tq) {
  for (auto& onu : onus_) onu->deliver(frame, message, reference_tq);
}

void OnuPopulation::tick(Cycle now) {
  for (auto& onu : onus_) onu->tick(now);
}

void OnuPopulation::reset() {
  for (auto& onu : onus_) onu->reset();
}

Onu* OnuPopulation::by_mac(uint64_t mac) {
  for (auto& onu : onus_)
    if (onu->mac() == mac) return onu.get();
  return nullptr;
}

bool OnuPopulation::all_active() const {
  for (const auto& onu : onus_)
    if (onu->state() != Onu::State::ACTIVE) return false;
  return true;
}

}  // namespace tb
