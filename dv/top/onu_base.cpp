#include "onu_base.h"

#include <algorithm>

namespace tb {

namespace {

constexpr double BATCH_FRAMES = 3.0;
constexpr double MEAN_WIRE_BYTES = 534.0;

}  // namespace

OnuBase::OnuBase(int index, uint64_t mac, Cycle down_cycles, Cycle up_cycles, const OltConfig& config, Rng& rng)
    : index_(index), base_config_(config), rng_(rng), mac_(mac), down_cycles_(down_cycles), up_cycles_(up_cycles) {}

void OnuBase::flush_queues() {
  for (int queue = 0; queue < NUM_QUEUES; queue++) {
    queues_[queue].clear();
    queue_bytes_[queue] = 0;
  }
}

void OnuBase::add_frames(int queue, int length, int count) {
  for (int frame = 0; frame < count && queue_bytes_[queue] + length + FRAME_GAP_BYTES <= queue_limit_bytes_; frame++) {
    queues_[queue].push_back(length);
    queue_bytes_[queue] += length + FRAME_GAP_BYTES;
  }
}

void OnuBase::clear_registration() {
  state_ = State::UNREGISTERED;
  clock_valid_ = false;
  llid_ = -1;
  failures_ = 0;
  windows_to_skip_ = 0;
  request_pending_ = false;
  received_.clear();
  drop_grants();
  flush_queues();
  for (auto& next : next_arrival_) next = 0;
}

void OnuBase::tick(Cycle now) {
  while (!received_.empty() && received_.front().process_at <= now) {
    Received received = received_.front();
    received_.pop_front();
    process(received, now);
  }

  transmit_due(now);

  if (request_pending_ && request_tq_ * CYCLES_PER_TQ - offset_ <= now) {
    request_pending_ = false;
    transmit_request(now);
  }

  // No REGISTER for our request: back off for a few windows
  if (state_ == State::REQUESTED && !request_pending_ &&
      now > request_port_cycle_ + 6000 + down_cycles_ + CYCLES_PER_TQ * PCS_TX_LATENCY_TQ &&
      !register_on_its_way(now)) {
    failures_++;
    int spread = 1 << std::min(failures_, 3);
    windows_to_skip_ = static_cast<int>(rng_.range(0, spread - 1));
    state_ = State::UNREGISTERED;
  }
}

bool OnuBase::register_on_its_way(Cycle now) const {
  for (const auto& received : received_)
    if (received.arrive_sof <= now && received.message.opcode == OPCODE_REGISTER &&
        received.message.destination == mac_)
      return true;
  return false;
}

void OnuBase::process(const Received& received, Cycle now) {
  const DownstreamMpcp& message = received.message;
  int64_t reference = clock_valid_ ? (received.arrive_sof + offset_) / CYCLES_PER_TQ : received.reference_tq;
  int64_t timestamp = unwrap_tq(message.timestamp, reference);
  int64_t offset = timestamp * CYCLES_PER_TQ - received.arrive_sof;
  if (clock_valid_ && offset != offset_)
    fail(format("ONU %d: timestamp of the frame sent at cycle %lld moves its clock by %lld cycles", index_,
                (long long)received.frame.sof_cycle, (long long)(offset - offset_)));
  offset_ = offset;
  clock_valid_ = true;

  if (message.opcode == OPCODE_GATE && message.discovery()) {
    on_discovery_gate(message, now);
  } else if (message.opcode == OPCODE_GATE) {
    if (received.frame.llid != llid_ || message.epoch != epoch_ ||
        (state_ != State::REGISTERED && state_ != State::ACTIVE)) {
      gates_ignored_++;
      return;
    }
    on_gate(received, now);
  } else if (message.opcode == OPCODE_REGISTER) {
    on_register(message, now);
  }
}

void OnuBase::transmit_request(Cycle now) {
  UpstreamBurst burst;
  burst.onu = index_;
  burst.discovery = true;
  burst.llid = LLID_BROADCAST;
  burst.start = now + up_cycles_ + PCS_RX_LATENCY_CYCLES;
  burst.rtt = rtt_cycles();
  PortFrame frame;
  frame.sof = burst.start + CYCLES_PER_TQ * (base_config_.laser_on_tq + base_config_.sync_tq);
  frame.llid = LLID_BROADCAST;
  uint32_t timestamp = static_cast<uint32_t>(request_tq_ + base_config_.laser_on_tq + base_config_.sync_tq);
  frame.bytes = encode_register_req(mac_, timestamp, REQ_FLAG_REGISTER, static_cast<uint8_t>(pending_depth_));
  burst.frames.push_back(frame);
  burst.end = frame.sof + MPCPDU_BEATS;
  burst.laser_end = burst.start + CYCLES_PER_TQ * base_config_.burst_tq(0);
  request_port_cycle_ = burst.start;
  send_burst(burst, now);
}

void OnuBase::on_register(const DownstreamMpcp& message, Cycle now) {
  if (message.destination != mac_) return;
  if (message.register_flag == REG_FLAG_ACCEPT && state_ == State::REQUESTED) {
    llid_ = message.llid;
    epoch_ = message.epoch;
    sync_time_ = message.sync_time;
    state_ = State::REGISTERED;
    failures_ = 0;
    arrivals(now);
    if (message.pending_grants != pending_depth_)
      fail(format("ONU %d: REGISTER echoes %d pending grants, the request declared %d", index_,
                  message.pending_grants, pending_depth_));
  } else if (message.register_flag == REG_FLAG_DEREGISTER && message.llid == llid_) {
    state_ = State::UNREGISTERED;
    llid_ = -1;
    drop_grants();
  } else if (message.register_flag == REG_FLAG_REFUSE && state_ == State::REQUESTED) {
    state_ = State::UNREGISTERED;
    failures_++;
  }
}

int OnuBase::frame_length() {
  if (frame_bytes_ > 0) return frame_bytes_;
  double pick = rng_.uniform();
  if (pick < 0.5) return 64;
  if (pick < 0.8) return 594;
  return 1518;
}

void OnuBase::arrivals(Cycle now) {
  int queues = frame_bytes_ > 0 ? 1 : NUM_QUEUES;
  double wire_bytes = frame_bytes_ > 0 ? frame_bytes_ + FRAME_GAP_BYTES : MEAN_WIRE_BYTES;
  for (int queue = 0; queue < NUM_QUEUES; queue++) {
    if (load_ <= 0 || queue >= queues) {
      next_arrival_[queue] = 0;
      continue;
    }
    double mean_gap = BATCH_FRAMES * wire_bytes / (load_ / queues);
    if (next_arrival_[queue] == 0) next_arrival_[queue] = now + static_cast<Cycle>(rng_.exponential(mean_gap)) + 1;
    while (next_arrival_[queue] <= now) {
      int frames = 1;
      while (rng_.chance(1.0 - 1.0 / BATCH_FRAMES)) frames++;
      for (int count = 0; count < frames; count++) {
        int length = frame_length();
        if (queue_bytes_[queue] + length + FRAME_GAP_BYTES > queue_limit_bytes_) break;
        queues_[queue].push_back(length);
        queue_bytes_[queue] += length + FRAME_GAP_BYTES;
      }
      next_arrival_[queue] += static_cast<Cycle>(rng_.exponential(mean_gap)) + 1;
    }
  }
}

}  // namespace tb
