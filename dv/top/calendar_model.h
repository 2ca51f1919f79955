// Reference model of the fixed-grant calendar
#pragma once

#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "env.h"

namespace tb {

// Calendar entry fields, bit positions in the 48-bit entry
constexpr unsigned CAL_LENGTH_LSB = 0;
constexpr unsigned CAL_LENGTH_WIDTH = 16;
constexpr unsigned CAL_PHASE_LSB = 16;
constexpr unsigned CAL_PHASE_WIDTH = 23;
constexpr unsigned CAL_LLID_LSB = 39;
constexpr unsigned CAL_LLID_WIDTH = 8;
constexpr unsigned CAL_VALID_LSB = 47;
constexpr int CAL_ENTRIES = 32;

struct CalendarEntry {
  int llid = 0;
  uint32_t phase_tq = 0;
  uint16_t length_bytes = 0;
};

// The valid entries of one bank, sorted by phase
using CalendarBank = std::vector<CalendarEntry>;

void pack_calendar(const CalendarEntry* entry, uint32_t words[MO_TABLE_DATA_WORDS]);

class CalendarModel {
 public:
  explicit CalendarModel(Env& env);

  // Software side
  void write_shadow(const CalendarBank& bank);
  bool shadow_reads(const CalendarBank& bank, const std::string& when);
  // The bank made active by the bring-up swap, the cycle the clock load had finished by, and the enable written
  // between the two cycles after it
  void start(const CalendarBank& bank, Cycle loaded, Cycle enable_from, Cycle enable_to);
  // A swap commanded at this cycle, at least 2,000 cycles before the next boundary
  void swap(const CalendarBank& bank, Cycle commanded);
  // The last swap was refused, so its bank never applies
  void refuse_swap();

  // The scheduler stopped, with cfg.sched_enable low from this cycle, and started again by an enable written between
  // the two cycles given. Reservations released well after the stop and before the walkers start again owe nothing
  // and must not be sent, and those released around the stop or in the periods the walkers may start from may go
  // either way.
  void stop(Cycle effective);
  void restart(Cycle enable_from, Cycle enable_to);

  // A receiver interval that no reservation of an applicable calendar holds, guard times included
  bool clear_of_reservations(int64_t from, int64_t length) const;
  // ONUs draw their REGISTER_REQ delay again rather than land on a reserved burst
  void keep_requests_clear();

  // Test settings
  void set_gate_slack(Cycle cycles) { gate_slack_ = cycles; }
  // Bytes an LLID is sent in its dynamic GATEs, trims included
  void count_sent(int llid) { sent_[llid] = 0; }

  // OLT time in cycles
  int64_t olt(Cycle cycle) const;
  int64_t boundary(int64_t period) const;
  int64_t period_of(int64_t olt_cycle) const;
  int64_t scheduled(int64_t period, const CalendarEntry& entry) const {
    return boundary(period) + CYCLES_PER_TQ * static_cast<int64_t>(entry.phase_tq);
  }
  int64_t release(int64_t period, const CalendarEntry& entry) const {
    return scheduled(period, entry) - CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  }

  void finish();

  // Figures
  int gates() const { return gates_; }
  int gates(int llid) const { return gates_by_llid_[llid]; }
  int bursts() const { return bursts_; }
  int64_t max_deviation() const { return max_deviation_; }
  int required() const { return required_; }
  int unsent() const { return unsent_; }
  int trims() const { return trims_; }
  int64_t refunded() const { return refunded_; }
  int64_t max_leftover() const { return max_leftover_; }
  // Longest time from a reservation's release to its GATE at ds_out, in cycles
  int64_t max_wait() const { return max_wait_; }
  // Reservations the stops left unsent, and those that may have gone either way
  int stopped_unsent() const { return stopped_unsent_; }
  int stopped_either() const { return stopped_either_; }
  int64_t sent(int llid) const;
  // First period of a hand-over as the GATEs show it, or -1 while no GATE has told
  int64_t first_period(int era) const;
  int64_t lowest_first_period(int era) const { return eras_[era].low; }
  int eras() const { return static_cast<int>(eras_.size()); }
  int64_t switch_boundary(int era) const { return eras_[era].swap_boundary; }
  const CalendarBank& bank(int era) const { return eras_[era].bank; }

 private:
  struct Era {
    CalendarBank bank;
    int64_t low;   // bounds on the first period that uses the bank
    int64_t high;
    int64_t swap_boundary;
    bool high_open;  // the upper bound waits for the tail at the swap to be known
  };
  using Key = std::tuple<int64_t, int, int>;  // period, era, entry
  struct Pause {
    int64_t stop;  // OLT cycles
    int64_t low;   // first period the walkers may and must start again from
    int64_t high;
    bool restarted;
  };
  enum class Paused { NO, EITHER, YES };
  Paused paused(int64_t period, const CalendarEntry& entry) const;

  bool on_fixed_gate(int llid, const DownstreamMpcp& message, Cycle sof, int64_t arrival, int64_t* scheduled);
  bool on_dynamic_gate(int llid, const TokenBounds& bounds, const DownstreamMpcp& message, int64_t arrival);
  void tick(Cycle now);
  void check_period(int64_t period);
  bool applicable(int era, int64_t period) const;
  void place(int era, int64_t period);
  bool in_calendar(int llid) const;
  int64_t next_block(int64_t arrival) const;

  Env& env_;
  std::vector<Era> eras_;
  std::map<Key, Cycle> matched_;
  std::map<int64_t, int> period_era_;
  std::vector<int64_t> active_since_;
  std::vector<uint8_t> epoch_seen_;
  std::map<int, int64_t> sent_;
  std::map<int64_t, int64_t> slots_;  // every burst the GATEs placed, by arrival
  int64_t checked_period_ = -1;
  int64_t tail_seen_ = 0;
  Cycle gate_slack_ = 3000;
  int64_t anchor_ = 0;

  int gates_ = 0;
  std::vector<int> gates_by_llid_ = std::vector<int>(NUM_LLIDS, 0);
  int bursts_ = 0;
  int64_t max_deviation_ = 0;
  int required_ = 0;
  int unsent_ = 0;
  int trims_ = 0;
  int64_t refunded_ = 0;
  int64_t max_leftover_ = 0;
  int64_t max_wait_ = 0;
  std::vector<Pause> pauses_;
  int stopped_unsent_ = 0;
  int stopped_either_ = 0;
};

}  // namespace tb
