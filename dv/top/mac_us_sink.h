// Upstream MAC: payload frames must arrive unchanged at fixed latency, MPCPDUs never
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "Vmo_top.h"
#include "mpcp_codec.h"
#include "tb_common.h"

namespace tb {

// One frame as it crossed us_in, with its classification by the parser rules
struct UpstreamFrame {
  Cycle sof_cycle = 0;
  Cycle end_cycle = 0;
  uint16_t llid = 0;
  std::vector<uint8_t> bytes;
  bool truncated = false;
  UpstreamClass type;
};

// One burst as the receiver saw it, between its start and end strobes
struct ReceiverBurst {
  Cycle start_cycle = 0;
  Cycle end_cycle = 0;
  int good_frames = 0;
  int bad_frames = 0;
};

class MacUpstreamSink {
 public:
  void on_frame(std::function<void(const UpstreamFrame&)> callback) { frame_callback_ = std::move(callback); }
  void on_burst(std::function<void(const ReceiverBurst&)> callback) { burst_callback_ = std::move(callback); }

  void sample(Vmo_top* top, Cycle now);
  void clear();

  int payload_checked() const { return payload_checked_; }

 private:
  struct FrameState {
    UpstreamFrame frame;
    bool classified = false;
    bool mpcpdu = false;
    bool closed = false;
    int beats = 0;
  };
  struct Slot {
    bool valid = false;
    int64_t frame_id = -1;
    uint32_t data = 0;
    uint8_t keep = 0;
    bool sof = false;
    bool eof = false;
    bool cut = false;  // last beat of a truncated frame, which leaves with its end forced
    uint16_t llid = 0;
  };

  void close_frame(Cycle now, bool truncated, Slot* current);
  void check_output(Vmo_top* top, Cycle now);

  std::function<void(const UpstreamFrame&)> frame_callback_;
  std::function<void(const ReceiverBurst&)> burst_callback_;
  std::map<int64_t, FrameState> frames_;
  int64_t next_id_ = 0;
  int64_t open_id_ = -1;
  bool in_burst_ = false;
  ReceiverBurst burst_;
  std::deque<Slot> line_;
  int payload_checked_ = 0;
};

}  // namespace tb
