#include "pcs_us_source.h"

#include <algorithm>

namespace tb {

void PcsUpstreamSource::add_burst(const UpstreamBurst& burst, Cycle now) {
  if (burst.start <= now) {
    fail(format("testbench burst for ONU %d scheduled in the past (start %lld, now %lld)", burst.onu,
                (long long)burst.start, (long long)now));
    return;
  }

  // Lasers that overlap at the receiver, apart from a REGISTER_REQ in a window, which may hit another request or a
  // reserved burst there, and a test's own burst, which may be put over an ONU's on purpose
  for (size_t index = 0; index < recent_.size(); index++) {
    const auto& interval = recent_[index];
    if (burst.start < interval.second && interval.first < burst.laser_end) {
      if (!burst.discovery && !recent_discovery_[index] && burst.onu >= 0)
        fail(format("bursts overlap at the receiver: [%lld, %lld) and [%lld, %lld) (ONU %d)",
                    (long long)interval.first, (long long)interval.second, (long long)burst.start,
                    (long long)burst.laser_end, burst.onu));
    }
  }
  recent_.push_back({burst.start, burst.laser_end});
  recent_discovery_.push_back(burst.discovery || burst.onu < 0);
  while (!recent_.empty() && recent_.front().second < now - 200000) {
    recent_.pop_front();
    recent_discovery_.pop_front();
  }

  auto position = std::upper_bound(bursts_.begin(), bursts_.end(), burst,
                                   [](const UpstreamBurst& a, const UpstreamBurst& b) { return a.start < b.start; });
  bursts_.insert(position, burst);
}

void PcsUpstreamSource::drive(Vmo_top* top, Cycle now) {
  // Bursts starting now
  while (!bursts_.empty() && bursts_.front().start <= now) {
    active_.push_back({bursts_.front(), 0});
    bursts_.pop_front();
    if (start_callback_) start_callback_(active_.back().burst, now);
  }

  bool start_pulse = false;
  bool end_pulse = false;
  int lasers = 0;
  for (const auto& entry : active_) {
    const UpstreamBurst& burst = entry.burst;
    if (burst.start <= now && now < burst.laser_end) lasers++;
    if (burst.start == now) {
      bool inside_other = false;
      for (const auto& other : active_)
        if (&other != &entry && other.burst.start < now && now <= other.burst.end) inside_other = true;
      if (!inside_other) start_pulse = true;
    }
    if (burst.end == now) {
      bool other_running = false;
      for (const auto& other : active_)
        if (&other != &entry && other.burst.start <= now && now < other.burst.end) other_running = true;
      if (!other_running) end_pulse = true;
    }
  }

  // The beat on the line: the frame that started first owns it, others only add noise
  struct Candidate {
    const Active* source;
    size_t frame;
    int beat;
  };
  std::vector<Candidate> candidates;
  for (auto& entry : active_) {
    auto& frames = entry.burst.frames;
    while (entry.frame < frames.size() && frames[entry.frame].sof + frames[entry.frame].delivered() <= now)
      entry.frame++;
    if (entry.frame < frames.size() && frames[entry.frame].sof <= now)
      candidates.push_back({&entry, entry.frame, static_cast<int>(now - frames[entry.frame].sof)});
  }

  const Candidate* driven = nullptr;
  if (owner_valid_) {
    for (const auto& candidate : candidates)
      if (candidate.source == owner_ && candidate.frame == owner_frame_) driven = &candidate;
    if (!driven) owner_valid_ = false;
  }
  if (!driven) {
    for (const auto& candidate : candidates)
      if (candidate.beat == 0) {
        driven = &candidate;
        owner_valid_ = true;
        owner_ = candidate.source;
        owner_frame_ = candidate.frame;
        break;
      }
  }

  uint32_t noise = 0;
  for (const auto& candidate : candidates)
    if (&candidate != driven) {
      const PortFrame& frame = candidate.source->burst.frames[candidate.frame];
      auto beats = to_beats(frame.bytes);
      noise ^= beats[candidate.beat].data;
    }

  top->us_in_valid_i = 0;
  top->us_in_sof_i = 0;
  top->us_in_eof_i = 0;
  top->us_in_keep_i = 0;
  top->us_in_data_i = static_cast<uint32_t>(rng_.next());
  if (driven) {
    const PortFrame& frame = driven->source->burst.frames[driven->frame];
    int offset = 4 * driven->beat;
    uint32_t data = 0;
    uint8_t keep = 0;
    for (int lane = 0; lane < 4 && offset + lane < static_cast<int>(frame.bytes.size()); lane++) {
      data |= static_cast<uint32_t>(frame.bytes[offset + lane]) << (8 * lane);
      keep |= static_cast<uint8_t>(1u << lane);
    }
    if (lasers > 1) data ^= noise ^ (static_cast<uint32_t>(rng_.next()) | 1u);
    bool last = driven->beat + 1 == frame.delivered();
    top->us_in_valid_i = 1;
    top->us_in_data_i = data;
    top->us_in_keep_i = keep;
    top->us_in_sof_i = driven->beat == 0;
    top->us_in_eof_i = last && frame.cut_beats < 0;
    top->us_in_llid_i = frame.llid;
    if (last) owner_valid_ = false;
  }
  top->us_burst_start_i = start_pulse;
  top->us_burst_end_i = end_pulse;

  while (!active_.empty() && active_.front().burst.end <= now && active_.front().burst.laser_end <= now) {
    if (owner_valid_ && owner_ == &active_.front()) owner_valid_ = false;
    active_.pop_front();
  }
  // Finished bursts behind a longer one stay until it goes, which is harmless
}

void PcsUpstreamSource::sample(Vmo_top* top, Cycle now) {
  sampled_ = now;
  if (top->brx_reset_o) {
    auto match = strobes_.find(now);
    if (match == strobes_.end() && strays_allowed_) {
      strays_++;
    } else if (match == strobes_.end()) {
      Cycle nearest = -1;
      auto after = strobes_.lower_bound(now);
      if (after != strobes_.end()) nearest = *after;
      fail(format("brx_reset_o at cycle %lld with no burst expected then (next expected strobe at %lld)",
                  (long long)now, (long long)nearest));
    } else {
      strobes_.erase(match);
      strobes_seen_++;
    }
  }
  if (!strobes_.empty() && *strobes_.begin() < now) {
    fail(format("brx_reset_o missing at cycle %lld", (long long)*strobes_.begin()));
    strobes_.erase(strobes_.begin());
  }
}

void PcsUpstreamSource::clear() {
  bursts_.clear();
  active_.clear();
  recent_.clear();
  recent_discovery_.clear();
  strobes_.clear();
  owner_valid_ = false;
}

}  // namespace tb
