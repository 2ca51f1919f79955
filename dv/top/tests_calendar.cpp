// Top-level tests of the fixed-grant calendar
#include <algorithm>
#include <cmath>
#include <numeric>

#include "calendar_model.h"
#include "tests.h"

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;
constexpr uint8_t FIXED_SLA = 3;
constexpr uint8_t BUDGET_SLA = 2;

// LLIDs below fixed_llids are of class fixed, the others assured or best effort in turn
void calendar_tables(OltConfig& config, int llids, int fixed_llids) {
  config.configured_llids = llids;
  config.sla[0] = SlaEntry();
  config.sla[1] = SlaEntry();
  config.sla[1].sla_class = MO_CLASS_BEST_EFFORT;
  config.sla[1].max_window = 4000;
  config.sla[FIXED_SLA] = SlaEntry();
  config.sla[FIXED_SLA].sla_class = MO_CLASS_FIXED;
  for (int index = 0; index < llids; index++) {
    LlidEntry& entry = config.llid[index];
    entry.enable = true;
    entry.poll_interval = 400;
    entry.service_interval = 4000;
    entry.force_report = index < fixed_llids ? 0x01 : 0;
    entry.sla_index = index < fixed_llids ? FIXED_SLA : static_cast<uint8_t>(index % 2);
  }
}

// Evenly spread entries, LLIDs taken in turn
CalendarBank spread(int entries, const std::vector<int>& llids, uint32_t first_phase, uint16_t length,
                    const OltConfig& config) {
  CalendarBank bank;
  uint32_t period_tq = config.cycle_period >> 8;
  for (int index = 0; index < entries; index++)
    bank.push_back({llids[index % llids.size()], first_phase + static_cast<uint32_t>(index) * period_tq / entries,
                    length});
  return bank;
}

// The swap checks on a calendar, as the specification gives them
std::string calendar_violation(const OltConfig& config, const CalendarBank& bank) {
  double period = config.cycle_period / 256.0;
  int guard = config.guard_tq;
  int release_periods = static_cast<int>(std::ceil(config.release_lead_tq / period));
  bool room = false;
  for (size_t index = 0; index < bank.size(); index++) {
    const CalendarEntry& entry = bank[index];
    if (entry.phase_tq >= period) return format("entry %zu phase %u beyond the period", index, entry.phase_tq);
    if (index && entry.phase_tq < bank[index - 1].phase_tq) return format("entry %zu out of phase order", index);
    const CalendarEntry& next = bank[(index + 1) % bank.size()];
    double gap = next.phase_tq - entry.phase_tq + (index + 1 == bank.size() ? period : 0);
    if (gap < config.burst_tq(entry.length_bytes) + guard + 1 && bank.size() > 1)
      return format("entries %zu and %zu too close", index, (index + 1) % bank.size());
    if (gap - config.burst_tq(entry.length_bytes) >= config.burst_tq(config.min_grant_bytes) + 2 * guard + 2)
      room = true;
  }
  if (!bank.empty() && !room) return "no gap holds a minimum grant";
  if (bank.size() * (release_periods + 1) > 256) return "more reservations within the release lead than the list";
  return "";
}

// Bring-up with a calendar in the first swap, and the clock load and enable timed for the model
bool calendar_bring_up(Env& env, CalendarModel& calendar, const CalendarBank& bank, bool discovery) {
  std::string violation = env.config.enable_violation();
  if (violation.empty()) violation = calendar_violation(env.config, bank);
  if (!violation.empty()) {
    fail("the test configuration would be refused at enable: " + violation);
    return false;
  }
  env.reset(16);
  if (!env.wait_init()) return false;
  env.write_registers();
  env.write_tables();
  calendar.write_shadow(bank);
  if (!env.swap_tables()) return false;
  if (!calendar.shadow_reads(bank, "in the shadow bank after the bring-up swap")) return false;

  calendar.keep_requests_clear();
  env.load_time();
  Cycle loaded = env.now();
  env.enable(discovery);
  calendar.start(bank, loaded, loaded, env.now());
  uint32_t state = env.read(MO_REG_STATUS);
  if (state & MO_FIELD_MASK(MO_STATUS_CONFIG_ERROR)) fail("STATUS.CONFIG_ERROR set after enabling the scheduler");
  return !env.stopped();
}

bool wait_active(Env& env, const std::vector<int>& onus, Cycle timeout) {
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  for (int onu : onus) env.onus[onu].set_discovery(true);
  return env.run_until(
      [&] {
        for (int onu : onus)
          if (env.onus[onu].state() != Onu::State::ACTIVE || !env.model.active(env.onus[onu].llid())) return false;
        return true;
      },
      timeout, format("%zu ONUs to register", onus.size()));
}

std::vector<int> range(int from, int to) {
  std::vector<int> values(to - from);
  std::iota(values.begin(), values.end(), from);
  return values;
}

void calendar_figures(Env& env, CalendarModel& calendar) {
  status().figure(format("fixed GATEs %d, fixed bursts checked %d, largest deviation from the calendar %lld cycles, "
                         "longest wait from release to GATE %lld cycles, reservations owed %d, not sent for an "
                         "inactive LLID %d",
                         calendar.gates(), calendar.bursts(), (long long)calendar.max_deviation(),
                         (long long)calendar.max_wait(), calendar.required(), calendar.unsent()));
  const auto& samples = env.model.latencies();
  if (!samples.empty())
    status().figure(format("REPORT-to-GATE latency max %lld cycles over %zu REPORTs",
                           (long long)*std::max_element(samples.begin(), samples.end()), samples.size()));
}

bool swap_and_check(Env& env, CalendarModel& calendar, const CalendarBank& next, bool second_command,
                    const std::string& label);

// An empty calendar ends the fixed grants, so that the OLT can go quiet for the counter checks
void calendar_finish(Env& env, CalendarModel& calendar) {
  if (env.stopped() || !swap_and_check(env, calendar, CalendarBank(), false, "the swap to an empty calendar")) return;
  env.run(CYCLES_PER_TQ * static_cast<Cycle>(env.config.release_lead_tq) + 2000);
  env.finish();
  calendar.finish();
}

// Polls STATUS.SWAP_PENDING until it clears, giving the OLT time of the first read that found it clear
int64_t wait_swap(Env& env, CalendarModel& calendar, Cycle timeout) {
  Cycle end = env.now() + timeout;
  while (!env.stopped() && env.now() < end) {
    uint32_t state = env.read(MO_REG_STATUS);
    if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state)) {
      fail("the calendar swap was refused with a configuration error");
      return -1;
    }
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, state)) return calendar.olt(env.now());
    env.run(100);
  }
  fail("STATUS.SWAP_PENDING never cleared after the calendar swap");
  return -1;
}

// Runs to the middle of a period, so that a swap commanded then takes the boundary after it
void run_to_mid_period(Env& env, CalendarModel& calendar) {
  int64_t now = calendar.olt(env.now());
  int64_t period = calendar.period_of(now);
  int64_t middle = (calendar.boundary(period) + calendar.boundary(period + 1)) / 2;
  if (middle < now + 200) middle = (calendar.boundary(period + 1) + calendar.boundary(period + 2)) / 2;
  env.run(middle - now);
}

// Tests

void fixed_grants_loaded(Env& env) {
  const int fixed = 4;
  calendar_tables(env.config, NUM_LLIDS, fixed);
  env.config.disc_random_base_tq = 0xC000;
  env.config.disc_max_exponent = 0;
  for (int index = 0; index < NUM_LLIDS; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  CalendarBank bank = spread(fixed, range(0, fixed), 300, 1500, env.config);
  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, range(0, NUM_LLIDS), 4000000)) return;
  env.enable(false);
  status().figure(format("256 ONUs registered by cycle %lld", (long long)env.now()));

  // Every LLID but the fixed ones reports full queues
  for (int index = 0; index < NUM_LLIDS; index++)
    if (env.onus[index].llid() >= fixed) env.onus[index].start_load(1.0, env.now());
  Cycle begin = env.now();
  int gates_before = calendar.gates();
  env.run(10000 * MICROSECOND);
  if (env.stopped()) return;
  int periods = static_cast<int>((env.now() - begin) / (125 * MICROSECOND));
  status().figure(format("10 ms under load: %d periods, %d fixed GATEs", periods, calendar.gates() - gates_before));
  if (calendar.gates() - gates_before < fixed * (periods - 2))
    fail(format("only %d fixed GATEs in %d periods of %d entries", calendar.gates() - gates_before, periods, fixed));
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

void discovery_fixed_collision(Env& env) {
  calendar_tables(env.config, 8, 2);
  env.config.disc_period_tq = 20000;
  env.config.disc_max_exponent = 4;
  const double distances[] = {20.0, 14.0};
  for (int index = 0; index < 8; index++) {
    OnuSettings settings;
    settings.distance_km = index < 2 ? distances[index] : 20.0;
    settings.load_bytes_per_cycle = index < 2 ? 0.0 : 0.02;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  CalendarModel calendar(env);
  CalendarBank bank = {{0, 1000, 800}, {1, 3000, 800}, {0, 5000, 800}};
  env.config.disc_random_base_tq = 4096;

  // Window open against the GATE that announced it, and windows that hold reservations
  int64_t latest_open = 0;
  int spanning = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (!message.discovery()) return;
    int64_t egress = calendar.olt(frame.sof_cycle);
    int64_t open = unwrap_tq(message.start, egress / CYCLES_PER_TQ) * CYCLES_PER_TQ;
    int64_t close = open + CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq);
    latest_open = std::max(latest_open, open - egress);
    int64_t period = calendar.period_of(open);
    bool inside = false;
    for (int64_t candidate = period; candidate <= period + 9; candidate++)
      for (const CalendarEntry& entry : bank) {
        int64_t time = calendar.scheduled(candidate, entry);
        inside = inside || (time >= open && time < close);
      }
    if (inside) spanning++;
  };

  if (!calendar_bring_up(env, calendar, bank, true)) return;

  // The last ONU's first request lands just after the start of a reserved burst and hits its REPORT, so the burst
  // start stays the reservation's. Its later requests keep clear.
  const uint64_t* damaged = &env.model.counts().global[MO_COUNT_DAMAGED_FIXED];
  env.onus[7].set_request_filter([&, damaged](Cycle arrival, Cycle length) {
    int64_t from = calendar.olt(arrival);
    if (*damaged > 0) return calendar.clear_of_reservations(from, length);
    int64_t period = calendar.period_of(from);
    for (int64_t candidate = period - 1; candidate <= period + 1; candidate++)
      for (const CalendarEntry& entry : bank) {
        int64_t planned = calendar.scheduled(candidate, entry);
        if (from >= planned + 7 && from <= planned + 68) return true;
      }
    return false;
  });
  if (!wait_active(env, {0}, 1500000) || !wait_active(env, {1}, 1500000)) return;
  if (env.onus[0].llid() != 0 || env.onus[1].llid() != 1)
    fail(format("test error: the fixed ONUs got LLIDs %d and %d", env.onus[0].llid(), env.onus[1].llid()));
  Cycle joined = env.now();
  int windows_before = env.model.discovery_windows();
  if (!wait_active(env, range(0, 8), 3000000)) return;
  status().figure(format("six ONUs at 20 km registered in %lld cycles through %d windows, %d windows spanned "
                         "reservations",
                         (long long)(env.now() - joined), env.model.discovery_windows() - windows_before, spanning));
  env.enable(false);
  env.run(1000 * MICROSECOND);
  if (env.stopped()) return;

  // The tail stays near the last released reservation, so a window that spans reservations opens within the
  // release lead and one period. One that had to find a gap of its own length would never open.
  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env.config.release_lead_tq);
  int64_t bound = lead + CYCLES_PER_TQ * static_cast<int64_t>(env.config.cycle_period) / 256;
  status().figure(format("latest window open %lld cycles after its discovery GATE, bound %lld cycles",
                         (long long)latest_open, (long long)bound));
  if (latest_open > bound)
    fail(format("a discovery window opens %lld cycles after its GATE, beyond the %lld the reservations allow",
                (long long)latest_open, (long long)bound));
  if (spanning < 2) fail(format("only %d discovery windows spanned reservations", spanning));
  const ModelCounts& counts = env.model.counts();
  status().figure(format("collisions %llu, damaged fixed bursts %llu",
                         (unsigned long long)counts.global[MO_COUNT_COLLISIONS], (unsigned long long)*damaged));
  if (*damaged == 0) fail("no REGISTER_REQ hit a reserved burst");
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

void jumbo_fixed_release(Env& env) {
  calendar_tables(env.config, 4, 1);
  env.config.release_lead_tq = static_cast<uint32_t>(env.config.min_release_lead_tq());
  const double distances[] = {20.0, 3.0, 9.0, 16.0};
  for (int index = 0; index < 4; index++) {
    OnuSettings settings;
    settings.distance_km = distances[index];
    settings.load_bytes_per_cycle = index ? 0.2 : 0.0;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.model.set_latency_limit(300, true);
  CalendarModel calendar(env);
  calendar.set_gate_slack(3000 + MAX_FRAME_CYCLES + 600);
  CalendarBank bank = {{0, 100, 1500}, {0, 4000, 1500}};

  // Slack of every fixed GATE against its latest egress
  int64_t least_slack = INT64_MAX;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid != 0 || message.bitmap != 0x01) return;
    int64_t egress = calendar.olt(frame.sof_cycle) / CYCLES_PER_TQ;
    int64_t start = unwrap_tq(message.start, egress);
    least_slack = std::min(least_slack, start - env.config.proc_margin_tq - PCS_TX_LATENCY_TQ - egress);
  };

  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, {0}, 1500000)) return;
  if (!wait_active(env, range(0, 4), 1500000)) return;
  env.enable(false);
  env.ds_source.set_mode(MacDownstreamSource::Mode::JUMBO);
  int gates_before = calendar.gates();
  env.run(3000 * MICROSECOND);
  if (env.stopped()) return;
  uint32_t drops = env.read(MO_REG_COUNT(MO_COUNT_FIXED_GATE_DROPS));
  status().figure(format("release lead %u TQ, %d jumbo frames, %d fixed GATEs, least slack to the latest egress %s, "
                         "FIXED_GATE_DROPS %u",
                         env.config.release_lead_tq, env.data_frames(), calendar.gates() - gates_before,
                         least_slack == INT64_MAX ? "none" : format("%lld TQ", (long long)least_slack).c_str(),
                         drops));
  if (drops) fail(format("%u fixed GATEs dropped at the minimum release lead", drops));
  if (env.data_frames() < 50) fail("the downstream carried fewer than 50 jumbo frames");
  if (calendar.gates() - gates_before < 40) fail("fewer than 40 fixed GATEs in 3 ms");
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// One swap and its hand-over: SWAP_PENDING until the release walker runs on the new bank, then the refreshed shadow
bool swap_and_check(Env& env, CalendarModel& calendar, const CalendarBank& next, bool second_command,
                    const std::string& label) {
  calendar.write_shadow(next);
  run_to_mid_period(env, calendar);
  env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  calendar.swap(next, env.now());
  int era = calendar.eras() - 1;
  if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, env.read(MO_REG_STATUS))) {
    fail(label + ": STATUS.SWAP_PENDING not set after the swap command");
    return false;
  }

  // A second command while the first is pending is merged with it, and a table read waits for the refresh
  uint32_t first[MO_TABLE_DATA_WORDS] = {};
  int64_t read_done = -1;
  if (second_command) {
    env.run(calendar.switch_boundary(era) - calendar.olt(env.now()) + 500);
    env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, env.read(MO_REG_STATUS))) {
      fail(label + ": STATUS.SWAP_PENDING clear just after the boundary");
      return false;
    }
    env.table_read(MO_TABLE_CALENDAR, 0, first, 2);
    read_done = calendar.olt(env.now());
  }
  // The hand-over bound grows with the tail's distance beyond now + release lead
  int64_t cleared = wait_swap(env, calendar, std::max<Cycle>(8 * 125 * MICROSECOND, env.swap_limit()));
  if (cleared < 0) return false;
  if (!calendar.shadow_reads(next, "in the refreshed shadow bank after " + label)) return false;
  if (next.empty()) return true;

  // Run until the GATEs have shown the first period on the new bank
  env.run_until([&] { return calendar.first_period(era) >= 0; }, 16 * 125 * MICROSECOND,
                format("the first period on the calendar of %s", label.c_str()));
  if (env.stopped()) return false;
  // The release walker reaches the new bank's first period once it has released the old bank's last reservation
  // before it, and must have reached it by the release of that period's first reservation
  int64_t period = calendar.first_period(era);
  int64_t earliest = calendar.release(period - 1, calendar.bank(era - 1).back());
  int64_t latest = calendar.release(period, calendar.bank(era).front());
  status().figure(format("%s: swap at boundary %lld, new calendar from period %lld (earliest %lld), "
                         "SWAP_PENDING seen clear %lld cycles after the last old release and %lld before the first "
                         "new one",
                         label.c_str(), (long long)calendar.period_of(calendar.switch_boundary(era)),
                         (long long)period, (long long)calendar.lowest_first_period(era),
                         (long long)(cleared - earliest), (long long)(latest - cleared)));
  if (cleared < earliest)
    fail(format("%s: STATUS.SWAP_PENDING cleared %lld cycles before the release walker could leave the old bank",
                label.c_str(), (long long)(earliest - cleared)));
  if (cleared > latest + 2000)
    fail(format("%s: STATUS.SWAP_PENDING still set %lld cycles after the release of period %lld's first reservation "
                "on the new bank",
                label.c_str(), (long long)(cleared - latest), (long long)period));
  if (second_command) {
    uint32_t expected[MO_TABLE_DATA_WORDS];
    pack_calendar(next.empty() ? nullptr : &next[0], expected);
    if (first[0] != expected[0] || (first[1] & 0xFFFF) != expected[1])
      fail(format("%s: calendar read during the swap returned %04x_%08x, expected the new shadow %04x_%08x",
                  label.c_str(), first[1] & 0xFFFF, first[0], expected[1], expected[0]));
    if (read_done < earliest)
      fail(format("%s: a calendar read during the swap ended %lld cycles before the old bank was free",
                  label.c_str(), (long long)(earliest - read_done)));
  }
  return !env.stopped();
}

void calendar_swap_mid_period(Env& env) {
  calendar_tables(env.config, 16, 4);
  for (int index = 0; index < 16; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = 0.4;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.config.disc_random_base_tq = 0x4000;
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  CalendarBank old_bank = {{0, 500, 1000}, {1, 4000, 1000}};
  CalendarBank new_bank = {{2, 2000, 1200}, {3, 6000, 1200}, {0, 7000, 600}};
  if (!calendar_bring_up(env, calendar, old_bank, true)) return;
  if (!wait_active(env, range(0, 16), 3000000)) return;
  env.enable(false);
  env.run(1000 * MICROSECOND);
  if (env.stopped()) return;
  if (!swap_and_check(env, calendar, new_bank, false, "the swap under load")) return;
  env.run(1000 * MICROSECOND);
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

void second_swap_calendar(Env& env) {
  calendar_tables(env.config, 16, 4);
  for (int index = 0; index < 16; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = 0.5;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.config.disc_random_base_tq = 0x4000;
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  CalendarBank first = {{0, 500, 1000}, {1, 4000, 1000}};
  CalendarBank second = {{1, 1500, 1000}, {2, 3500, 800}, {3, 6500, 800}};
  CalendarBank third = {{0, 2500, 900}, {3, 5500, 900}};
  if (!calendar_bring_up(env, calendar, first, true)) return;
  if (!wait_active(env, range(0, 16), 3000000)) return;
  env.enable(false);
  env.run(1000 * MICROSECOND);
  if (env.stopped()) return;

  // Under load, then idle
  if (!swap_and_check(env, calendar, second, true, "the swap under load")) return;
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_load(0);
  env.run(2000 * MICROSECOND);
  if (env.stopped()) return;
  if (!swap_and_check(env, calendar, third, true, "the idle swap")) return;
  env.run(1000 * MICROSECOND);
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

void trim_and_refund(Env& env) {
  const int fixed = 4;
  const int budget_llids[] = {4, 5};
  const int64_t depth = 60000;
  calendar_tables(env.config, 12, fixed);
  env.config.sla[BUDGET_SLA] = SlaEntry();
  env.config.sla[BUDGET_SLA].cir_rate = 0;
  env.config.sla[BUDGET_SLA].pir_rate = 0;
  env.config.sla[BUDGET_SLA].cir_depth = depth;
  env.config.sla[BUDGET_SLA].pir_depth = depth;
  for (int llid : budget_llids) env.config.llid[llid].sla_index = BUDGET_SLA;
  env.config.disc_random_base_tq = 0x2000;
  for (int index = 0; index < 12; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 16;
    env.onus.add(settings);
  }
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  for (int llid : budget_llids) calendar.count_sent(llid);
  // Gaps of about 360 TQ, shorter than a full window of 8,000 bytes
  CalendarBank bank = spread(20, range(0, fixed), 100, 200, env.config);
  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, range(0, 12), 3000000)) return;
  env.enable(false);

  for (int index = 0; index < 12; index++)
    if (env.onus[index].llid() >= fixed) env.onus[index].start_load(1.0, env.now());
  env.run_until(
      [&] {
        for (int llid : budget_llids)
          if (calendar.sent(llid) <= depth - env.config.min_grant_bytes) return false;
        return calendar.trims() >= 50;
      },
      6000 * MICROSECOND, "the budget LLIDs to use up their buckets");
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  status().figure(format("%d grants trimmed before a reservation, %lld bytes refunded, at most %lld cycles left "
                         "before the block",
                         calendar.trims(), (long long)calendar.refunded(), (long long)calendar.max_leftover()));
  for (int llid : budget_llids) {
    status().figure(format("LLID %d with a bucket of %lld bytes and no refill was granted %lld bytes", llid,
                           (long long)depth, (long long)calendar.sent(llid)));
    if (calendar.sent(llid) > depth) fail(format("LLID %d was granted %lld bytes from a bucket of %lld", llid,
                                                 (long long)calendar.sent(llid), (long long)depth));
  }
  if (calendar.trims() < 50) fail(format("only %d trims", calendar.trims()));
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

void deregistration_fixed(Env& env) {
  calendar_tables(env.config, 8, 2);
  for (int index = 0; index < 8; index++) {
    OnuSettings settings;
    settings.distance_km = index == 0 ? 12.0 : env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = index < 2 ? 0.0 : 0.8;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.config.disc_random_base_tq = 0x2000;
  env.model.set_latency_limit(300, true);
  CalendarModel calendar(env);
  calendar.set_gate_slack(3000 + MAX_FRAME_CYCLES + 600);
  CalendarBank bank = {{0, 1000, 1200}, {1, 3000, 1200}, {0, 5000, 1200}};
  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, {0}, 1500000)) return;
  if (!wait_active(env, range(0, 8), 3000000)) return;
  env.enable(false);
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  // Hold the downstream with a jumbo frame over the next release of LLID 0, and deregister it while that GATE waits
  Onu& onu = env.onus[0];
  int llid = onu.llid();
  int64_t now = calendar.olt(env.now());
  int64_t release = INT64_MAX;
  for (int64_t period = calendar.period_of(now); period < calendar.period_of(now) + 4; period++)
    for (const CalendarEntry& entry : bank)
      if (entry.llid == llid && calendar.release(period, entry) > now + 3000)
        release = std::min(release, calendar.release(period, entry));
  env.run(release - 100 - now);
  env.ds_source.queue_frame(MAX_FRAME_BYTES);
  env.run(400);
  int out = env.model.outstanding(llid);
  uint8_t old_epoch = env.model.epoch(llid);
  env.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(llid));
  env.model.deregister_software(llid, env.now());
  Cycle deregistered = env.now();
  int fixed_before = calendar.gates(llid);
  int unsent_before = calendar.unsent();

  // Its slots stay reserved and unsent until the ONU registers again
  env.run(600 * MICROSECOND);
  if (env.stopped()) return;
  int unsent = calendar.unsent() - unsent_before;
  env.enable(true);
  onu.set_discovery(true);
  env.run_until([&] { return onu.state() == Onu::State::ACTIVE && env.model.active(onu.llid()); }, 3000000,
                "the deregistered ONU to register again");
  env.enable(false);
  if (env.stopped()) return;
  int again = onu.llid();
  int fixed_between = calendar.gates(again);
  env.run(1000 * MICROSECOND);
  if (env.stopped()) return;

  const ModelCounts& counts = env.model.counts();
  status().figure(format("LLID %d epoch %u deregistered at cycle %lld with %d GATEs out, registered again as LLID %d "
                         "epoch %u",
                         llid, old_epoch, (long long)deregistered, out, again, env.model.epoch(again)));
  status().figure(format("reservations kept unsent %d, fixed GATEs while deregistered %d, after the return %d, stale "
                         "bursts %llu",
                         unsent, fixed_between - fixed_before, calendar.gates(again) - fixed_between,
                         (unsigned long long)counts.global[MO_COUNT_STALE_BURSTS]));
  if (out < 1) fail("no fixed GATE was out at the deregistration");
  if (unsent < 2) fail(format("only %d reservations of the deregistered LLID passed unsent", unsent));
  if (again == llid && fixed_between != fixed_before)
    fail(format("%d fixed GATEs for LLID %d while it was deregistered", fixed_between - fixed_before, llid));
  if (again == llid && calendar.gates(again) - fixed_between < 8)
    fail(format("LLID %d got only %d fixed GATEs in 1 ms after it registered again", llid,
                calendar.gates(again) - fixed_between));
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// Fixed LLIDs at 20 km and 2 km on adjacent phases, which merge into one block, with dynamic load around them
void fixed_near_far(Env& env) {
  calendar_tables(env.config, 8, 2);
  const double distances[] = {20.0, 2.0, 6.0, 11.0, 15.0, 19.0};
  for (int index = 0; index < 6; index++) {
    OnuSettings settings;
    settings.distance_km = distances[index];
    settings.load_bytes_per_cycle = index < 2 ? 0.1 : 0.6;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.config.disc_random_base_tq = 0x2000;
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  const uint16_t length = 1000;
  uint32_t next = 1000 + static_cast<uint32_t>(env.config.burst_tq(length) + env.config.guard_tq + 1);
  CalendarBank bank = {{0, 1000, length}, {1, next, length}, {1, 4500, length}, {0, 4500 + next - 1000, length}};
  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, {0}, 1500000) || !wait_active(env, {1}, 1500000)) return;
  if (env.onus[0].llid() != 0 || env.onus[1].llid() != 1)
    fail(format("test error: the fixed ONUs got LLIDs %d and %d", env.onus[0].llid(), env.onus[1].llid()));
  if (!wait_active(env, range(0, 6), 3000000)) return;
  env.enable(false);
  int gates_before = calendar.gates();
  env.run(2000 * MICROSECOND);
  if (env.stopped()) return;
  status().figure(format("RTTs %lld and %lld cycles, entries %u TQ apart, %d fixed GATEs in 2 ms",
                         (long long)env.onus[0].rtt_cycles(), (long long)env.onus[1].rtt_cycles(), next - 1000,
                         calendar.gates() - gates_before));
  if (calendar.gates() - gates_before < 56) fail("fewer than 56 fixed GATEs in 2 ms");
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// A fixed LLID at 20 km whose ONU declares exactly the pending grants the registration check asks for
void fixed_20km(Env& env) {
  calendar_tables(env.config, 4, 1);
  int release_periods = static_cast<int>(std::ceil(env.config.release_lead_tq / (env.config.cycle_period / 256.0)));
  for (int index = 0; index < 4; index++) {
    OnuSettings settings;
    settings.distance_km = index ? 5.0 * index : 20.0;
    settings.load_bytes_per_cycle = index ? 0.3 : 0.2;
    settings.pending_depth = index ? 4 : release_periods + 1;
    env.onus.add(settings);
  }
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  CalendarBank bank = {{0, 3000, 1500}};
  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, {0}, 1500000)) return;
  if (!wait_active(env, range(0, 4), 1500000)) return;
  env.enable(false);
  int gates_before = calendar.gates();
  env.run(2000 * MICROSECOND);
  if (env.stopped()) return;
  status().figure(format("ONU at 20 km (RTT %lld cycles) declared %d pending grants, %d fixed GATEs in 2 ms",
                         (long long)env.onus[0].rtt_cycles(), release_periods + 1, calendar.gates() - gates_before));
  if (calendar.gates() - gates_before < 15) fail("fewer than 15 fixed GATEs in 2 ms");
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

}  // namespace

const std::vector<TestCase>& calendar_test_cases() {
  static const std::vector<TestCase> cases = {
      {"fixed_grants_loaded", 12000000, fixed_grants_loaded},
      {"discovery_fixed_collision", 8000000, discovery_fixed_collision},
      {"jumbo_fixed_release", 6000000, jumbo_fixed_release},
      {"calendar_swap_mid_period", 8000000, calendar_swap_mid_period},
      {"second_swap_calendar", 10000000, second_swap_calendar},
      {"trim_and_refund", 8000000, trim_and_refund},
      {"deregistration_fixed", 8000000, deregistration_fixed},
      {"fixed_near_far", 6000000, fixed_near_far},
      {"fixed_20km", 6000000, fixed_20km},
  };
  return cases;
}

}  // namespace tb
