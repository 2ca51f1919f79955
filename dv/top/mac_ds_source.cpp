#include "mac_ds_source.h"

namespace tb {

void MacDownstreamSource::queue_frame(int length) { queued_.push_back(length); }

int MacDownstreamSource::random_length() {
  switch (rng_.range(0, 3)) {
    case 0: return static_cast<int>(rng_.range(64, 127));
    case 1: return static_cast<int>(rng_.range(128, 1518));
    case 2: return static_cast<int>(rng_.range(1519, MAX_FRAME_BYTES));
    default: return MAX_FRAME_BYTES;
  }
}

MacDownstreamSource::Frame MacDownstreamSource::make_frame(int length) {
  Frame frame;
  uint64_t destination = rng_.next() & 0xFEFFFFFFFFFFull;
  uint64_t source = 0x020000000000ull | (rng_.next() & 0xFFFFFFFFull);
  // IPv4 or IPv6, never MAC control
  uint16_t ethertype = rng_.chance(0.5) ? 0x0800 : 0x86DD;
  frame.bytes = make_payload(rng_, length, destination, source, ethertype);
  frame.llid = rng_.chance(0.2) ? LLID_BROADCAST : static_cast<uint16_t>(rng_.range(0, NUM_LLIDS - 1));
  return frame;
}

void MacDownstreamSource::drive(Vmo_top* top) {
  if (current_.empty()) {
    int length = 0;
    if (!queued_.empty()) {
      length = queued_.front();
      queued_.pop_front();
    } else if (mode_ == Mode::JUMBO) {
      length = MAX_FRAME_BYTES;
    } else if (mode_ == Mode::RANDOM && rng_.chance(start_probability_)) {
      length = random_length();
    }
    if (length > 0) {
      frame_ = make_frame(length);
      current_ = to_beats(frame_.bytes);
      beat_ = 0;
    }
  }
  top->ds_in_valid_i = !current_.empty();
  if (current_.empty()) {
    top->ds_in_sof_i = 0;
    top->ds_in_eof_i = 0;
    return;
  }
  top->ds_in_data_i = current_[beat_].data;
  top->ds_in_keep_i = current_[beat_].keep;
  top->ds_in_sof_i = beat_ == 0;
  top->ds_in_eof_i = beat_ + 1 == current_.size();
  top->ds_in_llid_i = frame_.llid;
}

void MacDownstreamSource::sample(Vmo_top* top, Cycle now) {
  (void)now;
  if (current_.empty() || !top->ds_in_valid_i || !top->ds_in_ready_o) return;
  if (beat_ == 0) {
    expected_.push_back(frame_);
  }
  beat_++;
  if (beat_ == current_.size()) current_.clear();
}

void MacDownstreamSource::check(const DownstreamFrame& frame) {
  if (expected_.empty()) {
    fail(format("data frame of %zu bytes at ds_out (cycle %lld) that the MAC never sent", frame.bytes.size(),
                (long long)frame.sof_cycle));
    return;
  }
  Frame expected = expected_.front();
  expected_.pop_front();
  if (frame.bytes != expected.bytes || frame.llid != expected.llid)
    fail(format("data frame changed on its way downstream (cycle %lld, %zu bytes sent, %zu seen)",
                (long long)frame.sof_cycle, expected.bytes.size(), frame.bytes.size()));
}

void MacDownstreamSource::clear() {
  queued_.clear();
  current_.clear();
  expected_.clear();
  beat_ = 0;
}

}  // namespace tb
