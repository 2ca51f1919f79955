// Top-level tests of burst overheads changed under a checked calendar swap, and of a request longer than the period
#include <algorithm>
#include <map>

#include "tests_calendar.h"

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

const char* response_name(int response) {
  return response == AXI_OKAY ? "OKAY" : response == AXI_SLVERR ? "SLVERR" : "DECERR";
}

std::string status_bits(uint32_t state) {
  return format("SWAP_PENDING %u, SCHED_RUNNING %u, CONFIG_ERROR %u", MO_FIELD_GET(MO_STATUS_SWAP_PENDING, state),
                MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, state), MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state));
}

// STATUS read every 200 cycles until SWAP_PENDING clears, giving the cycle of that read and its value, or -1
Cycle wait_swap_end(Env& env, Cycle timeout, uint32_t* state) {
  Cycle end = env.now() + timeout;
  while (!env.stopped() && env.now() < end) {
    *state = env.read(MO_REG_STATUS);
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, *state)) return env.now();
    env.run(200);
  }
  return -1;
}

// Two fixed LLIDs at the smallest spacing the swap check takes with a laser on time of 8 TQ, 41 TQ apart, and the
// laser on time raised to 108 TQ once the check has passed, while the swap waits for its boundary with the scheduler
// stopped. The enable comes before the boundary. Whichever way the design keeps that calendar from the walkers (the
// swap refused, the enable refused or the overhead write refused), the receiver must never see two bursts closer than
// the spacing rule of the overheads in force, and a swap may not vanish without a configuration error.
void swap_settings_change(Env& env) {
  OltConfig& config = env.config;
  calendar_tables(config, 2, 2);
  config.cycle_period = 30000u << 8;
  config.laser_on_tq = 8;
  config.laser_off_tq = 8;
  for (int index = 0; index < 2; index++) {
    OnuSettings settings;
    settings.distance_km = 4.0 + 9.0 * index;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 8;
    env.onus.add(settings);
  }
  env.model.set_latency_limit(300, false);
  CalendarModel calendar(env);

  const uint16_t length = 64;
  const uint32_t first_phase = 1000;
  const uint32_t second_phase = first_phase + static_cast<uint32_t>(config.burst_tq(length) + config.guard_tq + 1);
  CalendarBank bank = {{0, first_phase, length}, {1, second_phase, length}};
  OltConfig raised = config;
  raised.laser_on_tq = 108;
  const int checked_burst = config.burst_tq(length);
  const int raised_burst = raised.burst_tq(length);
  if (!calendar_violation(config, bank).empty() || calendar_violation(raised, bank).empty()) {
    fail(format("test error: the calendar breaks the swap checks under the first overheads (%s) or keeps them under "
                "the raised ones",
                calendar_violation(config, bank).c_str()));
    return;
  }

  // Every fixed burst against its neighbours, by the spacing rule of the overheads in force. A burst arrives within
  // two cycles of its schedule, so one TQ of slack is allowed.
  std::map<int64_t, int> fixed_arrivals;
  int64_t closest = INT64_MAX;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid > 1 || message.bitmap != 0x01) return;
    int64_t egress = env.olt_time(frame.sof_cycle) / CYCLES_PER_TQ;
    int64_t arrival = unwrap_tq(message.start, egress) * CYCLES_PER_TQ + env.model.rtt(frame.llid);
    int64_t rule = CYCLES_PER_TQ * static_cast<int64_t>(config.burst_tq(length) + config.guard_tq + 1);
    auto check = [&](int64_t earlier, int64_t later) {
      closest = std::min(closest, later - earlier);
      if (later - earlier < rule - CYCLES_PER_TQ)
        fail(format("fixed bursts arrive at %lld and %lld, %lld cycles apart, below the %lld cycles of their burst "
                    "length, guard and 1 TQ under the overheads in force",
                    (long long)earlier, (long long)later, (long long)(later - earlier), (long long)rule));
    };
    auto next = fixed_arrivals.lower_bound(arrival);
    if (next != fixed_arrivals.end()) check(arrival, next->first);
    if (next != fixed_arrivals.begin()) check(std::prev(next)->first, arrival);
    fixed_arrivals[arrival] = frame.llid;
  };

  // Registration under an empty calendar, then the scheduler stopped with nothing in flight
  if (!calendar_bring_up(env, calendar, CalendarBank(), true)) return;
  if (!wait_active(env, {0, 1}, 1500000)) return;
  env.enable(false);
  env.run(100 * MICROSECOND);
  if (env.stopped()) return;
  env.write(MO_REG_CTRL, 0);
  env.model.set_stopped(true);
  calendar.stop(env.now());
  env.run_until(
      [&] {
        for (int llid = 0; llid < 2; llid++)
          if (env.model.in_service(llid) || env.model.outstanding(llid) > 0) return false;
        return !env.us_source.pending() && !env.us_source.sending();
      },
      400000, "the grants out at the stop to complete");
  if (env.stopped()) return;

  // The swap just after a boundary, and its checks done long before the overhead write
  calendar.write_shadow(bank);
  int64_t now = calendar.olt(env.now());
  int64_t boundary = calendar.boundary(calendar.period_of(now) + 1);
  env.run(boundary + 10 - now);
  env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  Cycle commanded = env.now();
  int64_t swap_boundary = calendar.boundary(calendar.period_of(calendar.olt(commanded)) + 1);
  calendar.swap(bank, commanded);
  env.run(3000);
  uint32_t checked = env.read(MO_REG_STATUS);
  if (env.stopped()) return;
  if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, checked) || MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, checked)) {
    fail(format("a calendar that keeps the swap checks under the overheads in force was refused or lost before its "
                "boundary (%s, 3,000 cycles after the command)",
                status_bits(checked).c_str()));
    return;
  }

  // Laser on time 8 to 108 TQ, then the enable, both before the boundary
  auto write = env.axi.write(MO_REG_BURST_OVERHEAD, burst_overhead_word(raised), env.now());
  env.run_until([&] { return write->done; }, 2000, "the BURST_OVERHEAD write");
  uint32_t overhead = env.read(MO_REG_BURST_OVERHEAD);
  bool raised_taken = overhead == burst_overhead_word(raised);
  if (!raised_taken && overhead != burst_overhead_word(config))
    fail(format("BURST_OVERHEAD reads 0x%08x after 0x%08x was written over 0x%08x", overhead,
                burst_overhead_word(raised), burst_overhead_word(config)));
  if (raised_taken) config.laser_on_tq = raised.laser_on_tq;
  Cycle enable_from = env.now();
  env.enable(false);
  Cycle enable_to = env.now();
  env.model.set_stopped(false);
  env.run(3100);
  uint32_t control = env.read(MO_REG_CTRL);
  uint32_t enabled = env.read(MO_REG_STATUS);
  if (env.stopped()) return;
  bool running = MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, enabled);
  if (running) {
    calendar.restart(enable_from, enable_to);
  } else {
    env.model.set_stopped(true);
    env.model.set_service_check(false);
  }
  status().figure(format("calendar LLID 0 at phase %u and LLID 1 at phase %u, %u bytes each: bursts of %d TQ as "
                         "checked and %d TQ with the laser on time raised, spacing rule %d and %d TQ",
                         first_phase, second_phase, length, checked_burst, raised_burst,
                         checked_burst + config.guard_tq + 1, raised_burst + config.guard_tq + 1));
  status().figure(format("swap commanded %lld cycles after a boundary with the scheduler stopped, %s 3,000 cycles "
                         "later; BURST_OVERHEAD write answered %s and reads 0x%08x (%s); enable %lld cycles before "
                         "the boundary: CTRL 0x%x, %s",
                         (long long)(calendar.olt(commanded) - boundary), status_bits(checked).c_str(),
                         response_name(write->response), overhead, raised_taken ? "raised" : "kept",
                         (long long)(swap_boundary - calendar.olt(enable_to)), control, status_bits(enabled).c_str()));
  if (!running && !MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, enabled)) {
    fail("the enable neither started the scheduler nor raised a configuration error");
    return;
  }

  // The swap ends at the boundary or before it
  uint32_t ended = 0;
  Cycle cleared = wait_swap_end(env, env.swap_limit(), &ended);
  if (env.stopped()) return;
  if (cleared < 0) {
    fail(format("STATUS.SWAP_PENDING still set %lld cycles after the swap command: the swap neither became active "
                "nor was refused",
                (long long)(env.now() - commanded)));
    return;
  }
  bool refused = MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, ended);
  std::string outcome;
  if (!running) outcome = "the enable was refused with a configuration error";
  else if (refused) outcome = "the swap was refused with a configuration error";
  else outcome = raised_taken ? "the calendar became active under the raised overheads" :
                                "the overhead write was refused and the calendar became active as checked";
  status().figure(format("SWAP_PENDING clear %lld cycles after the boundary, %s: %s",
                         (long long)(calendar.olt(cleared) - swap_boundary), status_bits(ended).c_str(),
                         outcome.c_str()));
  if (running && refused) calendar.refuse_swap();
  if (!calendar.shadow_reads(bank, "in the shadow bank after the swap ended")) return;

  // Several periods on whatever calendar the walkers now run
  int64_t period_cycles = CYCLES_PER_TQ * static_cast<int64_t>(config.cycle_period >> 8);
  env.run(4 * period_cycles);
  status().figure(format("fixed GATEs %d, closest fixed arrivals %s", calendar.gates(),
                         closest == INT64_MAX ? "none" : format("%lld cycles apart", (long long)closest).c_str()));
  if (env.stopped()) return;
  if (running && !refused)
    require(calendar.gates() >= 4, format("only %d fixed GATEs in the four periods after the swap became active",
                                          calendar.gates()));
  else
    require(calendar.gates() == 0, format("%d fixed GATEs from a calendar that never became active",
                                          calendar.gates()));
  if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, ended)) env.clear_cause(MO_IRQ_CONFIG_ERROR);
  if (!running) return;
  calendar_finish(env, calendar);
  calendar_figures(env, calendar);
}

// One ONU reports 21,280 bytes at one TQ a byte, a burst of 21,388 TQ that spans more than five periods of 4,096 TQ,
// while the other reports small amounts. Unless the enable refuses the settings, the long grant gets its GATE and
// every LLID keeps being granted within the long burst plus its service interval.
void long_request(Env& env) {
  OltConfig& config = env.config;
  calendar_tables(config, 2, 0);
  config.cycle_period = 4096u << 8;
  config.laser_on_tq = 8;
  config.laser_off_tq = 8;
  config.sla[0].max_window = 30000;
  for (int llid = 0; llid < 2; llid++) {
    config.llid[llid].sla_index = 0;
    config.llid[llid].poll_interval = 100;
    config.llid[llid].service_interval = 200;
  }
  // The far ONU makes the long request
  const double distances[] = {15.0, 3.0};
  for (double distance : distances) {
    OnuSettings settings;
    settings.distance_km = distance;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 4;
    env.onus.add(settings);
  }
  const int frames = 14;
  const int frame_bytes = 1500;
  const int reported = frames * (frame_bytes + FRAME_GAP_BYTES);
  const uint32_t coding_mult = 0x10000;

  // Up at the usual coding multiplier, then one TQ a byte in the enable that counts
  env.reset(16);
  if (!env.bring_up(false)) return;
  env.write(MO_REG_CTRL, 0);
  env.write(MO_REG_CODING_MULT, coding_mult);
  if (env.read(MO_REG_CODING_MULT) != coding_mult) {
    fail("test error: CODING_MULT did not take with the scheduler stopped");
    return;
  }
  config.coding_mult = coding_mult;
  const int long_tq = config.burst_tq(reported);
  const Cycle long_cycles = CYCLES_PER_TQ * static_cast<Cycle>(long_tq);
  const Cycle service = 64 * CYCLES_PER_TQ * static_cast<Cycle>(config.llid[0].service_interval);
  const Cycle bound = long_cycles + service;
  status().figure(format("REPORT of %d bytes at coding multiplier 0x%x: a burst of %d TQ (%lld cycles) against a "
                         "period of %u TQ; bound on every LLID's time between GATEs %lld cycles",
                         reported, coding_mult, long_tq, (long long)long_cycles, config.cycle_period >> 8,
                         (long long)bound));
  int frames_before = env.control_frames();
  env.enable(true);
  env.run(3100);
  uint32_t state = env.read(MO_REG_STATUS);
  uint32_t control = env.read(MO_REG_CTRL);
  if (env.stopped()) return;
  if (!MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, state)) {
    status().figure(format("enable refused: CTRL 0x%x, %s, %d control frames sent", control,
                           status_bits(state).c_str(), env.control_frames() - frames_before));
    require(MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state),
            "the enable neither started the scheduler nor raised a configuration error");
    require(env.control_frames() == frames_before, "control frames sent after a refused enable");
    return;
  }
  if (!env.register_onus(1500000)) return;
  env.enable(false);
  env.run(50 * MICROSECOND);
  if (env.stopped()) return;

  // The long burst holds every other grant back for longer than a service interval, so the bound replaces the
  // model's service check
  Onu& reporter = env.onus[0];
  Onu& other = env.onus[1];
  env.model.set_service_check(false);
  env.model.set_gate_timeout(static_cast<int>(2 * bound));
  other.start_load(0.02, env.now());
  std::map<int, std::vector<Cycle>> gates;
  Cycle long_gate = -1;
  int long_total = 0, long_length = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS) return;
    gates[frame.llid].push_back(frame.sof_cycle);
    int total = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
    if (frame.llid == reporter.llid() && total >= reported && long_gate < 0) {
      long_gate = frame.sof_cycle;
      long_total = total;
      long_length = message.length_tq;
    }
  };
  Cycle report_end = -1;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (frame.type.opcode == OPCODE_REPORT && frame.llid == reporter.llid() && report_end < 0 &&
        get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH) >= reported)
      report_end = frame.end_cycle;
  };
  Cycle watched_from = env.now();
  reporter.add_frames(0, frame_bytes, frames);
  // A burst on its way up still carries the REPORT from before, so the fiber delay is added
  env.run_until([&] { return report_end >= 0; }, service + reporter.rtt_cycles(), "the REPORT of the long request");
  if (env.stopped()) return;
  while (long_gate < 0 && env.now() < report_end + bound && !env.stopped()) env.step();
  if (env.stopped()) return;
  auto other_gates = [&](Cycle from) {
    return static_cast<int>(std::count_if(gates[other.llid()].begin(), gates[other.llid()].end(),
                                          [&](Cycle cycle) { return cycle >= from; }));
  };
  if (long_gate < 0) {
    fail(format("no GATE for LLID %d's REPORT of %d bytes (a burst of %d TQ) within %lld cycles, and no configuration "
                "error (STATUS 0x%x); LLID %d got %d GATEs meanwhile",
                reporter.llid(), reported, long_tq, (long long)bound, env.read(MO_REG_STATUS), other.llid(),
                other_gates(report_end)));
    return;
  }
  status().figure(format("long GATE %lld cycles after the first REPORT of it: %d bytes, %d TQ (expected %d bytes, %d TQ)",
                         (long long)(long_gate - report_end), long_total, long_length, reported, long_tq));
  require(long_total == reported && long_length == long_tq,
          format("the long GATE grants %d bytes in %d TQ, expected %d bytes in %d TQ", long_total, long_length,
                 reported, long_tq));

  // The long burst and a service interval more
  env.run(long_cycles + service + 20000);
  if (env.stopped()) return;
  Cycle end = env.now();
  for (Onu* onu : {&reporter, &other}) {
    std::vector<Cycle> times;
    for (Cycle cycle : gates[onu->llid()])
      if (cycle >= watched_from) times.push_back(cycle);
    Cycle longest = 0, previous = watched_from;
    for (Cycle cycle : times) {
      longest = std::max(longest, cycle - previous);
      previous = cycle;
    }
    longest = std::max(longest, end - previous);
    status().figure(format("LLID %d: %zu GATEs, longest time without one %lld cycles", onu->llid(), times.size(),
                           (long long)longest));
    require(longest <= bound, format("LLID %d went %lld cycles without a GATE, beyond the long burst and its service "
                                     "interval (%lld cycles)",
                                     onu->llid(), (long long)longest, (long long)bound));
  }
  env.downstream_hook = nullptr;
  env.upstream_hook = nullptr;
  env.finish();
  const auto& samples = env.model.latencies();
  if (!samples.empty())
    status().figure(format("REPORT-to-GATE latency max %lld cycles over %zu REPORTs",
                           (long long)*std::max_element(samples.begin(), samples.end()), samples.size()));
}

}  // namespace

const std::vector<TestCase>& release_calendar_test_cases() {
  static const std::vector<TestCase> cases = {
      {"swap_settings_change", 6000000, swap_settings_change},
      {"long_request", 3000000, long_request},
  };
  return cases;
}

}  // namespace tb
