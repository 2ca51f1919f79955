#include "pcs_ds_sink.h"

namespace tb {

void PcsDownstreamSink::drive(Vmo_top* top) {
  if (gap_left_ > 0) {
    ready_ = false;
  } else {
    ready_ = !rng_.chance(gap_probability_);
  }
  top->ds_out_ready_i = ready_;
}

void PcsDownstreamSink::sample(Vmo_top* top, Cycle now) {
  if (gap_left_ > 0) gap_left_--;
  if (!ready_) {
    if (!ready_low_.empty() && ready_low_.back().second == now)
      ready_low_.back().second = now + 1;
    else
      ready_low_.push_back({now, now + 1});
    while (ready_low_.size() > 8192) ready_low_.pop_front();
  }
  bool valid = top->ds_out_valid_o;
  uint32_t data = top->ds_out_data_o;
  uint8_t keep = top->ds_out_keep_o;
  bool sof = top->ds_out_sof_o;
  bool eof = top->ds_out_eof_o;

  // A first beat may be withdrawn, because a control frame can only start at phase 0; later beats must hold
  if (stalled_) {
    if (!valid || data != stalled_data_ || keep != stalled_keep_ || sof != stalled_sof_ || eof != stalled_eof_)
      fail(format("ds_out beat changed while ready was low at cycle %lld", (long long)now));
  }
  stalled_ = valid && !ready_ && open_;
  if (stalled_) {
    stalled_data_ = data;
    stalled_keep_ = keep;
    stalled_sof_ = sof;
    stalled_eof_ = eof;
  }
  if (!valid || !ready_) return;

  if (sof) {
    if (open_) fail(format("ds_out start of frame inside a frame at cycle %lld", (long long)now));
    open_ = true;
    frame_ = DownstreamFrame();
    frame_.sof_cycle = now;
    frame_.llid = top->ds_out_llid_o;
  } else if (!open_) {
    fail(format("ds_out beat outside a frame at cycle %lld", (long long)now));
    return;
  }

  if (!eof && keep != 0xF) fail(format("ds_out partial beat before the end of a frame at cycle %lld", (long long)now));
  if (keep == 0 || (keep & (keep + 1)) != 0)
    fail(format("ds_out keep 0x%x not contiguous from byte 0 at cycle %lld", keep, (long long)now));
  for (int lane = 0; lane < 4; lane++)
    if (keep >> lane & 1) frame_.bytes.push_back(static_cast<uint8_t>(data >> (8 * lane)));
  frame_.keeps.push_back(keep);

  if (eof) {
    open_ = false;
    frame_.eof_cycle = now;
    gap_left_ = after_frame_max_ > 0 ? static_cast<int>(rng_.range(0, after_frame_max_)) : 0;
    if (callback_) callback_(frame_);
  }
}

void PcsDownstreamSink::clear() {
  open_ = false;
  stalled_ = false;
  gap_left_ = 0;
  ready_low_.clear();
}

}  // namespace tb
