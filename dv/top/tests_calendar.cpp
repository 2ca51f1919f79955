// Top-level tests of the fixed-grant calendar
#include <algorithm>
#include <cmath>
#include <limits>
#include <numeric>

#include "tests_calendar.h"

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;
constexpr uint8_t BUDGET_SLA = 2;

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

}  // namespace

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

// An empty calendar ends the fixed grants, so that the OLT can go quiet for the counter checks
void calendar_finish(Env& env, CalendarModel& calendar) {
  if (env.stopped() || !swap_and_check(env, calendar, CalendarBank(), false, "the swap to an empty calendar")) return;
  env.run(CYCLES_PER_TQ * static_cast<Cycle>(env.config.release_lead_tq) + 2000);
  env.finish();
  calendar.finish();
}

// Polls STATUS.SWAP_PENDING until it clears, giving the OLT time of the first read that found it clear
int64_t wait_swap(Env& env, CalendarModel& calendar, Cycle timeout, Cycle poll) {
  Cycle end = env.now() + timeout;
  while (!env.stopped() && env.now() < end) {
    uint32_t state = env.read(MO_REG_STATUS);
    if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state)) {
      fail("the calendar swap was refused with a configuration error");
      return -1;
    }
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, state)) return calendar.olt(env.now());
    env.run(poll);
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

// One swap and its hand-over: SWAP_PENDING until the release walker runs on the new bank, then the refreshed shadow
bool swap_and_check(Env& env, CalendarModel& calendar, const CalendarBank& next, bool second_command,
                    const std::string& label, SwapTiming* timing) {
  calendar.write_shadow(next);
  run_to_mid_period(env, calendar);
  if (timing) timing->commanded = calendar.olt(env.now());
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
  // The hand-over bound grows with the tail's distance beyond now + release lead at the swap. The tail is the
  // model's in the boundary cycle, from the GATEs sent by then. A grant placed just before the boundary whose GATE
  // leaves after it is left out, which can only tighten the bound.
  int64_t cleared = -1;
  if (timing) {
    timing->boundary = calendar.switch_boundary(era);
    env.run(std::max<int64_t>(0, timing->boundary - calendar.olt(env.now())));
    int64_t horizon = calendar.olt(env.now()) + CYCLES_PER_TQ * static_cast<int64_t>(env.config.release_lead_tq);
    timing->tail_beyond = std::max<int64_t>(0, env.model.tail() - horizon);

    // STATUS back to back, each read dated by the cycle its address was taken
    Cycle end = env.now() + 30 * 125 * MICROSECOND;
    while (!env.stopped() && env.now() < end) {
      auto transfer = env.axi.read(MO_REG_STATUS, env.now());
      env.run_until([&] { return transfer->done; }, 2000, "a STATUS read during the hand-over");
      if (env.stopped()) break;
      if (transfer->response != AXI_OKAY) {
        fail(format("STATUS read during the hand-over answered %d", transfer->response));
        break;
      }
      if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, transfer->read_data)) {
        fail("the calendar swap was refused with a configuration error");
        break;
      }
      if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, transfer->read_data)) {
        cleared = calendar.olt(transfer->address_cycle);
        break;
      }
    }
    if (cleared < 0 && !env.stopped()) fail(label + ": STATUS.SWAP_PENDING still set 30 service cycles after the swap");
    timing->cleared = cleared;
  } else {
    cleared = wait_swap(env, calendar, std::max<Cycle>(8 * 125 * MICROSECOND, env.swap_limit()));
  }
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

namespace {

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

// A fixed LLID deregistered once its GATE has left, and a rogue burst in its slot after the late window. The first
// LLID hears of it in time and sends nothing. The second still sends its stale burst, and the rogue starts after that
// burst's us_burst_end_i while its laser is still on. Either way the stale entry retires without an alarm, the rogue
// is only a rogue, and no damaged fixed burst is counted.
void deregistration_fixed_rogue(Env& env) {
  calendar_tables(env.config, 8, 2);
  for (int index = 0; index < 8; index++) {
    OnuSettings settings;
    settings.distance_km = index < 2 ? 4.0 + 8.0 * index : env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = index < 2 ? 0.0 : 0.3;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.config.disc_random_base_tq = 0x2000;
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  CalendarBank bank = {{0, 1000, 1200}, {1, 3000, 1200}, {0, 5000, 1200}};
  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, {0}, 1500000) || !wait_active(env, {1}, 1500000)) return;
  if (!wait_active(env, range(0, 8), 3000000)) return;
  env.enable(false);
  env.run(300 * MICROSECOND);
  if (env.stopped()) return;

  // Arrival of the last fixed GATE of each LLID, as its start time and RTT give it
  std::vector<int64_t> fixed_arrival(NUM_LLIDS, -1);
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS || message.bitmap != 0x01)
      return;
    int64_t egress = env.olt_time(frame.sof_cycle) / CYCLES_PER_TQ;
    int64_t start = unwrap_tq(message.start, egress);
    fixed_arrival[frame.llid] = start * CYCLES_PER_TQ + env.model.rtt(frame.llid);
  };

  const ModelCounts& counts = env.model.counts();
  const uint32_t watched[] = {MO_COUNT_ROGUE_BURSTS, MO_COUNT_MISSING_BURSTS, MO_COUNT_DAMAGED_FIXED,
                              MO_COUNT_STALE_BURSTS};
  const char* watched_names[] = {"ROGUE_BURSTS", "MISSING_BURSTS", "DAMAGED_FIXED", "STALE_BURSTS"};
  const Cycle rogue_length = 40 * CYCLES_PER_TQ;
  std::string counter_changes;
  for (int onu_index = 0; onu_index < 2 && !env.stopped(); onu_index++) {
    Onu& onu = env.onus[onu_index];
    int llid = onu.llid();
    bool sends = onu_index == 1;
    int64_t arrival = -1;
    if (!sends) {
      // Right after a GATE, so the deregistering REGISTER reaches the ONU long before its start time
      fixed_arrival[llid] = -1;
      env.run_until([&] { return fixed_arrival[llid] >= 0; }, 200 * MICROSECOND,
                    format("a fixed GATE for LLID %d", llid));
      arrival = fixed_arrival[llid];
    } else {
      // Shortly before the ONU sends in its oldest grant, so the REGISTER comes too late to stop it
      env.run_until(
          [&] {
            arrival = env.model.next_arrival(llid);
            if (arrival < 0) return false;
            Cycle transmit = arrival - env.olt_time(0) - onu.up_cycles() - PCS_RX_LATENCY_CYCLES;
            return transmit - env.now() > 150 && transmit - env.now() < 300;
          },
          400 * MICROSECOND, format("a fixed grant of LLID %d about to be used", llid));
    }
    if (env.stopped()) return;

    uint32_t before[4];
    uint64_t model_before[4];
    for (int index = 0; index < 4; index++) {
      before[index] = env.read(MO_REG_COUNT(watched[index]));
      model_before[index] = counts.global[watched[index]];
    }
    uint32_t ok_before = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_OK);
    uint32_t bad_before = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_BAD);
    for (uint32_t bit : {MO_IRQ_ROGUE_BURST, MO_IRQ_MISSING_BURST, MO_IRQ_EARLY_LATE, MO_IRQ_STALE_BURST})
      env.clear_cause(bit);
    env.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(llid));
    env.model.deregister_software(llid, env.now());
    Cycle deregistered = env.now();

    // Past the late window, and past the stale burst's REPORT, after which the PCS ends that burst
    int64_t rogue_arrival = arrival + env.config.late_window_cycles + (sends ? 90 : 40);
    UpstreamBurst burst;
    burst.onu = -1;
    burst.llid = 0x0155;
    burst.start = rogue_arrival - env.olt_time(0) + PCS_RX_LATENCY_CYCLES;
    burst.laser_end = burst.start + rogue_length;
    burst.end = burst.start + rogue_length - 10;
    env.us_source.add_burst(burst, env.now());
    env.run_until([&] { return env.now() > burst.laser_end + 2000; }, burst.laser_end + 2000 - env.now() + 10,
                  "the slot of the deregistered LLID to pass");
    if (env.stopped()) return;

    uint32_t cause = env.read(MO_REG_IRQ_CAUSE);
    std::string rises;
    bool stale_expected = false;
    for (int index = 0; index < 4; index++) {
      uint32_t rise = env.read(MO_REG_COUNT(watched[index])) - before[index];
      uint64_t expected = counts.global[watched[index]] - model_before[index];
      if (watched[index] == MO_COUNT_STALE_BURSTS) stale_expected = expected > 0;
      rises += format(" %s +%u (model +%llu)", watched_names[index], rise, (unsigned long long)expected);
      require(rise == expected,
              format("LLID %d deregistered with its fixed GATE out, rogue burst in its slot (%s): COUNT_%s rose by %u, "
                     "expected %llu",
                     llid, sends ? "stale burst sent" : "nothing sent", watched_names[index], rise,
                     (unsigned long long)expected));
    }
    uint32_t ok = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_OK);
    uint32_t bad = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_BAD);
    if (ok != ok_before || bad != bad_before)
      counter_changes += format(" LLID %d BURSTS_OK %u to %u, BURSTS_BAD %u to %u;", llid, ok_before, ok, bad_before,
                                bad);
    status().figure(format("LLID %d deregistered %lld cycles before its fixed arrival, %s, rogue start %d cycles after "
                           "the arrival:%s, IRQ_CAUSE 0x%03x",
                           llid, (long long)(arrival - env.olt_time(deregistered)),
                           sends ? "its ONU still sent" : "its ONU sent nothing",
                           static_cast<int>(rogue_arrival - arrival), rises.c_str(), cause));
    require(counts.global[MO_COUNT_ROGUE_BURSTS] == model_before[0] + 1,
            "test error: the model did not take the burst in the slot as a rogue");
    require(cause >> MO_IRQ_ROGUE_BURST & 1,
            format("IRQ_CAUSE.ROGUE_BURST not set by the rogue burst in the slot of LLID %d", llid));
    require(!(cause >> MO_IRQ_MISSING_BURST & 1),
            format("IRQ_CAUSE.MISSING_BURST set by the stale fixed entry of LLID %d", llid));
    require(!(cause >> MO_IRQ_EARLY_LATE & 1), format("IRQ_CAUSE.EARLY_LATE set in the slot of LLID %d", llid));
    require((cause >> MO_IRQ_STALE_BURST & 1) == stale_expected,
            format("IRQ_CAUSE.STALE_BURST is %d in the slot of LLID %d, the model expects %d",
                   cause >> MO_IRQ_STALE_BURST & 1, llid, stale_expected));
  }
  env.downstream_hook = nullptr;
  if (env.stopped()) return;
  // A stale entry sends no statistics event, and a counter only counts up
  if (!counter_changes.empty()) status().figure("per-LLID counters of the deregistered LLIDs changed:" + counter_changes);
  require(counter_changes.empty(), "per-LLID burst counters of a deregistered LLID changed:" + counter_changes);
  env.run(500 * MICROSECOND);
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// The scheduler stopped 24 times with fixed and REPORT-driven grants out, each stop landing a different number of
// cycles from a release, so that requests in the timeline meet releases still on their path. The ONUs sit within
// 2 km, which allows the smallest release lead, and four backlogged LLIDs keep the tail near now + release lead. A
// stop is made at a release whose reservation lies within reach of the tail, where a request placed at the tail
// would land on it, when one comes within 40 releases. The receiver checks every pair of bursts for overlap and
// guard, and the calendar model that nothing released after a stop is sent.
void sched_stop_fixed(Env& env) {
  const int llids = 16;
  const int backlogged = 4;
  calendar_tables(env.config, llids, 2);
  env.config.disc_rtt_range_tq = 1300;
  env.config.release_lead_tq = static_cast<uint32_t>(env.config.min_release_lead_tq());
  env.config.disc_random_base_tq = 0x800;
  for (int index = 0; index < llids; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 2.0;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);
  CalendarBank bank = spread(6, {0, 1}, 300, 1200, env.config);
  if (!calendar_bring_up(env, calendar, bank, true)) return;
  if (!wait_active(env, {0}, 1500000) || !wait_active(env, {1}, 1500000)) return;
  if (!wait_active(env, range(0, llids), 3000000)) return;
  env.enable(false);
  env.model.set_service_check(false);
  for (int index = 0; index < llids; index++) {
    int llid = env.onus[index].llid();
    if (llid >= 2) env.onus[index].start_load(llid < 2 + backlogged ? 1.0 : 0.05, env.now());
  }
  Cycle last_report = 0;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (frame.type.opcode == OPCODE_REPORT) last_report = frame.end_cycle;
  };
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  const int stops = 24;
  const int first_phase = -8;
  const int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env.config.release_lead_tq);
  const int64_t reservation = CYCLES_PER_TQ * static_cast<int64_t>(env.config.burst_tq(1200));
  const int64_t longest = CYCLES_PER_TQ * static_cast<int64_t>(env.config.burst_tq(8000) + env.config.guard_tq);
  int made = 0, dynamic_out_total = 0, fixed_out_total = 0, in_reach = 0;
  int64_t phase_low = INT64_MAX, phase_high = INT64_MIN;
  int64_t tail_low = INT64_MAX, tail_high = INT64_MIN;
  Cycle handshake_delay = 1;
  env.axi.set_max_delay(0);
  for (int stop = 0; stop < stops && !env.stopped(); stop++) {
    // The first release at least 3,000 cycles out whose reservation the tail can reach, or the 40th
    int64_t release = 0;
    int64_t tail_offset = 0;
    for (int attempt = 0; attempt < 40 && !env.stopped(); attempt++) {
      int64_t now = calendar.olt(env.now());
      release = INT64_MAX;
      for (int64_t period = calendar.period_of(now); period <= calendar.period_of(now) + 2; period++)
        for (const CalendarEntry& entry : bank)
          if (calendar.release(period, entry) > now + 3000)
            release = std::min(release, calendar.release(period, entry));
      env.run(release - 300 - now);
      tail_offset = env.model.tail() - (release + lead);
      if (tail_offset > -longest && tail_offset < reservation) break;
    }
    if (env.stopped()) break;
    if (tail_offset > -longest && tail_offset < reservation) in_reach++;
    int64_t target = release + first_phase + stop;

    // cfg.sched_enable falls two cycles after the write's handshake
    env.run(target - 2 - handshake_delay - calendar.olt(env.now()));
    int dynamic_out = 0, fixed_out = 0;
    for (int llid = 0; llid < llids; llid++) (llid < 2 ? fixed_out : dynamic_out) += env.model.outstanding(llid);
    auto write = env.axi.write(MO_REG_CTRL, 0, env.now());
    env.run_until([&] { return write->done; }, 100, "the write that stops the scheduler");
    if (env.stopped()) break;
    Cycle handshake = std::max(write->address_cycle, write->data_cycle);
    handshake_delay = handshake - write->issue_cycle;
    Cycle effective = handshake + 2;
    env.model.set_stopped(true);
    calendar.stop(effective);
    made++;
    int64_t phase = calendar.olt(effective) - release;
    phase_low = std::min(phase_low, phase);
    phase_high = std::max(phase_high, phase);
    tail_low = std::min(tail_low, tail_offset);
    tail_high = std::max(tail_high, tail_offset);
    dynamic_out_total += dynamic_out;
    fixed_out_total += fixed_out;

    // Everything out before the stop completes, and the upstream goes quiet before the enable. A grant completes
    // as its burst starts, so the burst still on the wire is waited for too, because its REPORT would reach the DBA
    // during the enable checks and be discarded.
    env.run_until(
        [&] {
          for (int llid = 0; llid < llids; llid++)
            if (env.model.in_service(llid) || env.model.outstanding(llid) > 0) return false;
          return env.now() - last_report > 3000 && !env.us_source.pending() && !env.us_source.sending();
        },
        1000 * MICROSECOND, "every grant out before the stop to complete");
    if (env.stopped()) break;
    require(!MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, env.read(MO_REG_STATUS)),
            "STATUS.SCHED_RUNNING set while the scheduler is stopped");
    Cycle enable_from = env.now();
    env.enable(false);
    env.model.set_stopped(false);
    calendar.restart(enable_from, env.now());
    env.run(60 * MICROSECOND);
  }
  // The figures cover the stops made so far, also when a check has stopped the run
  env.axi.set_max_delay(2);
  status().figure(format("%d stops from %lld to %lld cycles after a release, with %d dynamic and %d fixed grants out "
                         "in all; %d with the tail within reach of the released reservation (tail from %lld to %lld "
                         "cycles from its scheduled arrival 300 cycles before the release)",
                         made, (long long)phase_low, (long long)phase_high, dynamic_out_total, fixed_out_total,
                         in_reach, (long long)tail_low, (long long)tail_high));
  status().figure(format("reservations left unsent by the stops %d, sent or not around a stop or restart %d, grants "
                         "discarded at a stop %d",
                         calendar.stopped_unsent(), calendar.stopped_either(), env.model.stop_discards()));
  if (env.stopped()) return;
  env.upstream_hook = nullptr;
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// Calendar swaps under the load of fixed_grants_loaded. Each hand-over is measured from the boundary of its swap to
// the first STATUS read that finds SWAP_PENDING clear, and checked against the bound of the calendar bank hand-over
// section: two periods plus the tail's distance beyond now + release lead at the swap, plus the release walker's wait
// for its last release of the old bank, the cycle of the copy and the two cycles to STATUS. The RAM refresh that
// also holds SWAP_PENDING is not added, because its few hundred entries should be done long before the walkers
// change banks. That is not measured.
void calendar_handover_loaded(Env& env) {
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
  CalendarBank first = spread(fixed, range(0, fixed), 300, 1500, env.config);
  CalendarBank second = spread(fixed, {2, 3, 0, 1}, 1700, 1200, env.config);
  std::string violation = calendar_violation(env.config, second);
  if (!violation.empty()) {
    fail("test error: the second calendar would be refused: " + violation);
    return;
  }
  if (!calendar_bring_up(env, calendar, first, true)) return;
  if (!wait_active(env, range(0, NUM_LLIDS), 4000000)) return;
  env.enable(false);
  status().figure(format("256 ONUs registered by cycle %lld", (long long)env.now()));
  for (int index = 0; index < NUM_LLIDS; index++)
    if (env.onus[index].llid() >= fixed) env.onus[index].start_load(1.0, env.now());
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  // Two periods in cycles, kept exact in 256ths of a cycle
  const int64_t period_256 = CYCLES_PER_TQ * static_cast<int64_t>(env.config.cycle_period);
  const int64_t period = period_256 / 256;
  const int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(env.config.release_lead_tq);
  const int64_t copy_and_status = 3;
  const int swaps = 3;
  std::vector<int64_t> times;
  int64_t least_margin = INT64_MAX;
  for (int swap = 0; swap < swaps && !env.stopped(); swap++) {
    SwapTiming timing;
    std::string label = format("swap %d under load", swap + 1);
    bool done = swap_and_check(env, calendar, swap % 2 ? first : second, false, label, &timing);
    if (timing.cleared < 0) return;
    int64_t taken = timing.cleared - timing.boundary;

    // The release walker waits for the old bank's last release only if that release is taken after the walker
    // could start the new bank's first period. Its GATE left at most max_wait after the release.
    int era = calendar.eras() - 1;
    int64_t first_new = calendar.first_period(era);
    int64_t release_wait = 0;
    if (first_new >= 0) {
      int64_t last_old = calendar.release(first_new - 1, calendar.bank(era - 1).back()) + calendar.max_wait();
      release_wait = std::max<int64_t>(0, last_old - (calendar.boundary(first_new) - lead));
    }
    int64_t limit = 2 * period_256 / 256 + timing.tail_beyond + release_wait + copy_and_status;
    int64_t margin = limit - taken;
    times.push_back(taken);
    least_margin = std::min(least_margin, margin);
    status().figure(format("%s: SWAP_PENDING seen clear %lld cycles (%.2f service cycles) after the boundary, %lld "
                           "after the command; tail %lld cycles beyond now + release lead at the boundary, release "
                           "wait %lld cycles; bound %lld cycles, margin %lld cycles",
                           label.c_str(), (long long)taken, double(taken) / period,
                           (long long)(timing.cleared - timing.commanded), (long long)timing.tail_beyond,
                           (long long)release_wait, (long long)limit, (long long)margin));
    require(margin >= 0, format("%s: STATUS.SWAP_PENDING cleared %lld cycles after the boundary, %lld beyond two "
                                "service cycles plus the tail's distance and the release walker's wait",
                                label.c_str(), (long long)taken, (long long)-margin));
    if (!done) break;
  }
  if (!times.empty()) {
    int64_t longest = *std::max_element(times.begin(), times.end());
    double mean = std::accumulate(times.begin(), times.end(), 0.0) / times.size();
    status().figure(format("hand-over from the boundary over %zu swaps: max %lld cycles (%.2f service cycles), "
                           "mean %.0f cycles (%.2f service cycles), smallest margin to the bound %lld cycles",
                           times.size(), (long long)longest, double(longest) / period, mean, mean / period,
                           (long long)least_margin));
  }
  if (env.stopped()) return;
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// Discovery windows due every 20,000 TQ over a full calendar of 32 entries, with every LLID of 256 reporting. After
// each window the placement walker catches up over the reservations it spans, and a REPORT that reaches the timeline
// then must still get its GATE within 300 cycles. A window is placed on the tail, which the releases keep about the
// release lead ahead of now, and the next one waits for its close, so here the windows follow each other's closes
// rather than the period.
void discovery_full_calendar(Env& env) {
  const int fixed = CAL_ENTRIES;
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
  // The ONUs register under a calendar of one entry, and the full calendar is swapped in after. With the full
  // calendar active from the start, the registration of 256 ONUs in one window stops on a REGISTER that never
  // comes.
  CalendarModel calendar(env);
  CalendarBank bank = spread(CAL_ENTRIES, range(0, fixed), 100, 200, env.config);
  // Its entry matches none of the full calendar's, so every GATE tells which calendar a period used
  if (!calendar_bring_up(env, calendar, {{0, 150, 200}}, true)) return;
  if (!wait_active(env, range(0, NUM_LLIDS), 4000000)) return;
  env.enable(false);
  status().figure(format("256 ONUs registered by cycle %lld", (long long)env.now()));
  env.run_until([&] { return !env.model.windows_open(); }, 400000, "the last discovery window to close");
  if (env.stopped()) return;
  if (!swap_and_check(env, calendar, bank, false, "the swap to the full calendar")) return;

  // Shorter windows, more often, while discovery is off
  env.config.disc_random_base_tq = 1024;
  env.config.disc_period_tq = 20000;
  env.write(MO_REG_DISC_RANDOM, MO_FIELD_SET(MO_DISC_RANDOM_BASE, env.config.disc_random_base_tq) |
                                    MO_FIELD_SET(MO_DISC_RANDOM_MAX_EXPONENT, env.config.disc_max_exponent));
  env.write(MO_REG_DISC_PERIOD, env.config.disc_period_tq);
  // Every sample is kept from the start of the load, and the bound is checked at the end
  env.model.set_latency_limit(1000000, false);
  size_t first_sample = env.model.latencies().size();
  int windows_before = env.model.discovery_windows();
  size_t first_window = env.model.window_history().size();
  for (int index = 0; index < NUM_LLIDS; index++)
    if (env.onus[index].llid() >= fixed) env.onus[index].start_load(0.05, env.now());
  env.enable(true);
  int64_t enabled = env.olt_time(env.now());
  env.run(1200000);
  int64_t ended = env.olt_time(env.now());
  env.enable(false);

  // The figures are printed for the samples taken so far, also when a check has stopped the run
  std::vector<Cycle> samples(env.model.latencies().begin() + static_cast<long>(first_sample),
                             env.model.latencies().end());
  int windows = env.model.discovery_windows() - windows_before;
  if (samples.empty()) {
    fail("no REPORT-driven GATE during the discovery windows");
    return;
  }
  Cycle longest = *std::max_element(samples.begin(), samples.end());
  double mean = std::accumulate(samples.begin(), samples.end(), 0.0) / samples.size();
  int beyond = static_cast<int>(std::count_if(samples.begin(), samples.end(), [](Cycle value) { return value > 300; }));
  status().figure(format("%d discovery windows over %d calendar entries: REPORT-to-GATE max %lld cycles, mean %.1f "
                         "cycles over %zu REPORTs, %d beyond 300 cycles",
                         windows, CAL_ENTRIES, (long long)longest, mean, samples.size(), beyond));

  // Windows of the load, each due a period after the last GATE or once the last window has closed at the receiver,
  // whichever is later. The first is due a period after the enable at the latest.
  const auto& history = env.model.window_history();
  const int64_t period = CYCLES_PER_TQ * static_cast<int64_t>(env.config.disc_period_tq);
  int64_t due = enabled + period;
  int64_t latest = std::numeric_limits<int64_t>::min();
  int64_t nearest = std::numeric_limits<int64_t>::max();
  int64_t farthest = 0;
  std::string early;
  std::string skipped;
  for (size_t index = first_window; index < history.size(); index++) {
    const auto& window = history[index];
    int64_t closed = index > first_window ? history[index - 1].close + PCS_RX_LATENCY_CYCLES : enabled;
    if (window.gate <= closed && early.empty())
      early = format("discovery GATE at OLT cycle %lld, before the window ahead of it closed at the receiver in cycle "
                     "%lld",
                     (long long)window.gate, (long long)closed);
    // A window a period or more after it was due has been skipped
    if (window.gate - due >= period && skipped.empty())
      skipped = format("discovery GATE at OLT cycle %lld, %lld cycles after it was due", (long long)window.gate,
                       (long long)(window.gate - due));
    latest = std::max(latest, window.gate - due);
    nearest = std::min(nearest, window.open - window.gate);
    farthest = std::max(farthest, window.open - window.gate);
    due = std::max(window.gate + period, window.close + PCS_RX_LATENCY_CYCLES);
  }
  if (skipped.empty() && ended - due >= period)
    skipped = format("no discovery window in the %lld cycles since one was due", (long long)(ended - due));
  if (history.size() > first_window)
    status().figure(format("discovery GATEs at most %lld cycles after due, windows opened %lld to %lld TQ after "
                           "their GATEs",
                           (long long)latest, (long long)(nearest / CYCLES_PER_TQ),
                           (long long)(farthest / CYCLES_PER_TQ)));
  if (env.stopped()) return;
  require(windows > 0, "no discovery window during the load");
  require(early.empty(), early);
  require(skipped.empty(), skipped);
  require(longest <= 300, format("REPORT-to-GATE latency of %lld cycles beside discovery windows over a full "
                                 "calendar, beyond 300 (%d of %zu REPORTs)",
                                 (long long)longest, beyond, samples.size()));
  env.model.set_latency_limit(300, false);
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

// A calendar whose only gap that holds a minimum grant is exactly the swap check's minimum, the minimum grant's burst,
// two guard times and 2 TQ, after entry 15. The gap across the period's end is shorter. The placement walker must
// leave that gap open, so the loaded ONUs get a grant in it in every period, and the receiver checks see no overlap.
void calendar_gap_at_minimum(Env& env) {
  const int fixed = 16;
  const int onus = 24;
  calendar_tables(env.config, onus, fixed);
  env.config.disc_random_base_tq = 0x4000;
  for (int index = 0; index < onus; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);

  // Entries 1 TQ beyond the spacing rule apart, the one gap at the minimum, and the rest of the period spread over
  // the others so that the gap across the end stays below the minimum
  const int guard = env.config.guard_tq;
  const int minimum = env.config.burst_tq(env.config.min_grant_bytes) + 2 * guard + 2;
  const double period_tq = env.config.cycle_period / 256.0;
  const int gap_after = 15;
  uint16_t bytes = 64;
  while (CAL_ENTRIES * (env.config.burst_tq(bytes + 16) + guard + 1) + minimum < period_tq) bytes += 16;
  const int length = env.config.burst_tq(bytes);
  int spare = static_cast<int>(period_tq) - CAL_ENTRIES * (length + guard + 1) - (minimum - guard - 1);
  CalendarBank bank;
  uint32_t phase = 50;
  for (int index = 0; index < CAL_ENTRIES; index++) {
    bank.push_back({index % fixed, phase, bytes});
    int extra = index + 1 < CAL_ENTRIES && index != gap_after ?
                    std::min(spare / (CAL_ENTRIES - index), minimum - guard - 2) : 0;
    spare -= extra;
    phase += static_cast<uint32_t>(length + (index == gap_after ? minimum : guard + 1 + extra));
  }
  std::string violation = calendar_violation(env.config, bank);
  double wrap_gap = bank.front().phase_tq + period_tq - bank.back().phase_tq - length;
  if (!violation.empty() || wrap_gap >= minimum) {
    fail(format("test error: the calendar would be refused (%s) or has a second gap (%.1f TQ across the end)",
                violation.c_str(), wrap_gap));
    return;
  }
  for (size_t index = 1; index < bank.size(); index++) {
    int gap = static_cast<int>(bank[index].phase_tq - bank[index - 1].phase_tq) - length;
    if ((gap >= minimum) != (static_cast<int>(index) == gap_after + 1)) {
      fail(format("test error: gap of %d TQ before entry %zu", gap, index));
      return;
    }
  }

  // The ONUs register under a calendar of one entry, which leaves them room
  if (!calendar_bring_up(env, calendar, {{0, 150, 200}}, true)) return;
  if (!wait_active(env, range(0, onus), 3000000)) return;
  env.enable(false);
  env.run_until([&] { return !env.model.windows_open(); }, 400000, "the last discovery window to close");
  if (env.stopped()) return;
  if (!swap_and_check(env, calendar, bank, false, "the swap to the calendar with its gap at the minimum")) return;

  // Dynamic bursts by arrival, beside the calendar model's record of every burst
  std::vector<int64_t> arrivals;
  auto before = env.model.on_slot;
  env.model.on_slot = [&, before](int64_t arrival, int64_t length_cycles, int llid) {
    if (before) before(arrival, length_cycles, llid);
    if (llid >= fixed) arrivals.push_back(arrival);
  };
  for (int index = 0; index < onus; index++)
    if (env.onus[index].llid() >= fixed) env.onus[index].start_load(1.0, env.now());
  int64_t loaded = calendar.olt(env.now());
  env.run(5000 * MICROSECOND);
  env.model.on_slot = before;
  if (env.stopped()) return;

  // Every period whose gap lies between the first and the last dynamic arrival after the load began
  std::sort(arrivals.begin(), arrivals.end());
  auto first = std::lower_bound(arrivals.begin(), arrivals.end(), loaded);
  if (first == arrivals.end()) {
    fail("no dynamic burst after the load began");
    return;
  }
  int64_t from = CYCLES_PER_TQ * static_cast<int64_t>(bank[gap_after].phase_tq + length);
  int64_t to = CYCLES_PER_TQ * static_cast<int64_t>(bank[gap_after + 1].phase_tq);
  int checked = 0;
  int filled = 0;
  std::string empty;
  for (int64_t period = calendar.period_of(*first); calendar.boundary(period) + to <= arrivals.back(); period++) {
    int64_t begin = calendar.boundary(period) + from;
    int64_t end = calendar.boundary(period) + to;
    if (begin < *first) continue;
    auto found = std::lower_bound(arrivals.begin(), arrivals.end(), begin);
    checked++;
    if (found != arrivals.end() && *found < end) filled++;
    else if (empty.empty()) empty = format("period %lld (gap from %lld to %lld)", (long long)period, (long long)begin,
                                           (long long)end);
  }
  status().figure(format("only gap at the minimum (%d TQ, the one across the end %.1f TQ): %zu dynamic bursts, a "
                         "dynamic burst in the gap in %d of %d periods",
                         minimum, wrap_gap, arrivals.size(), filled, checked));
  require(checked >= 20, format("only %d periods with the gap at the minimum checked", checked));
  require(empty.empty(), "no dynamic burst in the gap at the minimum of " + empty);
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// A discovery window right after each of several swaps between two full calendars of 32 entries in one block, while
// every LLID of 256 reports. The placement walker takes the new bank behind the window, and a REPORT that reaches
// the timeline then must still get its GATE within 300 cycles.
void discovery_after_swap(Env& env) {
  const int fixed = CAL_ENTRIES;
  calendar_tables(env.config, NUM_LLIDS, fixed);
  // Short grants, so REPORTs arrive often
  env.config.sla[0].max_window = env.config.min_grant_bytes;
  env.config.sla[1].max_window = env.config.min_grant_bytes;
  env.config.disc_random_base_tq = 0xC000;
  env.config.disc_max_exponent = 0;
  for (int index = 0; index < NUM_LLIDS; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 20.0;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  CalendarModel calendar(env);

  // Each gap 1 TQ short of a minimum grant, so the 32 entries form one block and the rest of the period is free
  const int minimum = env.config.burst_tq(env.config.min_grant_bytes) + 2 * env.config.guard_tq + 2;
  const uint32_t spacing = static_cast<uint32_t>(env.config.burst_tq(200) + minimum - 1);
  CalendarBank banks[2];
  for (int index = 0; index < CAL_ENTRIES; index++) {
    banks[0].push_back({index, 100 + static_cast<uint32_t>(index) * spacing, 200});
    banks[1].push_back({(index + fixed / 2) % fixed, 100 + static_cast<uint32_t>(index) * spacing, 200});
  }
  std::string violation = calendar_violation(env.config, banks[0]);
  if (!violation.empty()) {
    fail("test error: the full calendar would be refused: " + violation);
    return;
  }
  if (!calendar_bring_up(env, calendar, {{0, 150, 200}}, true)) return;
  if (!wait_active(env, range(0, NUM_LLIDS), 4000000)) return;
  env.enable(false);
  status().figure(format("256 ONUs registered by cycle %lld", (long long)env.now()));
  env.run_until([&] { return !env.model.windows_open(); }, 400000, "the last discovery window to close");
  if (env.stopped()) return;
  if (!swap_and_check(env, calendar, banks[0], false, "the swap to the first full calendar")) return;

  // Windows of about 14,000 TQ, each asked for as discovery is enabled just after a swap's boundary
  env.config.disc_random_base_tq = 1024;
  env.write(MO_REG_DISC_RANDOM, MO_FIELD_SET(MO_DISC_RANDOM_BASE, env.config.disc_random_base_tq) |
                                    MO_FIELD_SET(MO_DISC_RANDOM_MAX_EXPONENT, env.config.disc_max_exponent));
  env.model.set_latency_limit(1000000, false);
  size_t first_sample = env.model.latencies().size();
  for (int index = 0; index < NUM_LLIDS; index++)
    if (env.onus[index].llid() >= fixed) env.onus[index].start_load(1.0, env.now());
  env.run(500 * MICROSECOND);

  const int swaps = 8;
  int windows = 0;
  for (int swap = 0; swap < swaps && !env.stopped(); swap++) {
    const CalendarBank& next = banks[(swap + 1) % 2];
    calendar.write_shadow(next);
    run_to_mid_period(env, calendar);
    env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
    calendar.swap(next, env.now());
    int era = calendar.eras() - 1;
    env.run(std::max<int64_t>(1, calendar.switch_boundary(era) + 10 - calendar.olt(env.now())));
    int before = env.model.discovery_windows();
    env.enable(true);
    env.run_until([&] { return env.model.discovery_windows() > before; }, 200000,
                  format("the discovery window after swap %d", swap + 1));
    env.enable(false);
    if (env.stopped()) return;
    windows++;
    if (wait_swap(env, calendar, std::max<Cycle>(8 * 125 * MICROSECOND, env.swap_limit())) < 0) return;
    env.run_until([&] { return !env.model.windows_open(); }, 400000, "the discovery window to close");
    env.run(200 * MICROSECOND);
  }
  if (env.stopped()) return;

  std::vector<Cycle> samples(env.model.latencies().begin() + static_cast<long>(first_sample),
                             env.model.latencies().end());
  if (samples.empty()) {
    fail("no REPORT-driven GATE during the swaps");
    return;
  }
  Cycle longest = *std::max_element(samples.begin(), samples.end());
  double mean = std::accumulate(samples.begin(), samples.end(), 0.0) / samples.size();
  int beyond = static_cast<int>(std::count_if(samples.begin(), samples.end(), [](Cycle value) { return value > 300; }));
  status().figure(format("%d swaps, each with a discovery window just after its boundary: REPORT-to-GATE max %lld "
                         "cycles, mean %.1f cycles over %zu REPORTs, %d beyond 300 cycles",
                         windows, (long long)longest, mean, samples.size(), beyond));
  require(longest <= 300, format("REPORT-to-GATE latency of %lld cycles beside discovery windows after swaps, beyond "
                                 "300 (%d of %zu REPORTs)",
                                 (long long)longest, beyond, samples.size()));
  env.model.set_latency_limit(300, false);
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
      {"deregistration_fixed_rogue", 6000000, deregistration_fixed_rogue},
      {"sched_stop_fixed", 8000000, sched_stop_fixed},
      {"calendar_handover_loaded", 12000000, calendar_handover_loaded},
      {"discovery_full_calendar", 10000000, discovery_full_calendar},
      {"fixed_near_far", 6000000, fixed_near_far},
      {"fixed_20km", 6000000, fixed_20km},
      {"calendar_gap_at_minimum", 8000000, calendar_gap_at_minimum},
      {"discovery_after_swap", 12000000, discovery_after_swap},
  };
  return cases;
}

}  // namespace tb
