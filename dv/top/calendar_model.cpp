#include "calendar_model.h"

#include <algorithm>

namespace tb {

namespace {

constexpr int64_t NO_PERIOD = INT64_MAX / 4;

// Margin around activations and deregistrations within which a reservation may or may not be served
constexpr int64_t ACTIVE_MARGIN = 2000;

// Slack of the swap checks and the enable checks before the walkers see the change
constexpr int64_t CHECK_CYCLES = 2000;

// A release this close to the cycle the scheduler stopped in may or may not have been made
constexpr int64_t STOP_CYCLES = 8;

int64_t round_nearest_tq(int64_t cycles) {
  int64_t whole = cycles >= 0 ? cycles / CYCLES_PER_TQ : -((-cycles + CYCLES_PER_TQ - 1) / CYCLES_PER_TQ);
  int64_t rest = cycles - whole * CYCLES_PER_TQ;
  return whole + (rest >= 3 ? 1 : 0);
}

}  // namespace

void pack_calendar(const CalendarEntry* entry, uint32_t words[MO_TABLE_DATA_WORDS]) {
  for (unsigned word = 0; word < MO_TABLE_DATA_WORDS; word++) words[word] = 0;
  if (!entry) return;
  mo_entry_set(words, CAL_LENGTH_LSB, CAL_LENGTH_WIDTH, entry->length_bytes);
  mo_entry_set(words, CAL_PHASE_LSB, CAL_PHASE_WIDTH, entry->phase_tq);
  mo_entry_set(words, CAL_LLID_LSB, CAL_LLID_WIDTH, static_cast<uint32_t>(entry->llid));
  mo_entry_set(words, CAL_VALID_LSB, 1, 1);
}

CalendarModel::CalendarModel(Env& env)
    : env_(env), active_since_(NUM_LLIDS, NO_PERIOD), epoch_seen_(NUM_LLIDS, 0) {
  // Before the first bank the calendar is empty
  eras_.push_back({CalendarBank(), -NO_PERIOD, -NO_PERIOD, 0, false});
  env_.model.fixed_gate = [this](int llid, const DownstreamMpcp& message, Cycle sof, int64_t arrival,
                                 int64_t* scheduled) { return on_fixed_gate(llid, message, sof, arrival, scheduled); };
  env_.model.dynamic_gate = [this](int llid, const TokenBounds& bounds, const DownstreamMpcp& message,
                                   int64_t arrival) { return on_dynamic_gate(llid, bounds, message, arrival); };
  env_.model.fixed_arrival = [this](int llid, int64_t scheduled, int64_t arrival) {
    int64_t deviation = arrival - scheduled;
    bursts_++;
    max_deviation_ = std::max<int64_t>(max_deviation_, std::llabs(deviation));
    if (std::llabs(deviation) >= CYCLES_PER_TQ)
      fail(format("fixed burst of LLID %d arrives %lld cycles off its calendar time %lld", llid, (long long)deviation,
                  (long long)scheduled));
  };
  env_.model.tokens().set_trimming(true);
  env_.model.on_slot = [this](int64_t arrival, int64_t length, int) {
    tail_seen_ = std::max(tail_seen_, arrival + length);
    slots_[arrival] = length;
    while (slots_.size() > 8192) slots_.erase(slots_.begin());
  };
  env_.model.on_tick = [this](Cycle now) { tick(now); };
  env_.model.reserved_end = [this](int64_t from, int64_t to) {
    int64_t last = -1;
    int64_t first_period = period_of(from) - 1;
    for (int64_t period = first_period; boundary(period) < to; period++)
      for (int era = 1; era < static_cast<int>(eras_.size()); era++) {
        if (!applicable(era, period)) continue;
        for (const CalendarEntry& entry : eras_[era].bank) {
          int64_t begin = scheduled(period, entry) - 2;
          int64_t end = scheduled(period, entry) + 2 +
                        CYCLES_PER_TQ * static_cast<int64_t>(env_.config.burst_tq(entry.length_bytes));
          if (begin >= from && begin < to) last = std::max(last, end);
        }
      }
    return last;
  };
}

bool CalendarModel::clear_of_reservations(int64_t from, int64_t length) const {
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.guard_tq);
  int64_t period = period_of(from);
  for (int64_t candidate = period - 1; candidate <= period + 1; candidate++)
    for (int era = 1; era < static_cast<int>(eras_.size()); era++) {
      if (!applicable(era, candidate)) continue;
      for (const CalendarEntry& entry : eras_[era].bank) {
        int64_t begin = scheduled(candidate, entry) - 2 - guard;
        int64_t end = scheduled(candidate, entry) + 2 + guard +
                      CYCLES_PER_TQ * static_cast<int64_t>(env_.config.burst_tq(entry.length_bytes));
        if (from < end && begin < from + length) return false;
      }
    }
  return true;
}

void CalendarModel::keep_requests_clear() {
  for (size_t index = 0; index < env_.onus.size(); index++)
    env_.onus[index].set_request_filter(
        [this](Cycle arrival, Cycle length) { return clear_of_reservations(olt(arrival), length); });
}

// Software side

void CalendarModel::write_shadow(const CalendarBank& bank) {
  for (int index = 0; index < CAL_ENTRIES && !env_.stopped(); index++) {
    uint32_t words[MO_TABLE_DATA_WORDS];
    pack_calendar(index < static_cast<int>(bank.size()) ? &bank[index] : nullptr, words);
    env_.table_write(MO_TABLE_CALENDAR, static_cast<uint32_t>(index), words, 2);
  }
}

bool CalendarModel::shadow_reads(const CalendarBank& bank, const std::string& when) {
  for (int index = 0; index < CAL_ENTRIES && !env_.stopped(); index++) {
    uint32_t expected[MO_TABLE_DATA_WORDS], words[MO_TABLE_DATA_WORDS] = {};
    pack_calendar(index < static_cast<int>(bank.size()) ? &bank[index] : nullptr, expected);
    env_.table_read(MO_TABLE_CALENDAR, static_cast<uint32_t>(index), words, 2);
    if (words[0] != expected[0] || (words[1] & 0xFFFF) != expected[1]) {
      fail(format("calendar entry %d reads %04x_%08x %s, expected %04x_%08x", index, words[1] & 0xFFFF, words[0],
                  when.c_str(), expected[1], expected[0]));
      return false;
    }
  }
  return !env_.stopped();
}

int64_t CalendarModel::olt(Cycle cycle) const {
  int64_t offset = env_.olt_time(0);
  return offset != 0 ? cycle + offset : cycle + anchor_;
}

void CalendarModel::start(const CalendarBank& bank, Cycle loaded, Cycle enable_from, Cycle enable_to) {
  anchor_ = static_cast<int64_t>(env_.config.time_load) * CYCLES_PER_TQ - loaded;
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  int64_t low = period_of(olt(enable_from) + lead) + 1;
  int64_t high = period_of(olt(enable_to) + CHECK_CYCLES + lead) + 1;
  eras_.push_back({bank, low, high, olt(enable_to) + CHECK_CYCLES, false});
  checked_period_ = low - 1;
}

void CalendarModel::swap(const CalendarBank& bank, Cycle commanded) {
  int64_t at = olt(commanded);
  int64_t next = boundary(period_of(at) + 1);
  if (next - at < CHECK_CYCLES)
    fail(format("test error: swap commanded %lld cycles before a boundary, too close to know which one takes it",
                (long long)(next - at)));
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  int64_t low = period_of(next + lead) + 1;
  eras_.push_back({bank, low, NO_PERIOD, next, true});
}

void CalendarModel::refuse_swap() {
  int era = static_cast<int>(eras_.size()) - 1;
  for (const auto& item : matched_)
    if (std::get<1>(item.first) == era) {
      fail(format("a fixed GATE for period %lld came from the calendar of a swap that was refused",
                  (long long)std::get<0>(item.first)));
      return;
    }
  if (era < 1) {
    fail("test error: no swap to refuse");
    return;
  }
  eras_.pop_back();
}

void CalendarModel::stop(Cycle effective) { pauses_.push_back({olt(effective), NO_PERIOD, NO_PERIOD, false}); }

// The walkers start again at the first period that begins after now + release lead and at least 2 cycles after the
// tail
void CalendarModel::restart(Cycle enable_from, Cycle enable_to) {
  if (pauses_.empty() || pauses_.back().restarted) {
    fail("test error: calendar restart without a stop");
    return;
  }
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  int64_t tail = env_.model.tail();
  Pause& pause = pauses_.back();
  pause.low = period_of(std::max(olt(enable_from) + lead, tail + 1)) + 1;
  pause.high = period_of(std::max(olt(enable_to) + CHECK_CYCLES + lead, tail + 1)) + 1;
  pause.restarted = true;
}

CalendarModel::Paused CalendarModel::paused(int64_t period, const CalendarEntry& entry) const {
  int64_t released = release(period, entry);
  for (const Pause& pause : pauses_) {
    if (released < pause.stop - STOP_CYCLES) continue;
    if (released <= pause.stop + STOP_CYCLES) return Paused::EITHER;
    if (!pause.restarted || period < pause.low) return Paused::YES;
    if (period < pause.high) return Paused::EITHER;
  }
  return Paused::NO;
}

int64_t CalendarModel::sent(int llid) const {
  auto found = sent_.find(llid);
  return found == sent_.end() ? 0 : found->second;
}

int64_t CalendarModel::first_period(int era) const {
  const Era& item = eras_[era];
  return item.low == item.high ? item.low : -1;
}

// Periods

int64_t CalendarModel::boundary(int64_t period) const {
  int64_t origin = static_cast<int64_t>(env_.config.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.cycle_period);
  return origin + period * step / 256;
}

int64_t CalendarModel::period_of(int64_t olt_cycle) const {
  int64_t origin = static_cast<int64_t>(env_.config.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.cycle_period);
  int64_t period = (olt_cycle - origin) * 256 / step;
  while (boundary(period) > olt_cycle) period--;
  while (boundary(period + 1) <= olt_cycle) period++;
  return period;
}

bool CalendarModel::applicable(int era, int64_t period) const {
  if (eras_[era].low > period) return false;
  return era + 1 == static_cast<int>(eras_.size()) || period < eras_[era + 1].high;
}

bool CalendarModel::in_calendar(int llid) const {
  for (const Era& era : eras_)
    for (const CalendarEntry& entry : era.bank)
      if (entry.llid == llid) return true;
  return false;
}

// Period uses the bank of this era: narrow every hand-over to agree
void CalendarModel::place(int era, int64_t period) {
  auto known = period_era_.find(period);
  if (known != period_era_.end() && known->second != era) {
    fail(format("period %lld uses the calendar of two hand-overs (%d and %d)", (long long)period, known->second, era));
    return;
  }
  period_era_[period] = era;
  for (int index = 1; index <= era; index++) eras_[index].high = std::min(eras_[index].high, period);
  for (int index = era + 1; index < static_cast<int>(eras_.size()); index++)
    eras_[index].low = std::max(eras_[index].low, period + 1);
  for (int index = 1; index < static_cast<int>(eras_.size()); index++) {
    const Era& item = eras_[index];
    if (item.low > item.high)
      fail(format("period %lld takes its fixed grants from the calendar of hand-over %d, which the walkers had "
                  "already left or not yet reached (first period of hand-over %d between %lld and %lld)",
                  (long long)period, era, index, (long long)item.low, (long long)item.high));
  }
}

// GATEs

bool CalendarModel::on_fixed_gate(int llid, const DownstreamMpcp& message, Cycle sof, int64_t arrival,
                                  int64_t* scheduled_out) {
  if (!in_calendar(llid)) return false;
  int64_t gate_time = olt(sof);
  if (message.bitmap == 0) {
    // The DBA polls a fixed LLID only while the active bank has no entry for it
    auto holds = [&](int64_t time) {
      int era = 0;
      for (int index = 1; index < static_cast<int>(eras_.size()); index++)
        if (eras_[index].swap_boundary <= time) era = index;
      for (const CalendarEntry& entry : eras_[era].bank)
        if (entry.llid == llid) return true;
      return false;
    };
    // The DBA's table look-up comes at least 10 cycles before the GATE's first
    // beat, and a poll may wait up to 3,000 cycles in the builder
    if (holds(gate_time - 10) && holds(gate_time - 3000))
      fail(format("GATE with an empty bitmap (force %02x, %u TQ) for LLID %d at cycle %lld, which has entries in the "
                  "active calendar",
                  message.force_report, message.length_tq, llid, (long long)sof));
    return false;
  }
  if (message.bitmap != 0x01) return false;
  int64_t rtt = env_.model.rtt(llid);
  int64_t start = arrival - rtt;
  struct Match {
    int64_t period;
    int era;
    int entry;
  };
  std::vector<Match> matches;
  int64_t center = period_of(arrival);
  for (int64_t period = center - 1; period <= center + 1; period++)
    for (int era = 1; era < static_cast<int>(eras_.size()); era++) {
      if (!applicable(era, period)) continue;
      const CalendarBank& bank = eras_[era].bank;
      for (int index = 0; index < static_cast<int>(bank.size()); index++)
        if (bank[index].llid == llid &&
            round_nearest_tq(scheduled(period, bank[index]) - rtt) * CYCLES_PER_TQ == start)
          matches.push_back({period, era, index});
    }
  if (matches.empty()) {
    std::string bounds;
    for (int era = 1; era < static_cast<int>(eras_.size()); era++)
      bounds += format(" %lld-%lld", (long long)eras_[era].low, (long long)eras_[era].high);
    fail(format("fixed GATE for LLID %d at cycle %lld starts at TQ %lld (arrival %lld, period %lld), which no "
                "reservation of an applicable calendar gives (first periods of the calendars:%s)",
                llid, (long long)sof, (long long)(start / CYCLES_PER_TQ), (long long)arrival, (long long)center,
                bounds.c_str()));
    return true;
  }

  // A GATE that fits two hand-overs tells nothing about either
  Match match = matches.front();
  for (const Match& candidate : matches)
    if (!matched_.count({candidate.period, candidate.era, candidate.entry})) {
      match = candidate;
      break;
    }
  const CalendarEntry& entry = eras_[match.era].bank[match.entry];
  Key key{match.period, match.era, match.entry};
  gates_++;
  gates_by_llid_[llid]++;
  if (matched_.count(key))
    fail(format("second fixed GATE for LLID %d, period %lld entry %d (cycle %lld, the first at %lld)", llid,
                (long long)match.period, match.entry, (long long)sof, (long long)matched_[key]));
  matched_[key] = sof;
  bool ambiguous = false;
  for (const Match& candidate : matches) ambiguous = ambiguous || candidate.era != match.era;
  if (!ambiguous) place(match.era, match.period);

  int64_t planned = scheduled(match.period, entry);
  *scheduled_out = planned;
  const uint8_t force = 0xFF;
  bool shape = message.count == 1 && message.lengths[0] == entry.length_bytes &&
               message.length_tq == env_.config.burst_tq(entry.length_bytes) && message.force_report == force;
  for (int queue = 1; queue < NUM_QUEUES; queue++) shape = shape && message.lengths[queue] == 0;
  if (!shape)
    fail(format("fixed GATE for LLID %d at cycle %lld: queue 0 %u bytes, length %u TQ, force %02x, expected %u "
                "bytes, %d TQ and %02x",
                llid, (long long)sof, message.lengths[0], message.length_tq, message.force_report, entry.length_bytes,
                env_.config.burst_tq(entry.length_bytes), force));
  int64_t released = release(match.period, entry);
  if (gate_time + CYCLES_PER_TQ < released)
    fail(format("fixed GATE for LLID %d left at OLT cycle %lld, %lld cycles before its release", llid,
                (long long)gate_time, (long long)(released - gate_time)));
  if (active_since_[llid] > released + ACTIVE_MARGIN && active_since_[llid] != NO_PERIOD)
    fail(format("fixed GATE for LLID %d at cycle %lld serves a reservation released at %lld, before the LLID was "
                "active (from about %lld)",
                llid, (long long)sof, (long long)released, (long long)active_since_[llid]));
  max_wait_ = std::max(max_wait_, gate_time - released);
  return true;
}

bool CalendarModel::on_dynamic_gate(int llid, const TokenBounds& bounds, const DownstreamMpcp& message,
                                    int64_t arrival) {
  int64_t total = 0;
  for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
  auto counted = sent_.find(llid);
  if (counted != sent_.end()) counted->second += total;
  if (total >= bounds.grant_low) return false;

  // Below what the tokens give: the room before the next block took the rest. The split and the burst length
  // have been checked against the bytes kept.
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.guard_tq);
  int64_t block = next_block(arrival);
  int64_t end = arrival + CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq) + guard;
  int64_t whole_end =
      arrival + CYCLES_PER_TQ * static_cast<int64_t>(env_.config.burst_tq(static_cast<int>(bounds.grant_low))) + guard;
  std::string what;
  if (total < std::min<int64_t>(bounds.grant_low, env_.config.min_grant_bytes)) what = "below the minimum grant";
  else if (block == NO_PERIOD) what = "no reservation after it";
  else if (end > block) what = format("runs %lld cycles into the block", (long long)(end - block));
  else if (whole_end <= block) what = "the whole grant fitted before the block";
  // The room is counted in whole TQ with bytes per TQ rounded down, so a few TQ may be left
  else if (block - end >= 4 * CYCLES_PER_TQ) what = format("leaves %lld cycles before the block", (long long)(block - end));
  if (!what.empty()) {
    fail(format("GATE for LLID %d arriving at %lld carries %lld bytes where its tokens give %s, and is not a legal "
                "trim (%s), next block at %lld",
                llid, (long long)arrival, (long long)total, bounds.describe().c_str(), what.c_str(),
                (long long)block));
    return false;
  }
  trims_++;
  max_leftover_ = std::max(max_leftover_, block - end);
  if (!bounds.exact()) return false;
  refunded_ += bounds.grant_low - total;
  return true;
}

// Next receiver time at which a reservation holds the receiver, at or after the arrival
int64_t CalendarModel::next_block(int64_t arrival) const {
  int64_t best = NO_PERIOD;
  int64_t center = period_of(arrival);
  for (int64_t period = center; period <= center + 1; period++)
    for (int era = 1; era < static_cast<int>(eras_.size()); era++) {
      if (!applicable(era, period)) continue;
      for (const CalendarEntry& entry : eras_[era].bank) {
        int64_t begin = scheduled(period, entry) - 2;
        if (begin >= arrival) best = std::min(best, begin);
      }
    }
  return best;
}

// Reservations due

void CalendarModel::tick(Cycle now) {
  int64_t time = olt(now);
  for (int llid = 0; llid < NUM_LLIDS; llid++) {
    bool active = env_.model.active(llid);
    uint8_t epoch = env_.model.epoch(llid);
    if (!active) active_since_[llid] = NO_PERIOD;
    else if (active_since_[llid] == NO_PERIOD || epoch != epoch_seen_[llid]) active_since_[llid] = time;
    epoch_seen_[llid] = epoch;
  }

  // Upper bound of a hand-over once the placements made before its boundary have shown their GATEs
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  for (Era& era : eras_) {
    if (!era.high_open || time < era.swap_boundary + 3000) continue;
    era.high_open = false;
    // The placement walker reads ahead to keep closed blocks ready past the tail, so allow several periods
    era.high = std::min(era.high, period_of(std::max(era.swap_boundary + lead, tail_seen_)) + 8);
    if (era.low > era.high) fail("test error: hand-over bounds cross before any GATE");
  }

  if (checked_period_ < 0) return;
  for (const Era& era : eras_)
    if (era.high_open) return;
  while (!env_.stopped() && time >= boundary(checked_period_ + 2) - lead + gate_slack_) {
    checked_period_++;
    check_period(checked_period_);
  }
}

void CalendarModel::check_period(int64_t period) {

  auto owed = [&](int era, int index) {
    const CalendarEntry& entry = eras_[era].bank[index];
    return env_.model.active(entry.llid) && active_since_[entry.llid] != NO_PERIOD &&
           active_since_[entry.llid] + ACTIVE_MARGIN <= release(period, entry);
  };
  std::vector<int> candidates;
  for (int era = 0; era < static_cast<int>(eras_.size()); era++)
    if (applicable(era, period)) candidates.push_back(era);
  int chosen = -1;
  auto known = period_era_.find(period);
  if (known != period_era_.end()) {
    chosen = known->second;
  } else if (candidates.size() == 1) {
    chosen = candidates.front();
  } else {
    // No GATE told which bank the period used: fine only if one of them owes nothing
    for (int era : candidates) {
      bool owes = false;
      for (int index = 0; index < static_cast<int>(eras_[era].bank.size()); index++) owes = owes || owed(era, index);
      if (!owes) return;
    }
    fail(format("no fixed GATE in period %lld (boundary at OLT cycle %lld) from any calendar that may apply",
                (long long)period, (long long)boundary(period)));
    return;
  }
  if (chosen > 0 && candidates.size() == 1) place(chosen, period);
  const CalendarBank& bank = eras_[chosen].bank;
  for (int index = 0; index < static_cast<int>(bank.size()); index++) {
    Paused state = paused(period, bank[index]);
    if (state == Paused::YES) {
      stopped_unsent_++;
      if (matched_.count({period, chosen, index}))
        fail(format("fixed GATE for LLID %d in period %lld (entry %d, released at %lld) while the scheduler was "
                    "stopped",
                    bank[index].llid, (long long)period, index, (long long)release(period, bank[index])));
      continue;
    }
    if (state == Paused::EITHER) {
      stopped_either_++;
      continue;
    }
    if (!owed(chosen, index)) {
      if (matched_.count({period, chosen, index})) continue;
      unsent_++;
      int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.guard_tq);
      int64_t begin = scheduled(period, bank[index]) - 2 - guard;
      int64_t end = scheduled(period, bank[index]) + 2 + guard +
                    CYCLES_PER_TQ * static_cast<int64_t>(env_.config.burst_tq(bank[index].length_bytes));
      auto slot = slots_.lower_bound(begin - 400000);
      for (; slot != slots_.end() && slot->first < end; ++slot)
        if (slot->first + slot->second > begin)
          fail(format("a burst at %lld takes the slot of LLID %d in period %lld, which it keeps while not active",
                      (long long)slot->first, bank[index].llid, (long long)period));
      continue;
    }
    required_++;
    if (!matched_.count({period, chosen, index}))
      fail(format("no fixed GATE for LLID %d in period %lld (entry %d, calendar time %lld, released at %lld)",
                  bank[index].llid, (long long)period, index, (long long)scheduled(period, bank[index]),
                  (long long)release(period, bank[index])));
  }
}

void CalendarModel::finish() {
  for (const Era& era : eras_)
    if (era.low > era.high) fail("a calendar hand-over has no consistent first period");
}

}  // namespace tb
