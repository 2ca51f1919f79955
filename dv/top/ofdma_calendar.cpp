#include "ofdma_calendar.h"

#include <algorithm>
#include <climits>
#include <cmath>

namespace tb {

namespace {

constexpr int64_t NO_PERIOD = INT64_MAX / 4;

// Margin around an activation within which a reservation may or may not be served
constexpr int64_t ACTIVE_MARGIN = 2000;

// Time the enable checks may take before the walkers start
constexpr int64_t CHECK_CYCLES = 2000;

// A reservation GATE leaves at its release, behind at most a few control frames and a downstream frame
constexpr int64_t GATE_SLACK = 3000 + MAX_FRAME_CYCLES;

}  // namespace

OfdmaCalendar::OfdmaCalendar(OfdmaEnv& env)
    : env_(env), active_since_(NUM_LLIDS, NO_PERIOD), epoch_seen_(NUM_LLIDS, 0) {
  env_.model.fixed_gate = [this](int llid, const DownstreamFrame& frame, const DownstreamMpcp& message,
                                 int64_t timestamp, int64_t wait) {
    return on_gate(llid, frame, message, timestamp, wait);
  };
  auto received = env_.upstream.on_frame;
  env_.upstream.on_frame = [this, received](const ReceivedFrame& frame) {
    if (received) received(frame);
    on_frame(frame);
  };
  env_.cycle_hook = [this](Cycle now) { tick(now); };
  env_.model.reserved_spans = [this](int64_t from, int64_t to) { return spans(from, to); };
}

std::vector<OfdmaCalendar::Group> OfdmaCalendar::groups(const OfdmaConfig& config, const CalendarBank& bank) {
  std::vector<Group> result;
  int next_block = 0;
  for (const CalendarEntry& entry : bank) {
    if (result.empty() || result.back().phase_tq != entry.phase_tq) {
      result.push_back({entry.phase_tq, {}});
      next_block = 0;
    }
    int blocks = config.blocks_for(entry.length_bytes);
    result.back().members.push_back({entry, next_block, next_block + blocks - 1});
    next_block += blocks;
  }
  return result;
}

std::string OfdmaCalendar::violation(const OfdmaConfig& config, const CalendarBank& bank) {
  double period = config.cycle_period / 256.0;
  int release_periods = static_cast<int>(std::ceil(config.release_lead_tq / period));
  std::vector<Group> list = groups(config, bank);
  int frame = config.frame_tq();
  bool room = false;
  for (size_t index = 0; index < list.size(); index++) {
    const Group& group = list[index];
    if (group.phase_tq >= period) return format("group %zu phase %u beyond the period", index, group.phase_tq);
    if (index && group.phase_tq < list[index - 1].phase_tq) return format("group %zu out of phase order", index);
    if (group.members.back().block_last >= OFDMA_BLOCKS) return format("group %zu needs more than 64 blocks", index);
    const Group& next = list[(index + 1) % list.size()];
    double gap = next.phase_tq - group.phase_tq + (index + 1 == list.size() ? period : 0);
    if (list.size() > 1 && gap < frame + config.guard_tq + 1)
      return format("groups %zu and %zu too close", index, (index + 1) % list.size());
    // A dynamic frame takes 1 TQ more than L of the timeline, for its members' rounding
    if (gap - frame >= frame + 1 + 2 * config.guard_tq + 2) room = true;
  }
  if (!list.empty() && !room) return "no gap holds a minimum grant";
  if (bank.size() * (release_periods + 1) > 256) return "more reservations within the release lead than the list";
  return "";
}

void OfdmaCalendar::write_shadow(const CalendarBank& bank) {
  for (int index = 0; index < CAL_ENTRIES && !env_.stopped(); index++) {
    uint32_t words[MO_TABLE_DATA_WORDS];
    pack_calendar(index < static_cast<int>(bank.size()) ? &bank[index] : nullptr, words);
    env_.table_write(MO_TABLE_CALENDAR, static_cast<uint32_t>(index), words, 2);
  }
}

int64_t OfdmaCalendar::olt(Cycle cycle) const { return env_.anchored() ? env_.olt_time(cycle) : cycle + anchor_; }

int64_t OfdmaCalendar::boundary(int64_t period) const {
  int64_t origin = static_cast<int64_t>(env_.config.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.cycle_period);
  return origin + period * step / 256;
}

int64_t OfdmaCalendar::exact_x256(int64_t period, const Group& group) const {
  int64_t origin = static_cast<int64_t>(env_.config.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.cycle_period);
  return origin * 256 + period * step + 256 * CYCLES_PER_TQ * static_cast<int64_t>(group.phase_tq);
}

int64_t OfdmaCalendar::period_of(int64_t olt_cycle) const {
  int64_t origin = static_cast<int64_t>(env_.config.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.cycle_period);
  int64_t period = (olt_cycle - origin) * 256 / step;
  while (boundary(period) > olt_cycle) period--;
  while (boundary(period + 1) <= olt_cycle) period++;
  return period;
}

void OfdmaCalendar::start(const CalendarBank& bank, Cycle enable_from, Cycle enable_to) {
  bank_ = bank;
  groups_ = groups(env_.config, bank);
  anchor_ = static_cast<int64_t>(env_.config.time_load) * CYCLES_PER_TQ - env_.loaded_at();
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  first_low_ = period_of(olt(enable_from) + lead) + 1;
  first_high_ = period_of(olt(enable_to) + CHECK_CYCLES + lead) + 1;
  checked_period_ = first_low_ - 1;
}

void OfdmaCalendar::stop(Cycle commanded) {
  int64_t at = olt(commanded);
  int64_t next = boundary(period_of(at) + 1);
  emptied_at_ = next;
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  stop_low_ = period_of(next + lead) + 1;
  // The placement walker reads ahead of the tail, so the old bank may serve a few periods more
  stop_high_ = period_of(std::max(next + lead, env_.model.tail())) + 8;
}

// The placement walker takes the new bank at the first period it starts after the boundary, which begins at most two
// periods after the later of the tail and now + release lead. One period more covers the boundary's rounding.
void OfdmaCalendar::swap(const CalendarBank& bank, Cycle commanded) {
  int64_t at = olt(commanded);
  int64_t next = boundary(period_of(at) + 1);
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.release_lead_tq);
  bank_ = bank;
  groups_ = groups(env_.config, bank);
  filled_at_ = next;
  first_low_ = period_of(next + lead) + 1;
  first_high_ = period_of(std::max(next + lead, env_.model.tail())) + 3;
  checked_period_ = first_low_ - 1;
}

void OfdmaCalendar::cancel_swap() {
  if (!matched_.empty())
    fail(format("%zu reservation GATEs came from the calendar of a swap that never ran", matched_.size()));
  bank_.clear();
  groups_.clear();
  first_low_ = first_high_ = checked_period_ = INT64_MAX;
}

bool OfdmaCalendar::clear_of_reservations(int64_t from, int64_t length) const {
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.guard_tq);
  int64_t period = period_of(from);
  for (int64_t candidate = period - 1; candidate <= period + 1; candidate++)
    for (const Group& group : groups_) {
      int64_t begin = arrival(candidate, group) - 2 - guard;
      int64_t end = arrival(candidate, group) + 2 + guard + env_.config.frame_cycles();
      if (from < end && begin < from + length) return false;
    }
  return true;
}

// Around the enable and the stop the walkers may or may not serve a period. Because they serve one run of periods
// with the bank, a reservation GATE of an earlier period (after the enable) or of a later one (before the stop) shows
// that this period was served too, its groups without an active member included.
bool OfdmaCalendar::served(int64_t period) const {
  if (period < first_low_ || period >= stop_high_) return false;
  if (period < first_high_ && (matched_.empty() || std::get<0>(matched_.begin()->first) > period)) return false;
  if (period >= stop_low_ && matched_.lower_bound(Key{period, INT_MIN, INT_MIN}) == matched_.end()) return false;
  return true;
}

// Each reservation holds the receiver from A* - 2 to A* + L + 2 cycles for placement, and the walker merges it into
// the block of the one before when the gap holds no frame of L with its guards and 2 TQ. The tail a release leaves is
// rounded up to the TQ edge a dynamic frame would take after it.
std::vector<OfdmaModel::ReservedSpan> OfdmaCalendar::spans(int64_t from, int64_t to) const {
  std::vector<OfdmaModel::ReservedSpan> list;
  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.guard_tq);
  int64_t length = env_.config.frame_cycles();
  int64_t join = env_.config.frame_cycles() + 2 * guard + 2 * CYCLES_PER_TQ;
  int64_t last_end = INT64_MIN / 2;
  size_t block_first = 0;
  for (int64_t period = period_of(from) - 1; boundary(period) < to; period++) {
    if (!served(period)) continue;
    for (const Group& group : groups_) {
      int64_t start = scheduled(period, group) - 2;
      int64_t end = scheduled(period, group) + length + 2;
      if (list.empty() || start >= last_end + join) block_first = list.size();
      last_end = end;
      OfdmaModel::ReservedSpan span;
      span.begin = list.size() > block_first ? list[block_first].begin : start;
      span.release = release(period, group);
      span.tail = CYCLES_PER_TQ * ceil_div(end + guard, CYCLES_PER_TQ);
      list.push_back(span);
      for (size_t index = block_first; index < list.size(); index++) list[index].end = end + guard;
    }
  }
  std::vector<OfdmaModel::ReservedSpan> near;
  for (const auto& span : list)
    if (span.end >= from && span.begin < to) near.push_back(span);
  return near;
}

bool OfdmaCalendar::owed(const Member& member, int64_t released) const {
  int llid = member.entry.llid;
  return env_.model.active(llid) && active_since_[llid] != NO_PERIOD &&
         active_since_[llid] + ACTIVE_MARGIN <= released;
}

// GATEs

bool OfdmaCalendar::on_gate(int llid, const DownstreamFrame& frame, const DownstreamMpcp& message, int64_t timestamp,
                            int64_t wait) {
  bool listed = false;
  for (const CalendarEntry& entry : bank_) listed = listed || entry.llid == llid;
  if (!listed) return false;
  // The DBA may poll the LLID while an empty bank is active, from a few cycles before the GATE leaves, and a poll
  // may wait in the builder
  if (message.bitmap == 0 && (olt(frame.sof_cycle) - 10 >= emptied_at_ || olt(frame.sof_cycle) - 3000 < filled_at_))
    return false;
  if (message.bitmap != 0x01) {
    fail(format("GATE for LLID %d at cycle %lld with bitmap %02x, %u TQ: the LLID has calendar entries and is never "
                "polled or sized",
                llid, (long long)frame.sof_cycle, message.bitmap, message.length_tq));
    return true;
  }

  int64_t target = timestamp + wait;
  int64_t rtt = env_.model.rtt(llid);
  int64_t center = period_of(target * CYCLES_PER_TQ + rtt);
  int block_first = frame.bytes[48], block_last = frame.bytes[49];
  struct Match {
    int64_t period;
    int group, member;
  };
  std::vector<Match> matches;
  std::string nearest;
  int64_t nearest_distance = INT64_MAX;
  for (int64_t period = center - 1; period <= center + 1; period++)
    for (int group = 0; group < static_cast<int>(groups_.size()); group++) {
      int64_t expected = reservation_target_tq(arrival(period, groups_[group]), rtt);
      for (int member = 0; member < static_cast<int>(groups_[group].members.size()); member++) {
        const Member& item = groups_[group].members[member];
        if (item.entry.llid != llid) continue;
        if (std::llabs(expected - target) <= 1) matches.push_back({period, group, member});
        if (std::llabs(expected - target) < nearest_distance) {
          nearest_distance = std::llabs(expected - target);
          nearest = format("target %lld TQ (wait %lld) for period %lld, phase %u", (long long)expected,
                           (long long)(expected - timestamp), (long long)period, groups_[group].phase_tq);
        }
      }
    }
  // A target one TQ off is matched, so that the symbols it sends are judged against A* at the frame. The
  // difference itself fails the test at its end.
  if (matches.size() > 1) {
    std::vector<Match> exact;
    for (const Match& match : matches)
      if (reservation_target_tq(arrival(match.period, groups_[match.group]), rtt) == target) exact.push_back(match);
    if (!exact.empty()) matches = exact;
  }
  if (matches.size() > 1) {
    // The same LLID twice in one group: the blocks tell the entries apart
    auto by_blocks = std::find_if(matches.begin(), matches.end(), [&](const Match& match) {
      const Member& item = groups_[match.group].members[match.member];
      return item.block_first == block_first && item.block_last == block_last;
    });
    if (by_blocks != matches.end()) matches = {*by_blocks};
  }
  if (matches.empty()) {
    fail(format("reservation GATE for LLID %d at cycle %lld has target %lld TQ (wait %lld, RTT %lld cycles), which no "
                "reservation gives; nearest is %s",
                llid, (long long)frame.sof_cycle, (long long)target, (long long)wait, (long long)rtt, nearest.c_str()));
    return true;
  }

  const Match& match = matches.front();
  const Group& group = groups_[match.group];
  const Member& member = group.members[match.member];
  int64_t frame_time = arrival(match.period, group);
  int64_t schedule = scheduled(match.period, group);
  Key key{match.period, match.group, match.member};
  int64_t expected_target = reservation_target_tq(frame_time, rtt);
  if (target != expected_target && target_mismatch_.empty())
    target_mismatch_ = format("reservation GATE for LLID %d at cycle %lld has target %lld TQ, round_nearest(A* - RTT) "
                              "is %lld TQ (A* %lld, RTT %lld cycles)",
                              llid, (long long)frame.sof_cycle, (long long)target, (long long)expected_target,
                              (long long)schedule, (long long)rtt);
  gates_++;
  if (matched_.count(key))
    fail(format("second reservation GATE for LLID %d in period %lld (cycle %lld, the first at %lld)", llid,
                (long long)match.period, (long long)frame.sof_cycle, (long long)matched_[key]));
  matched_[key] = frame.sof_cycle;
  if (match.period < first_low_ || match.period >= stop_high_)
    fail(format("reservation GATE for LLID %d at cycle %lld serves period %lld, outside the periods %lld to %lld the "
                "calendar runs",
                llid, (long long)frame.sof_cycle, (long long)match.period, (long long)first_low_,
                (long long)stop_high_ - 1));

  // Fields of a reservation member
  bool shape = message.count == 1 && message.lengths[0] == member.entry.length_bytes && message.force_report == 0xFF &&
               message.flags == 0 && message.length_tq == env_.config.frame_tq();
  for (int queue = 1; queue < NUM_QUEUES; queue++) shape = shape && message.lengths[queue] == 0;
  if (!shape)
    fail(format("reservation GATE for LLID %d at cycle %lld: count %d, queue 0 %u bytes, force %02x, flags %02x, %u "
                "TQ, expected 1, %u bytes, ff, 00 and %d TQ",
                llid, (long long)frame.sof_cycle, message.count, message.lengths[0], message.force_report, message.flags,
                message.length_tq, member.entry.length_bytes, env_.config.frame_tq()));
  if (block_first != member.block_first || block_last != member.block_last)
    fail(format("reservation GATE for LLID %d at cycle %lld gives blocks %d to %d, entry %d of the group at phase %u "
                "has blocks %d to %d",
                llid, (long long)frame.sof_cycle, block_first, block_last, match.member, group.phase_tq,
                member.block_first, member.block_last));

  // Sent at its release and no later than its latest egress
  int64_t gate_time = olt(frame.sof_cycle);
  int64_t released = release(match.period, group);
  int64_t latest = target - env_.config.proc_margin_tq - env_.config.eq_margin_tq - PCS_TX_LATENCY_TQ;
  if (gate_time + CYCLES_PER_TQ < released)
    fail(format("reservation GATE for LLID %d left at OLT cycle %lld, %lld cycles before its release", llid,
                (long long)gate_time, (long long)(released - gate_time)));
  if (gate_time / CYCLES_PER_TQ > latest)
    fail(format("reservation GATE for LLID %d left at TQ %lld, after its latest egress at TQ %lld", llid,
                (long long)(gate_time / CYCLES_PER_TQ), (long long)latest));
  max_wait_ = std::max(max_wait_, gate_time - released);
  wait_low_ = std::min(wait_low_, wait);
  wait_high_ = std::max(wait_high_, wait);

  // One entry and one strobe for the group, at A* exactly
  if (!frame_arrivals_.count(frame_time)) {
    frame_arrivals_[frame_time] = schedule;
    frames_++;
    if (env_.model.expect_strobe)
      env_.model.expect_strobe(frame_time - env_.olt_time(0) + PCS_RX_LATENCY_CYCLES - env_.config.brx_lead_cycles);
  }
  env_.model.reserve_member(frame_time, schedule, llid, block_first, block_last, frame.sof_cycle);
  return true;
}

// Symbols of a reservation frame

// Every member starts within 1 TQ (5 cycles) of A*, and the spec's 2 cycles of rounding of its own start time. The
// first symbol and the end of the last member's share give the frame's extent at the receiver, and consecutive
// reservation frames must leave the guard time between them.
void OfdmaCalendar::on_frame(const ReceivedFrame& frame) {
  bool counted = false;
  int64_t frame_at = INT64_MIN, first = INT64_MAX, last_end = INT64_MIN;
  for (const MemberSymbols& member : frame.members) {
    int64_t time = env_.olt_time(member.arrival);
    auto near = frame_arrivals_.lower_bound(time - 10);
    if (near == frame_arrivals_.end() || near->first > time + 10) continue;
    int64_t deviation = time - near->first;
    int64_t offset = time - near->second;
    deviation_low_ = std::min(deviation_low_, deviation);
    deviation_high_ = std::max(deviation_high_, deviation);
    offset_low_ = std::min(offset_low_, offset);
    offset_high_ = std::max(offset_high_, offset);
    int64_t period = period_of(near->second);
    for (const Group& group : groups_)
      if (scheduled(period, group) == near->second)
        exact_error_ = std::max<int64_t>(exact_error_, std::llabs(time * 256 - exact_x256(period, group)));
    phases_seen_ |= 1 << static_cast<int>(((near->second % CYCLES_PER_TQ) + CYCLES_PER_TQ) % CYCLES_PER_TQ);
    if (std::llabs(offset) > CYCLES_PER_TQ)
      fail(format("LLID %d symbols of the reservation frame scheduled at A* %lld arrive %lld cycles from it, beyond "
                  "1 TQ",
                  member.llid, (long long)near->second, (long long)offset));
    if (std::llabs(deviation) > 2)
      fail(format("LLID %d symbols of the reservation frame at %lld (A* %lld) arrive %lld cycles from it", member.llid,
                  (long long)near->first, (long long)near->second, (long long)deviation));
    frame_at = near->first;
    first = std::min(first, time);
    last_end = std::max(last_end, time + env_.config.frame_cycles());
    if (!counted) frames_checked_++;
    counted = true;
  }
  if (!counted) return;

  int64_t guard = CYCLES_PER_TQ * static_cast<int64_t>(env_.config.guard_tq);
  int64_t spacing = env_.config.frame_cycles() + guard + CYCLES_PER_TQ;
  if (frame_at != last_frame_ && last_frame_end_ != INT64_MIN && frame_at - last_frame_ < 2 * spacing) {
    int64_t gap = first - last_frame_end_;
    frame_gap_low_ = std::min(frame_gap_low_, gap);
    frame_gaps_++;
    if (gap < guard)
      fail(format("reservation frame at A* %lld starts %lld cycles after the one at %lld ends, below the guard of %lld "
                  "cycles",
                  (long long)frame_arrivals_[frame_at], (long long)gap, (long long)frame_arrivals_[last_frame_],
                  (long long)guard));
  }
  if (frame_at != last_frame_) last_frame_end_ = last_end;
  else last_frame_end_ = std::max(last_frame_end_, last_end);
  last_frame_ = frame_at;
}

// Activations and periods due

void OfdmaCalendar::tick(Cycle now) {
  if ((now & 63) != 0) return;

  int64_t time = olt(now);
  for (int llid = 0; llid < NUM_LLIDS; llid++) {
    bool active = env_.model.active(llid);
    uint8_t epoch = env_.model.epoch(llid);
    if (!active)
      active_since_[llid] = NO_PERIOD;
    else if (active_since_[llid] == NO_PERIOD || epoch != epoch_seen_[llid])
      active_since_[llid] = time;
    epoch_seen_[llid] = epoch;
  }

  if (groups_.empty() || checked_period_ == INT64_MAX || !env_.anchored()) return;
  while (!env_.stopped() && time >= release(checked_period_ + 1, groups_.back()) + GATE_SLACK) {
    checked_period_++;
    check_period(checked_period_);
  }
}

void OfdmaCalendar::check_period(int64_t period) {
  bool optional = period < first_high_ || period >= stop_low_;
  if (period < first_low_ || period >= stop_high_) return;
  for (int group = 0; group < static_cast<int>(groups_.size()); group++)
    for (int member = 0; member < static_cast<int>(groups_[group].members.size()); member++) {
      const Member& item = groups_[group].members[member];
      bool sent = matched_.count({period, group, member}) > 0;
      if (optional) continue;
      if (!owed(item, release(period, groups_[group]))) {
        if (!sent) unsent_++;
        continue;
      }
      required_++;
      if (!sent)
        fail(format("no reservation GATE for LLID %d in period %lld (group at phase %u, entry %d, frame at %lld, "
                    "released at %lld)",
                    item.entry.llid, (long long)period, groups_[group].phase_tq, member,
                    (long long)scheduled(period, groups_[group]), (long long)release(period, groups_[group])));
    }
}

}  // namespace tb
