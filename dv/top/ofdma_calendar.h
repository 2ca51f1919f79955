// Reference model of the fixed-grant calendar in the OFDMA build, where each equal-phase group is one frame
#pragma once

#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "calendar_model.h"
#include "ofdma_env.h"

namespace tb {

class OfdmaCalendar {
 public:
  struct Member {
    CalendarEntry entry;
    int block_first, block_last;
  };
  struct Group {
    uint32_t phase_tq;
    std::vector<Member> members;
  };

  explicit OfdmaCalendar(OfdmaEnv& env);

  // Entries of equal phase in bank order, blocks given from 0 in that order
  static std::vector<Group> groups(const OfdmaConfig& config, const CalendarBank& bank);
  // The swap checks of the OFDMA build on a bank, or an empty string
  static std::string violation(const OfdmaConfig& config, const CalendarBank& bank);

  void write_shadow(const CalendarBank& bank);
  // The bank the bring-up swap made active, and the cycles between which the enable was written
  void start(const CalendarBank& bank, Cycle enable_from, Cycle enable_to);
  // A swap to an empty bank commanded at this cycle: later periods owe nothing
  void stop(Cycle commanded);
  // A swap from the empty bank to this one, commanded at this cycle, with the scheduler running at the boundary
  void swap(const CalendarBank& bank, Cycle commanded);
  // The walkers never run the bank of that swap, because the swap or the enable was refused
  void cancel_swap();

  // OLT time in cycles
  int64_t olt(Cycle cycle) const;
  int64_t boundary(int64_t period) const;
  int64_t period_of(int64_t olt_cycle) const;
  int64_t scheduled(int64_t period, const Group& group) const {
    return boundary(period) + CYCLES_PER_TQ * static_cast<int64_t>(group.phase_tq);
  }
  // A reservation frame's arrival is its scheduled arrival A*, cycle phase included
  int64_t arrival(int64_t period, const Group& group) const { return scheduled(period, group); }
  // The schedule without the boundary's rounding to a cycle, in 1/256 cycles
  int64_t exact_x256(int64_t period, const Group& group) const;
  int64_t release(int64_t period, const Group& group) const {
    return scheduled(period, group) - CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  }
  const std::vector<Group>& active_groups() const { return groups_; }
  // True when the receiver interval holds no reservation frame of the running calendar, guard times included
  bool clear_of_reservations(int64_t from, int64_t length) const;
  std::vector<OfdmaModel::ReservedSpan> spans(int64_t from, int64_t to) const;
  // True when the walkers are known to have served the period with the running bank
  bool served(int64_t period) const;

  // Figures
  int gates() const { return gates_; }
  int frames() const { return frames_; }
  int frames_checked() const { return frames_checked_; }
  int required() const { return required_; }
  int unsent() const { return unsent_; }
  int64_t deviation_low() const { return deviation_low_; }
  int64_t deviation_high() const { return deviation_high_; }
  int64_t offset_low() const { return offset_low_; }
  int64_t offset_high() const { return offset_high_; }
  int64_t exact_error_x256() const { return exact_error_; }
  // Cycle phases of A* seen, one bit per phase, and the smallest gap between reservation frames at the receiver
  int phases_seen() const { return phases_seen_; }
  int guard_tq() const { return env_.config.guard_tq; }
  int64_t frame_gap_low() const { return frame_gap_low_; }
  int frame_gaps() const { return frame_gaps_; }
  const std::string& target_mismatch() const { return target_mismatch_; }
  int64_t wait_low() const { return wait_low_; }
  int64_t wait_high() const { return wait_high_; }
  int64_t longest_release_to_gate() const { return max_wait_; }

 private:
  using Key = std::tuple<int64_t, int, int>;  // period, group, member

  bool on_gate(int llid, const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t timestamp, int64_t wait);
  void on_frame(const ReceivedFrame& frame);
  void tick(Cycle now);
  void check_period(int64_t period);
  bool owed(const Member& member, int64_t released) const;

  OfdmaEnv& env_;
  CalendarBank bank_;
  std::vector<Group> groups_;
  int64_t anchor_ = 0;
  int64_t first_low_ = INT64_MAX, first_high_ = INT64_MAX;  // first period the walkers may and must serve
  int64_t stop_low_ = INT64_MAX, stop_high_ = INT64_MAX;    // first period they may and must leave out
  int64_t checked_period_ = INT64_MAX;
  int64_t emptied_at_ = INT64_MAX;  // boundary at which the empty bank became active
  int64_t filled_at_ = INT64_MIN;   // boundary at which the bank replaced an empty one
  std::map<Key, Cycle> matched_;
  std::map<int64_t, int64_t> frame_arrivals_;  // A, and A* of the group
  std::vector<int64_t> active_since_;
  std::vector<uint8_t> epoch_seen_;

  int gates_ = 0;
  int frames_ = 0;
  int frames_checked_ = 0;
  int required_ = 0;
  int unsent_ = 0;
  int64_t deviation_low_ = INT64_MAX, deviation_high_ = INT64_MIN;  // member arrival minus A
  int64_t offset_low_ = INT64_MAX, offset_high_ = INT64_MIN;        // member arrival minus A*
  int64_t exact_error_ = 0;
  int phases_seen_ = 0;
  int64_t frame_gap_low_ = INT64_MAX;
  int frame_gaps_ = 0;
  int64_t last_frame_ = INT64_MIN, last_frame_end_ = INT64_MIN;
  std::string target_mismatch_;
  int64_t wait_low_ = INT64_MAX, wait_high_ = INT64_MIN;
  int64_t max_wait_ = 0;
};

}  // namespace tb
