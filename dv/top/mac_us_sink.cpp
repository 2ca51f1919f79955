#include "mac_us_sink.h"

namespace tb {

void MacUpstreamSink::close_frame(Cycle now, bool truncated, Slot* current) {
  FrameState& state = frames_[open_id_];
  state.closed = true;
  state.frame.truncated = truncated;
  state.frame.end_cycle = now;
  state.frame.type = classify_upstream(state.frame.bytes, truncated, state.frame.llid);
  if (truncated && current && current->valid && current->frame_id == open_id_) {
    current->cut = true;
  } else if (truncated) {
    for (auto slot = line_.rbegin(); slot != line_.rend(); ++slot)
      if (slot->frame_id == open_id_) {
        slot->cut = true;
        break;
      }
  }
  if (!state.classified) {
    state.classified = true;
    state.mpcpdu = state.frame.type.mpcpdu;
  }
  if (in_burst_) {
    if (state.frame.type.good)
      burst_.good_frames++;
    else
      burst_.bad_frames++;
  }
  open_id_ = -1;
  if (frame_callback_) frame_callback_(state.frame);
}

void MacUpstreamSink::sample(Vmo_top* top, Cycle now) {
  Slot slot;
  if (top->us_burst_start_i) {
    if (in_burst_) fail(format("testbench drove a burst start inside a burst at cycle %lld", (long long)now));
    in_burst_ = true;
    burst_ = ReceiverBurst();
    burst_.start_cycle = now;
  }

  if (top->us_in_valid_i) {
    if (top->us_in_sof_i) {
      if (open_id_ >= 0) close_frame(now, true, nullptr);
      open_id_ = next_id_++;
      FrameState& state = frames_[open_id_];
      state.frame.sof_cycle = now;
      state.frame.llid = top->us_in_llid_i;
    }
    if (open_id_ >= 0) {
      FrameState& state = frames_[open_id_];
      for (int lane = 0; lane < 4; lane++)
        if (top->us_in_keep_i >> lane & 1) state.frame.bytes.push_back(static_cast<uint8_t>(top->us_in_data_i >> (8 * lane)));
      state.beats++;
      if (!state.classified && state.frame.bytes.size() >= 16) {
        state.classified = true;
        const auto& bytes = state.frame.bytes;
        uint16_t opcode = get16(bytes, OFS_OPCODE);
        state.mpcpdu = get16(bytes, OFS_ETHERTYPE) == ETHERTYPE_MAC_CONTROL && opcode >= OPCODE_GATE &&
                       opcode <= OPCODE_REGISTER_ACK;
      }
      slot.valid = true;
      slot.frame_id = open_id_;
      slot.data = top->us_in_data_i;
      slot.keep = top->us_in_keep_i;
      slot.sof = top->us_in_sof_i;
      slot.eof = top->us_in_eof_i;
      slot.llid = top->us_in_llid_i;
      if (top->us_in_eof_i) close_frame(now, false, nullptr);
    }
  }

  if (top->us_burst_end_i) {
    if (open_id_ >= 0) close_frame(now, true, &slot);
    if (in_burst_) {
      burst_.end_cycle = now;
      in_burst_ = false;
      if (burst_callback_) burst_callback_(burst_);
    }
  }

  line_.push_back(slot);
  check_output(top, now);
}

void MacUpstreamSink::check_output(Vmo_top* top, Cycle now) {
  if (static_cast<int>(line_.size()) <= US_PASS_LATENCY) {
    if (top->us_out_valid_o) fail(format("us_out valid at cycle %lld with nothing sent upstream", (long long)now));
    return;
  }
  Slot slot = line_.front();
  line_.pop_front();

  bool expect_beat = false;
  bool fcs_error = false;
  if (slot.valid) {
    auto found = frames_.find(slot.frame_id);
    FrameState& state = found->second;
    if (!state.classified) {
      // Frames too short to classify by now are left alone
      return;
    }
    expect_beat = !state.mpcpdu;
    if (state.closed) fcs_error = !state.frame.type.fcs_good;
    if (state.closed && (slot.eof || slot.cut)) frames_.erase(found);
  }

  if (!expect_beat) {
    if (top->us_out_valid_o) {
      fail(format("us_out valid at cycle %lld for a %s", (long long)now,
                  slot.valid ? "beat of an MPCPDU" : "cycle with no upstream beat"));
    }
    return;
  }
  if (!top->us_out_valid_o) {
    fail(format("payload beat missing at us_out at cycle %lld (sent at %lld)", (long long)now,
                (long long)(now - US_PASS_LATENCY)));
    return;
  }
  if (top->us_out_data_o != slot.data || top->us_out_keep_o != slot.keep || top->us_out_sof_o != slot.sof ||
      top->us_out_llid_o != slot.llid || top->us_out_eof_o != (slot.eof || slot.cut)) {
    fail(format("payload beat changed at us_out at cycle %lld: data %08x keep %x sof %d eof %d llid %04x, "
                "expected %08x %x %d %d %04x",
                (long long)now, top->us_out_data_o, top->us_out_keep_o, top->us_out_sof_o, top->us_out_eof_o,
                top->us_out_llid_o, slot.data, slot.keep, slot.sof, slot.eof || slot.cut, slot.llid));
    return;
  }
  if (slot.eof || slot.cut) {
    if (top->us_out_fcs_err_o != fcs_error)
      fail(format("us_out_fcs_err_o %d at cycle %lld, expected %d", top->us_out_fcs_err_o, (long long)now, fcs_error));
    payload_checked_++;
  }
}

void MacUpstreamSink::clear() {
  frames_.clear();
  open_id_ = -1;
  in_burst_ = false;
  line_.clear();
}

}  // namespace tb
