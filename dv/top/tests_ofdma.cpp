#include "tests_ofdma.h"

#include <algorithm>
#include <functional>
#include <numeric>

#include "tests_ofdma_steps.h"

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;  // 312.5 cycles

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

}  // namespace

// Enabled entries on two assured service levels whose buckets never limit a grant
void ofdma_tables(OfdmaConfig& config, int llids) {
  config.configured_llids = llids;
  config.sla[0] = SlaEntry();
  config.sla[1] = SlaEntry();
  config.sla[1].max_window = 4000;
  for (int index = 0; index < llids; index++) {
    LlidEntry& entry = config.llid[index];
    entry.enable = true;
    entry.poll_interval = 400;
    entry.service_interval = 1000;
    entry.force_report = 0;
    entry.sla_index = static_cast<uint8_t>(index % 2);
  }
}

OfdmaOnu& add_onu(OfdmaEnv& env, Cycle rtt_cycles, double load, int pending_depth) {
  OfdmaOnuSettings settings;
  settings.rtt_cycles = rtt_cycles;
  settings.load_bytes_per_cycle = load;
  settings.pending_depth = pending_depth;
  settings.processing_tq = env.config.proc_margin_tq;
  settings.jitter_tq = env.config.eq_margin_tq;
  return env.onus.add(settings);
}

bool start(OfdmaEnv& env, Cycle registration_timeout) {
  env.reset(16);
  if (!env.bring_up(true)) return false;
  if (!env.register_onus(registration_timeout)) return false;
  env.enable(false);
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  return !env.stopped();
}

bool register_watched_first(OfdmaEnv& env, int watched) {
  for (int index = 0; index < watched; index++) env.onus[index].set_discovery(true);
  env.run_until([&] { return env.model.active_llids() == watched; }, 3000000, "the watched ONUs to register");
  for (int index = 0; index < watched; index++)
    if (env.onus[index].llid() >= watched) fail(format("watched ONU %d registered as LLID %d", index, env.onus[index].llid()));
  if (!env.register_onus(4000000)) return false;
  env.enable(false);
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  for (size_t index = watched; index < env.onus.size(); index++) env.onus[index].set_load(1.0, env.now());
  return !env.stopped();
}

void latency_figures(OfdmaEnv& env) {
  const auto& samples = env.model.latencies();
  if (samples.empty()) {
    status().figure("REPORT-to-GATE latency: no samples");
    return;
  }
  Cycle low = *std::min_element(samples.begin(), samples.end());
  Cycle high = *std::max_element(samples.begin(), samples.end());
  double mean = std::accumulate(samples.begin(), samples.end(), 0.0) / samples.size();
  status().figure(format("REPORT-to-GATE latency: min %lld, mean %.1f, max %lld cycles over %zu REPORTs", (long long)low,
                         mean, (long long)high, samples.size()));
}

void frame_figures(OfdmaEnv& env) {
  const OfdmaModel::Figures& figures = env.model.figures();
  status().figure(format("frames %d, shared by two or more members %d, at most %d members, %d member GATEs checked, "
                         "%.1f blocks per frame",
                         figures.frames, figures.shared_frames, figures.most_members, figures.members_checked,
                         figures.frames ? static_cast<double>(figures.blocks_used) / figures.frames : 0.0));
  if (figures.arrival_error_low <= figures.arrival_error_high)
    status().figure(format("member arrival minus frame time from %d to %d cycles (limit 2), frames delivered %d",
                           figures.arrival_error_low, figures.arrival_error_high, env.upstream.frames_delivered()));
  if (figures.frame_gap_low <= figures.frame_gap_high)
    status().figure(format("frame start after the tail from %lld to %lld cycles, %d frames placed on the tail",
                           (long long)figures.frame_gap_low, (long long)figures.frame_gap_high,
                           figures.tail_bound_frames));
  status().figure(format("grants %d from REPORTs and %d from pending, polls %d, trims %d refunding %lld bytes",
                         figures.grants_from_reports, figures.grants_from_pending, figures.polls, figures.trims,
                         (long long)figures.refunded));
}

void onu_figures(OfdmaEnv& env) {
  int frames = 0, reports = 0, attempts = 0, missed = 0;
  Cycle slack = INT64_MAX;
  for (size_t index = 0; index < env.onus.size(); index++) {
    frames += env.onus[index].frames_sent();
    reports += env.onus[index].reports_sent();
    attempts += env.onus[index].attempts();
    missed += env.onus[index].windows_missed();
    slack = std::min(slack, env.onus[index].shortest_slack());
  }
  status().figure(format("ONUs %zu, frames sent %d, REPORTs %d, REGISTER_REQs %d, discovery windows %d, windows missed "
                         "while processing %d, least slack after processing %lld cycles",
                         env.onus.size(), frames, reports, attempts, env.model.discovery_windows(), missed,
                         slack == INT64_MAX ? -1LL : (long long)slack));
  status().figure(format("upstream payload frames checked %d, downstream data frames %d, control frames %d, "
                         "brx_reset_o strobes checked %d",
                         env.us_sink.payload_checked(), env.data_frames(), env.control_frames(),
                         env.us_source.strobes_seen()));
}

void fixed_class(OfdmaConfig& config, int fixed) {
  config.sla[FIXED_SLA] = SlaEntry();
  config.sla[FIXED_SLA].sla_class = MO_CLASS_FIXED;
  for (int index = 0; index < fixed; index++) config.llid[index].sla_index = FIXED_SLA;
}

bool calendar_bring_up(OfdmaEnv& env, OfdmaCalendar& calendar, const CalendarBank& bank) {
  std::string violation = OfdmaCalendar::violation(env.config, bank);
  if (!violation.empty()) {
    fail("the test calendar would be refused at swap: " + violation);
    return false;
  }
  // REGISTER_REQs keep off the reservation frames that discovery windows span
  for (size_t index = 0; index < env.onus.size(); index++)
    env.onus[index].set_request_filter([&calendar](Cycle arrival, Cycle length) {
      return calendar.clear_of_reservations(calendar.olt(arrival), length);
    });
  env.reset(16);
  if (!env.bring_up(true, [&] { calendar.write_shadow(bank); })) return false;
  calendar.start(bank, env.loaded_at(), env.now());
  return !env.stopped();
}

// The fixed ONUs register one at a time, so that ONU n gets the LLID n the calendar names
bool register_in_order(OfdmaEnv& env, int fixed) {
  for (int index = 0; index < fixed; index++) {
    env.onus[index].set_discovery(true);
    env.run_until([&] { return env.model.active_llids() == index + 1; }, 3000000,
                  format("fixed ONU %d to register", index));
    if (env.stopped()) return false;
    if (env.onus[index].llid() != index) {
      fail(format("test error: fixed ONU %d registered as LLID %d", index, env.onus[index].llid()));
      return false;
    }
  }
  return register_watched_first(env, fixed);
}

// Runs to the middle of a service cycle, so that a swap commanded then takes the boundary after it
void run_to_mid_period(OfdmaEnv& env, OfdmaCalendar& calendar) {
  int64_t now = calendar.olt(env.now());
  int64_t period = calendar.period_of(now);
  int64_t middle = (calendar.boundary(period) + calendar.boundary(period + 1)) / 2;
  if (middle < now + 200) middle = (calendar.boundary(period + 1) + calendar.boundary(period + 2)) / 2;
  env.run(middle - now);
}

// An empty calendar ends the reservations, so that the OLT can go quiet for the counter checks
void calendar_finish(OfdmaEnv& env, OfdmaCalendar& calendar) {
  if (env.stopped()) return;
  calendar.write_shadow(CalendarBank());
  run_to_mid_period(env, calendar);
  calendar.stop(env.now());
  if (!env.swap_tables()) return;
  env.run(CYCLES_PER_TQ * static_cast<Cycle>(env.config.release_lead_tq) + 4 * MAX_FRAME_CYCLES);
  env.finish();
}

void calendar_figures(OfdmaCalendar& calendar) {
  status().figure(format("reservation GATEs %d in %d frames, %d frames received, reservations owed %d, not sent for an "
                         "inactive LLID %d",
                         calendar.gates(), calendar.frames(), calendar.frames_checked(), calendar.required(),
                         calendar.unsent()));
  if (calendar.deviation_low() <= calendar.deviation_high())
    status().figure(format("member arrival minus A from %lld to %lld cycles (limit 2), minus A* from %lld to %lld "
                           "cycles, largest offset from A* %lld cycles and from the exact schedule %.2f cycles",
                           (long long)calendar.deviation_low(), (long long)calendar.deviation_high(),
                           (long long)calendar.offset_low(), (long long)calendar.offset_high(),
                           (long long)std::max(-calendar.offset_low(), calendar.offset_high()),
                           calendar.exact_error_x256() / 256.0));
  else
    fail("no symbols of a reservation frame arrived");
  if (calendar.frame_gaps())
    status().figure(format("smallest gap between neighbouring reservation frames at the receiver %lld cycles over %d "
                           "gaps (guard %d cycles)",
                           (long long)calendar.frame_gap_low(), calendar.frame_gaps(),
                           CYCLES_PER_TQ * calendar.guard_tq()));
  if (!calendar.target_mismatch().empty()) fail(calendar.target_mismatch());
  if (calendar.wait_low() <= calendar.wait_high())
    status().figure(format("reservation wait times %lld to %lld TQ, longest release to GATE %lld cycles",
                           (long long)calendar.wait_low(), (long long)calendar.wait_high(),
                           (long long)calendar.longest_release_to_gate()));
}

namespace {

// The reference method's settings: 35 us processing margin, 10 us equalization, 20 km of RTT range
void reference_settings(OfdmaConfig& config) {
  config.proc_margin_tq = 2188;
  config.eq_margin_tq = 625;
  config.gate_lead_tq = 64;
  config.disc_rtt_range_tq = 12500;
}

// The allocator keeps a frame open only while the tail is ahead of now + frame lead, so ONUs whose REPORTs come a
// few blocks apart share frames only on a busy upstream. Backlogged ONUs on service level 2 keep it busy, and they
// register after the ONUs a test watches, so those get the lowest LLIDs. Their grants are trimmed to 64 blocks and
// fill every frame they open, so the watched ONUs meet mostly behind discovery windows, which the tests keep running
// with no ONU answering them.
constexpr int BACKGROUND_ONUS = 29;

void add_background(OfdmaEnv& env, int watched) {
  env.config.sla[2] = SlaEntry();
  env.config.sla[2].max_window = 16000;
  ofdma_tables(env.config, watched + BACKGROUND_ONUS);
  for (int index = watched; index < watched + BACKGROUND_ONUS; index++) {
    env.config.llid[index].sla_index = 2;
    env.config.llid[index].poll_interval = 16;
    add_onu(env, env.rng.range(0, 12500 * CYCLES_PER_TQ), 0.0, 3);
  }
}

bool start_watched_first(OfdmaEnv& env, int watched) {
  env.reset(16);
  if (!env.bring_up(true)) return false;
  return register_watched_first(env, watched);
}

void start_load(OfdmaEnv& env, double load) {
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_load(load, env.now());
}

void wait_figures(OfdmaEnv& env) {
  for (size_t index = 0; index < env.onus.size(); index++) {
    int llid = env.onus[index].llid();
    if (llid < 0) continue;
    const OfdmaModel::WaitRange& range = env.model.waits(llid);
    if (range.count == 0) continue;
    status().figure(format("ONU %zu (LLID %d, RTT %lld cycles): %d GATEs, wait time %lld to %lld TQ", index + 1, llid,
                           (long long)env.model.rtt(llid), range.count, (long long)range.low, (long long)range.high));
  }
}

// The specification's worked example through the model's own arithmetic, before any RTL is involved
bool worked_example(const OfdmaConfig& config) {
  struct Row {
    int64_t rtt_tq, egress_tq, wait_tq;
  } rows[] = {{6250, 30, 9098}, {9375, 25, 5978}, {12500, 20, 2858}};
  int64_t arrival = config.frame_lead_tq();
  bool good = arrival == 15386;
  for (const auto& row : rows) {
    int64_t target = wait_target_tq(arrival, row.rtt_tq * CYCLES_PER_TQ);
    int64_t wait = target - (row.egress_tq + PCS_TX_LATENCY_TQ);
    good = good && wait == row.wait_tq && target + row.rtt_tq == arrival &&
           implied_arrival_tq(target, row.rtt_tq * CYCLES_PER_TQ) == arrival;
  }
  int64_t latest = wait_target_tq(arrival, 12500 * CYCLES_PER_TQ) - config.wait_minimum_tq() - PCS_TX_LATENCY_TQ;
  good = good && latest == 65;
  // Equal RTTs, GATEs 5 TQ apart
  good = good && wait_target_tq(arrival, 9375 * CYCLES_PER_TQ) - 38 == 5973;
  if (!good) fail("the model does not reproduce the specification's worked example");
  return good;
}

// Tests

void ofdma_three_onu(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  reference_settings(config);
  ofdma_tables(config, 4);
  if (!worked_example(config)) return;
  status().figure(format("worked example: frame lead %d TQ, waits 9,098, 5,978 and 2,858 TQ from the model",
                         config.frame_lead_tq()));

  // 100, 150 and 200 us of propagation round trip, processing 35 us +/- 10 us
  Cycle rtts[] = {6250 * CYCLES_PER_TQ, 9375 * CYCLES_PER_TQ, 12500 * CYCLES_PER_TQ};
  for (Cycle rtt : rtts) add_onu(env, rtt, 0.0);
  add_background(env, 3);
  env.model.set_latency_limit(300, false);
  if (!start_watched_first(env, 3)) return;
  env.enable(true);
  for (int index = 0; index < 3; index++) env.onus[index].set_load(0.01, env.now());
  env.run(3000 * MICROSECOND);
  if (env.stopped()) return;

  // Frames that all three shared
  int full = 0;
  for (const auto& entry : env.model.frame_gates()) {
    int watched = 0;
    for (const auto& gate : entry.second) watched += gate.llid < 3;
    if (watched == 3) full++;
  }
  // How often the three meet depends on the traffic. One frame with all three is what the worked example needs.
  require(full >= 1, "no frame held all three ONUs, so the worked example was never checked");
  status().figure(format("frames with all three ONUs %d", full));
  env.finish();
  wait_figures(env);
  frame_figures(env);
  latency_figures(env);
  onu_figures(env);
}

void ofdma_equal_rtt(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  reference_settings(config);
  ofdma_tables(config, 4);
  if (!worked_example(config)) return;
  Cycle rtt = 9375 * CYCLES_PER_TQ + 3;
  add_onu(env, rtt, 0.0);
  add_onu(env, rtt, 0.0);
  add_background(env, 2);
  env.model.set_latency_limit(300, false);
  if (!start_watched_first(env, 2)) return;
  env.enable(true);
  for (int index = 0; index < 2; index++) env.onus[index].set_load(0.01, env.now());
  env.run(2000 * MICROSECOND);
  if (env.stopped()) return;

  int first = env.onus[0].llid(), second = env.onus[1].llid();
  int pairs = 0;
  int64_t spacing_low = INT64_MAX, spacing_high = INT64_MIN;
  for (const auto& entry : env.model.frame_gates()) {
    const OfdmaModel::MemberGate* one = nullptr;
    const OfdmaModel::MemberGate* two = nullptr;
    for (const auto& gate : entry.second) {
      if (gate.llid == first) one = &gate;
      if (gate.llid == second) two = &gate;
    }
    if (!one || !two) continue;
    pairs++;
    int64_t spacing = two->timestamp_tq - one->timestamp_tq;
    spacing_low = std::min(spacing_low, spacing);
    spacing_high = std::max(spacing_high, spacing);
    if (one->timestamp_tq + one->wait_tq != two->timestamp_tq + two->wait_tq || one->wait_tq - two->wait_tq != spacing)
      fail(format("frame at %lld: waits %lld and %lld TQ for GATEs %lld TQ apart, the targets differ",
                  (long long)entry.first, (long long)one->wait_tq, (long long)two->wait_tq, (long long)spacing));
  }
  require(pairs >= 1, "the two ONUs never shared a frame, so their wait times were never compared");
  if (pairs)
    status().figure(format("%d frames shared by the two ONUs with equal RTTs of %lld cycles, GATE spacing %lld to %lld "
                           "TQ, wait difference equal to the spacing in every one",
                           pairs, (long long)rtt, (long long)spacing_low, (long long)spacing_high));
  env.finish();
  wait_figures(env);
  frame_figures(env);
  latency_figures(env);
}

// GATEs made late by jumbo frames downstream are moved out of their frames. With cancelled_frames set, a frame that
// every member left must retire without a missing-burst event, as a frame with no live member does.
void jumbo_frame_moves(OfdmaEnv& env, bool cancelled_frames) {
  OfdmaConfig& config = env.config;
  reference_settings(config);
  ofdma_tables(config, 4);
  // The far ONU's GATE has the least room before its latest egress, about the GATE lead
  add_onu(env, 400 * CYCLES_PER_TQ, 0.0);
  add_onu(env, 6250 * CYCLES_PER_TQ + 1, 0.0);
  add_onu(env, 12450 * CYCLES_PER_TQ + 2, 0.0);
  env.model.allow_moves(true);
  env.model.set_gate_timeout(8000);
  env.free_global_counter(MO_COUNT_GATE_MOVES);
  env.free_global_counter(MO_COUNT_LATE_GATE_DROPS);
  env.free_llid_counter(MO_STAT_BURSTS_BAD);
  if (cancelled_frames) {
    env.free_llid_counter(MO_STAT_BURSTS_OK);
  } else {
    env.free_global_counter(MO_COUNT_MISSING_BURSTS);
  }
  // A frame whose only member moved still has its entry and strobe
  env.us_source.allow_stray_strobes(true);
  if (!start(env)) return;
  if (cancelled_frames) env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_MISSING_BURST);
  start_load(env, 0.1);
  env.run(300 * MICROSECOND);

  // Jumbo frames downstream until a few GATEs have moved
  uint32_t before = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  env.ds_source.set_mode(MacDownstreamSource::Mode::JUMBO);
  Cycle jumbo_start = env.now();
  uint32_t moves = before;
  while (!env.stopped() && env.now() - jumbo_start < 2000 * MICROSECOND && moves - before < 5) {
    env.run(50 * MICROSECOND);
    moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  }
  env.ds_source.set_mode(MacDownstreamSource::Mode::OFF);
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;
  require(moves > before, "no GATE moved while jumbo frames held the downstream");
  uint32_t dropped = env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS));
  uint32_t missing = env.read(MO_REG_COUNT(MO_COUNT_MISSING_BURSTS));
  status().figure(format("GATE moves %u, late drops %u, missing frames %u, stray strobes %d over %.1f ms of jumbo frames",
                         moves - before, dropped, missing, env.us_source.stray_strobes(),
                         (env.now() - jumbo_start) / 312500.0));
  status().figure(format("frames with a member's blocks unused %d, frames placed beyond the plain lead %d, GATEs "
                         "beyond the latency bound %d, grants never sent %d",
                         env.upstream.frames_with_holes(), env.model.figures().late_placed,
                         env.model.figures().slow_gates, env.model.figures().dropped));
  if (cancelled_frames) {
    // The strobes no GATE explains belong to frames whose every member was moved or dropped
    uint64_t expected = env.model.counts().global[MO_COUNT_MISSING_BURSTS];
    bool cause = env.read(MO_REG_IRQ_CAUSE) >> MO_IRQ_MISSING_BURST & 1;
    status().figure(format("frames that every member left %d, COUNT_MISSING_BURSTS %u (model %llu), "
                           "IRQ_CAUSE.MISSING_BURST %d",
                           env.us_source.stray_strobes(), missing, (unsigned long long)expected, cause));
    require(env.us_source.stray_strobes() > 0, "no frame lost every member to a move");
    require(missing == expected, format("COUNT_MISSING_BURSTS is %u after %d frames lost every member, the model "
                                        "expects %llu",
                                        missing, env.us_source.stray_strobes(), (unsigned long long)expected));
    require(cause == (expected > 0), format("IRQ_CAUSE.MISSING_BURST is %d with %llu missing frames in the model",
                                            cause, (unsigned long long)expected));
  }
  env.finish();
  wait_figures(env);
  frame_figures(env);
  onu_figures(env);
}

void ofdma_shared_frame_move(OfdmaEnv& env) { jumbo_frame_moves(env, false); }

void ofdma_cancelled_frame(OfdmaEnv& env) { jumbo_frame_moves(env, true); }

// Each live member's result in its LLID's counters, with one ONU kept from sending for a while so that its frames go
// missing
void ofdma_member_counters(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int onus = 8;
  ofdma_tables(config, onus);
  for (int index = 0; index < onus; index++) config.llid[index].poll_interval = 40;
  for (int index = 0; index < onus; index++) add_onu(env, (500 + 1500 * index) * CYCLES_PER_TQ + index % 5, 0.1);
  env.model.set_latency_limit(300, false);
  if (!start(env)) return;
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  OfdmaOnu& muted = env.onus[3];
  muted.set_load(0.0, env.now());
  env.model.allow_missing_llid(muted.llid(), true);
  muted.set_mute(true);
  env.run(600 * MICROSECOND);
  muted.set_mute(false);
  muted.set_load(0.1, env.now());
  env.run(300 * MICROSECOND);
  if (env.stopped()) return;

  // Counters read once nothing is in flight
  if (!env.quiesce()) return;
  const ModelCounts& counts = env.model.counts();
  uint64_t ok_model = 0, bad_model = 0, ok_design = 0, bad_design = 0;
  std::string differing;
  for (size_t index = 0; index < env.onus.size() && !env.stopped(); index++) {
    int llid = env.onus[index].llid();
    uint32_t ok = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_OK);
    uint32_t bad = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_BAD);
    ok_design += ok;
    bad_design += bad;
    ok_model += counts.llid[llid][MO_STAT_BURSTS_OK];
    bad_model += counts.llid[llid][MO_STAT_BURSTS_BAD];
    if (ok != counts.llid[llid][MO_STAT_BURSTS_OK] || bad != counts.llid[llid][MO_STAT_BURSTS_BAD])
      differing += format(" LLID %d %u/%u (model %llu/%llu)", llid, ok, bad,
                          (unsigned long long)counts.llid[llid][MO_STAT_BURSTS_OK],
                          (unsigned long long)counts.llid[llid][MO_STAT_BURSTS_BAD]);
  }
  status().figure(format("member results over %zu LLIDs: BURSTS_OK %llu (model %llu), BURSTS_BAD %llu (model %llu), "
                         "missing frames %llu, frames %d",
                         env.onus.size(), (unsigned long long)ok_design, (unsigned long long)ok_model,
                         (unsigned long long)bad_design, (unsigned long long)bad_model,
                         (unsigned long long)counts.global[MO_COUNT_MISSING_BURSTS], env.model.figures().frames));
  require(bad_model > 0, "no member result of the muted ONU was missing");
  require(differing.empty(), "per-LLID burst counters (BURSTS_OK/BURSTS_BAD) differ from the members' results:" +
                                 differing);
  env.finish();
  frame_figures(env);
  latency_figures(env);
}

void ofdma_saturated(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  // Every LLID holds one grant, so the upstream stays busy only when the grants of one loop fill the frame lead
  ofdma_tables(config, 64);
  // Half the LLIDs ask for more than 64 blocks hold, so their grants are trimmed
  config.sla[0].max_window = 16000;
  config.sla[1].max_window = 3000;
  config.disc_random_base_tq = 0x4000;
  for (int index = 0; index < 64; index++) config.llid[index].poll_interval = 16;
  for (int index = 0; index < 64; index++) add_onu(env, env.rng.range(0, 12500 * CYCLES_PER_TQ), 0.0, 3);
  env.model.set_latency_limit(300, false);
  if (!start(env)) return;
  start_load(env, 1.0);
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;
  OfdmaModel::Figures warm = env.model.figures();
  env.run(1000 * MICROSECOND);
  if (env.stopped()) return;
  const OfdmaModel::Figures& figures = env.model.figures();

  // Placement is judged when a frame starts, so the frames counted here are those that started in the interval.
  // The 32 trimmed grants of one loop open a frame each, more than the 22 frames that fit in the 14,034 TQ frame
  // lead, so under backlog every frame should find the tail ahead of now + frame lead.
  int frames = figures.frames_started - warm.frames_started;
  int packed = figures.tail_bound_frames - warm.tail_bound_frames;
  int placed = figures.frames - warm.frames;
  double blocks = placed ? static_cast<double>(figures.blocks_used - warm.blocks_used) / placed : 0.0;
  status().figure(format("1 ms with 64 LLIDs backlogged: %d frames started, %d of them placed on the tail, %d frames "
                         "placed, %.1f of 64 blocks used per frame placed, %d trims",
                         frames, packed, placed, blocks, figures.trims - warm.trims));
  require(frames > 0 && packed >= frames * 9 / 10,
          format("only %d of %d frames were placed on the tail under backlog", packed, frames));
  require(figures.trims > warm.trims, "no grant was trimmed to 64 blocks");
  env.finish();
  frame_figures(env);
  latency_figures(env);
  onu_figures(env);
}

void ofdma_fast_grant_256(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, NUM_LLIDS);
  for (int index = 0; index < NUM_LLIDS; index++) {
    config.llid[index].poll_interval = 500;
    config.llid[index].service_interval = 2000;
  }
  config.sla[1].max_window = 2000;
  // The widest random range whose window still fits 65,535 TQ, so one window registers most of the population
  config.disc_random_base_tq = 0xC000;
  config.disc_max_exponent = 0;
  for (int index = 0; index < NUM_LLIDS; index++)
    add_onu(env, env.rng.range(0, 12500 * CYCLES_PER_TQ), 0.0, static_cast<int>(env.rng.range(2, 6)));
  env.model.set_latency_limit(300, false);
  if (!start(env, 6000000)) return;
  status().figure(format("256 ONUs registered by cycle %lld through %d discovery windows", (long long)env.now(),
                         env.model.discovery_windows()));

  // The 32 nearest ONUs turn busy among the polled rest
  std::vector<int> by_distance(env.onus.size());
  std::iota(by_distance.begin(), by_distance.end(), 0);
  std::sort(by_distance.begin(), by_distance.end(),
            [&](int a, int b) { return env.onus[a].rtt_cycles() < env.onus[b].rtt_cycles(); });
  for (int rank = 0; rank < 32; rank++) env.onus[by_distance[rank]].set_load(0.05, env.now());
  env.run(2000 * MICROSECOND);
  if (env.stopped()) return;
  // The model checks every REPORT-driven GATE against the bound. How many there are depends on how far the polls of
  // the idle LLIDs push the tail ahead, so we only ask that the check ran.
  require(!env.model.latencies().empty(), "no REPORT-driven grant among 256 LLIDs, so the latency bound was never checked");
  env.finish();
  latency_figures(env);
  frame_figures(env);
  onu_figures(env);
}

void ofdma_registration(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 16);
  // A narrow random range, so the first windows collide and the backoff climbs
  config.disc_random_base_tq = 64;
  config.disc_max_exponent = 6;
  Cycle rtts[] = {0, 12500 * CYCLES_PER_TQ, env.rng.range(1, 12499 * CYCLES_PER_TQ),
                  env.rng.range(1, 12499 * CYCLES_PER_TQ)};
  for (int index = 0; index < 16; index++) add_onu(env, rtts[index % 4], 0.0, static_cast<int>(env.rng.range(2, 6)));
  std::vector<int> exponents;
  env.downstream_hook = [&](const DownstreamFrame&, const DownstreamMpcp& message) {
    if (!message.discovery()) return;
    int exponent = 0;
    while ((config.disc_random_base_tq << exponent) < message.random_range && exponent < 15) exponent++;
    exponents.push_back(exponent);
  };
  env.reset(16);
  if (!env.bring_up(true)) return;
  if (!env.register_onus(4000000)) return;
  Cycle registered = env.now();
  env.run_until([&] { return !exponents.empty() && exponents.back() == 0; }, 3000000, "the backoff to fall to 0");
  env.enable(false);
  if (env.stopped()) return;
  start_load(env, 0.05);
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  int rises = 0, falls = 0;
  std::string sequence;
  for (size_t index = 0; index < exponents.size(); index++) {
    sequence += format("%s%d", index ? " " : "", exponents[index]);
    if (index && exponents[index] > exponents[index - 1]) rises++;
    if (index && exponents[index] < exponents[index - 1]) falls++;
  }
  uint64_t collisions = env.model.counts().global[MO_COUNT_COLLISIONS];
  status().figure(format("16 ONUs with RTTs from 0 to %lld cycles registered by cycle %lld", (long long)rtts[1],
                         (long long)registered));
  status().figure(format("discovery windows %zu, collisions %llu, backoff exponents by window: %s", exponents.size(),
                         (unsigned long long)collisions, sequence.c_str()));
  require(collisions >= 2 && rises >= 1 && falls >= 1, "the backoff did not both rise and fall through collisions");
  env.finish();
  frame_figures(env);
  latency_figures(env);
  onu_figures(env);
}

// One enable attempt that the OFDMA checks must refuse, with nothing sent
bool ofdma_refused(OfdmaEnv& env, const std::string& what) {
  env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_CONFIG_ERROR);
  int frames = env.control_frames();
  env.write(MO_REG_CTRL, MO_FIELD_SET(MO_CTRL_SCHED_ENABLE, 1));
  // The checks take at most 1,024 cycles
  env.run(3100);
  uint32_t control = env.read(MO_REG_CTRL);
  uint32_t state = env.read(MO_REG_STATUS);
  uint32_t cause = env.read(MO_REG_IRQ_CAUSE);
  bool ok = !MO_FIELD_GET(MO_CTRL_SCHED_ENABLE, control) && !MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, state) &&
            MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state) && (cause >> MO_IRQ_CONFIG_ERROR & 1) &&
            env.control_frames() == frames;
  if (!ok)
    fail(format("enable with %s: CTRL 0x%x, STATUS 0x%x, IRQ_CAUSE 0x%03x, %d control frames sent; expected the "
                "enable cleared, the configuration error raised and nothing sent",
                what.c_str(), control, state, cause, env.control_frames() - frames));
  env.write(MO_REG_CTRL, 0);
  env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_CONFIG_ERROR);
  return ok;
}

void write_ofdma_settings(OfdmaEnv& env, const OfdmaConfig& config) {
  env.write(MO_REG_RELEASE_LEAD, config.release_lead_tq);
  env.write(MO_REG_OFDMA_SYMBOL, config.symbol_tq);
  env.write(MO_REG_OFDMA_BLOCK_RECIP, config.block_recip);
  env.write(MO_REG_OFDMA_FRAME, config.frame_symbols);
}

// The OFDMA enable checks: each bad setting is refused, and the longest frame a request carries is taken
void ofdma_enable_refused(OfdmaEnv& env) {
  reference_settings(env.config);
  ofdma_tables(env.config, 2);
  env.reset(16);
  if (!env.bring_up(false)) return;
  env.write(MO_REG_CTRL, 0);

  const OfdmaConfig good = env.config;
  struct Case {
    const char* what;
    std::function<void(OfdmaConfig&)> change;
  };
  const Case cases[] = {
      {"a symbol time of zero", [](OfdmaConfig& c) { c.symbol_tq = 0; }},
      {"a frame of zero symbols", [](OfdmaConfig& c) { c.frame_symbols = 0; }},
      {"a block reciprocal of zero", [](OfdmaConfig& c) { c.block_recip = 0; }},
      {"a frame of 65,536 TQ",
       [](OfdmaConfig& c) {
         c.symbol_tq = 512;
         c.frame_symbols = 128;
       }},
      {"a frame of 65,790 TQ",
       [](OfdmaConfig& c) {
         c.symbol_tq = 258;
         c.frame_symbols = 255;
       }},
      {"the release lead 1 TQ below the OFDMA minimum",
       [](OfdmaConfig& c) {
         c.release_lead_tq = static_cast<uint32_t>(c.min_release_lead_tq() + c.eq_margin_tq - 1);
       }},
  };
  int refusals = 0;
  for (const Case& item : cases) {
    OfdmaConfig bad = good;
    item.change(bad);
    if (bad.ofdma_violation().empty()) {
      fail(format("testbench case %s breaks no enable rule", item.what));
      return;
    }
    write_ofdma_settings(env, bad);
    bool ok = ofdma_refused(env, item.what);
    write_ofdma_settings(env, good);
    if (!ok || env.stopped()) return;
    refusals++;
  }
  status().figure(format("%d bad OFDMA configurations refused, each with SCHED_ENABLE cleared, CONFIG_ERROR raised "
                         "and no GATE sent",
                         refusals));

  // 257 x 255 = 65,535 TQ is the longest frame a request carries
  OfdmaConfig longest = good;
  longest.symbol_tq = 257;
  longest.frame_symbols = 255;
  require(longest.ofdma_violation().empty(), "the longest frame breaks an enable rule in the testbench");
  write_ofdma_settings(env, longest);
  env.write(MO_REG_CTRL, MO_FIELD_SET(MO_CTRL_SCHED_ENABLE, 1));
  Cycle enabled = env.now();
  env.run_until([&] { return MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, env.read(MO_REG_STATUS)) != 0; }, 1100,
                "STATUS.SCHED_RUNNING with a 65,535 TQ frame");
  if (env.stopped()) return;
  require(!MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, env.read(MO_REG_STATUS)), "STATUS.CONFIG_ERROR after a good enable");
  status().figure(format("a 65,535 TQ frame running %lld cycles after its enable", (long long)(env.now() - enabled)));
  env.write(MO_REG_CTRL, 0);
  write_ofdma_settings(env, good);
  env.finish();
}

// Downstream load

// Eight loaded ONUs in pairs of equal RTT under 9,600-byte downstream frames for 2 ms. Every REPORT-to-GATE latency
// is at most 300 cycles plus the rest of the data frame in flight.
void ofdma_fast_grant_loaded(OfdmaEnv& env) {
  ofdma_tables(env.config, 8);
  for (int pair = 0; pair < 4; pair++) {
    Cycle rtt = env.rng.range(0, 12500 * CYCLES_PER_TQ);
    add_onu(env, rtt, 0.4);
    add_onu(env, rtt, 0.4);
  }
  if (!start(env)) return;
  env.model.set_latency_limit(300, true);
  env.ds_source.set_mode(MacDownstreamSource::Mode::JUMBO);
  // A frame lead of about 14,000 TQ gives each ONU one REPORT in about 250 us
  env.run(2000 * MICROSECOND);
  require(env.model.latencies().size() >= 40, "fewer than 40 REPORT-to-GATE samples");
  require(env.data_frames() >= 50, "the downstream carried fewer than 50 jumbo frames");
  env.finish();
  latency_figures(env);
  frame_figures(env);
  onu_figures(env);
}

// PCS ready dropped at random, inside frames and at phase 0, with random downstream data
void ofdma_ds_backpressure(OfdmaEnv& env) {
  ofdma_tables(env.config, 4);
  // A jumbo frame behind ready gaps takes up to twice its 2,400 cycles, so GATEs get a longer lead
  env.config.gate_lead_tq = 1200;
  for (int index = 0; index < 4; index++) add_onu(env, env.rng.range(0, 12500 * CYCLES_PER_TQ), 0.4);
  env.ds_sink.set_gaps(0.25, 3);
  env.ds_source.set_mode(MacDownstreamSource::Mode::RANDOM, 0.01);
  // Ready gaps stretch every frame, so only the GATE deadline bounds the latency here
  env.model.set_latency_limit(1 << 30, false);
  env.model.set_gate_timeout(6000);
  if (!start(env)) return;
  env.run(500 * MICROSECOND);
  require(env.data_frames() > 20, "fewer than 20 downstream data frames under backpressure");
  env.finish();
  latency_figures(env);
  frame_figures(env);
  onu_figures(env);
}

// Reservation frames

void ofdma_fixed_frames(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int fixed = 4;
  // A period of 7,812 + 52/256 TQ moves the boundary by one cycle phase a period, so A* takes every phase
  config.cycle_period = (7812u << 8) | 52;
  // One reservation alone at 20 km and a group of three at 0, 9 and 17 km, whose RTT phases round both ways
  const Cycle rtts[] = {12500 * CYCLES_PER_TQ, 0, 5625 * CYCLES_PER_TQ + 2, 10625 * CYCLES_PER_TQ + 4};
  for (Cycle rtt : rtts) add_onu(env, rtt, 0.01, 8);
  add_background(env, fixed);
  fixed_class(config, fixed);
  env.model.set_latency_limit(300, false);
  CalendarBank bank = {{0, 1000, 1500}, {1, 4500, 3000}, {2, 4500, 800}, {3, 4500, 2000}};

  // The group's blocks from the allocation rule, before the design is involved
  std::vector<OfdmaCalendar::Group> groups = OfdmaCalendar::groups(config, bank);
  std::string ranges;
  for (const auto& group : groups) {
    ranges += format(" phase %u:", group.phase_tq);
    for (const auto& member : group.members)
      ranges += format(" LLID %d blocks %d-%d", member.entry.llid, member.block_first, member.block_last);
  }
  status().figure("reservation frames from the calendar:" + ranges);
  require(groups.size() == 2 && groups[1].members.size() == 3 && groups[0].members[0].block_last == 8 &&
              groups[1].members[2].block_first == 23 && groups[1].members[2].block_last == 34,
          "the model's block ranges differ from the hand calculation (0-8, and 0-17, 18-22, 23-34)");

  OfdmaCalendar calendar(env);
  if (!calendar_bring_up(env, calendar, bank)) return;
  if (!register_in_order(env, fixed)) return;

  Cycle begin = env.now();
  int gates_before = calendar.gates();
  env.run(10000 * MICROSECOND);
  if (env.stopped()) return;
  int periods = static_cast<int>((env.now() - begin) / (125 * MICROSECOND));
  int gates = calendar.gates() - gates_before;
  status().figure(format("10 ms with %d backlogged LLIDs: %d periods, %d reservation GATEs", BACKGROUND_ONUS, periods,
                         gates));
  require(gates >= fixed * (periods - 3),
          format("only %d reservation GATEs in %d periods of %d entries", gates, periods, fixed));
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  status().figure(format("cycle phases of A* received: %s%s%s%s%s", calendar.phases_seen() & 1 ? "0 " : "",
                         calendar.phases_seen() & 2 ? "1 " : "", calendar.phases_seen() & 4 ? "2 " : "",
                         calendar.phases_seen() & 8 ? "3 " : "", calendar.phases_seen() & 16 ? "4" : ""));
  require(calendar.phases_seen() == 0x1F, "the reservation frames did not take every cycle phase of A*");
  frame_figures(env);
  latency_figures(env);
  onu_figures(env);
}

// Six reservation frames at the smallest spacing the swap check takes (L + guard + 1 TQ), and the one gap that takes a
// dynamic frame (2L + 2 guards + 3 TQ) across the period's end, which the period's fraction makes 1 or 2 cycles longer.
// The receiver must see the guard between neighbouring frames, and the gaps must take the dynamic frames of six
// backlogged ONUs.
void ofdma_reservation_spacing(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int fixed = 2;
  // Six backlogged ONUs want about two frames a period, more than the one gap holds
  const Cycle rtts[] = {12500 * CYCLES_PER_TQ,    6250 * CYCLES_PER_TQ + 2, 3125 * CYCLES_PER_TQ + 4,
                        9375 * CYCLES_PER_TQ + 1, 11000 * CYCLES_PER_TQ + 3, 1500 * CYCLES_PER_TQ,
                        7800 * CYCLES_PER_TQ + 2, 4400 * CYCLES_PER_TQ + 1};
  for (Cycle rtt : rtts) add_onu(env, rtt, 0.01, 16);
  ofdma_tables(config, 8);
  fixed_class(config, fixed);
  // The receiver is free of reservations only in the one gap of each period, so the random range spans a period
  // for every ONU to find room for its REGISTER_REQ there
  config.disc_random_base_tq = 4608;
  int frame = config.frame_tq();
  uint32_t spacing = static_cast<uint32_t>(frame + config.guard_tq + 1);
  uint32_t dynamic_gap = static_cast<uint32_t>(2 * frame + 2 * config.guard_tq + 3);
  config.cycle_period = ((5 * spacing + dynamic_gap) << 8) | 52;
  CalendarBank bank;
  for (uint32_t index = 0; index < 6; index++) bank.push_back({static_cast<int>(index % fixed), index * spacing, 600});
  status().figure(format("frames of %d TQ every %u TQ, dynamic gap %u TQ, period %u + 52/256 TQ", frame, spacing,
                         dynamic_gap, 5 * spacing + dynamic_gap));

  OfdmaCalendar calendar(env);
  if (!calendar_bring_up(env, calendar, bank)) return;
  if (!register_in_order(env, fixed)) return;

  Cycle begin = env.now();
  int dynamic_before = env.model.figures().frames_started;
  int gaps_before = calendar.frame_gaps();
  env.run(3000 * MICROSECOND);
  if (env.stopped()) return;
  int periods = static_cast<int>((env.now() - begin) * 256 / (CYCLES_PER_TQ * static_cast<int64_t>(config.cycle_period)));
  int dynamic = env.model.figures().frames_started - dynamic_before;
  status().figure(format("%d periods: %d dynamic frames, %d neighbouring reservation frames received", periods, dynamic,
                         calendar.frame_gaps() - gaps_before));
  // Members of several ONUs share a frame, so frames are fewer than the gaps. The model's placement check puts each
  // frame in the first gap it fits.
  require(2 * dynamic >= periods, format("only %d dynamic frames in %d periods with one dynamic gap each", dynamic,
                                         periods));
  require(calendar.frame_gaps() - gaps_before >= 4 * periods,
          format("only %d neighbouring reservation frames in %d periods", calendar.frame_gaps() - gaps_before, periods));
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  frame_figures(env);
  onu_figures(env);
}

void ofdma_discovery_reservations(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int fixed = 2;
  ofdma_tables(config, 8);
  fixed_class(config, fixed);
  config.disc_period_tq = 20000;
  config.disc_random_base_tq = 4096;
  config.disc_max_exponent = 4;
  const Cycle rtts[] = {12500 * CYCLES_PER_TQ, 8750 * CYCLES_PER_TQ + 3};
  for (int index = 0; index < 8; index++)
    add_onu(env, index < fixed ? rtts[index] : 12500 * CYCLES_PER_TQ - index, index < fixed ? 0.01 : 0.02, 8);
  CalendarBank bank = {{0, 1000, 800}, {1, 1000, 1200}, {0, 5000, 800}};
  OfdmaCalendar calendar(env);

  // Windows that hold reservation frames, and how far each opens after its discovery GATE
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
      for (const auto& group : calendar.active_groups()) {
        int64_t time = calendar.scheduled(candidate, group);
        inside = inside || (time >= open && time < close);
      }
    if (inside) spanning++;
  };
  if (!calendar_bring_up(env, calendar, bank)) return;
  if (!register_in_order(env, fixed)) return;
  // Discovery again with the reservations running, for ONUs that the first windows did not take
  for (int index = fixed; index < 8; index++) env.onus[index].set_load(0.02, env.now());
  int windows_before = env.model.discovery_windows();
  int spanning_before = spanning;
  env.enable(true);
  env.run(2000 * MICROSECOND);
  env.enable(false);
  if (env.stopped()) return;

  int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(config.release_lead_tq);
  int64_t bound = lead + CYCLES_PER_TQ * static_cast<int64_t>(config.cycle_period) / 256;
  status().figure(format("%d discovery windows, %d of them over reservation frames (%d while every ONU was registered), "
                         "latest window open %lld cycles after its GATE, bound %lld cycles",
                         env.model.discovery_windows(), spanning, spanning - spanning_before, (long long)latest_open,
                         (long long)bound));
  status().figure(format("smallest discovery GATE timestamp to window open %lld TQ, proc_margin_tq + eq_margin_tq %d TQ",
                         (long long)env.model.figures().discovery_lead_low, config.wait_minimum_tq()));
  require(latest_open <= bound, format("a discovery window opens %lld cycles after its GATE, beyond the %lld the "
                                       "reservations allow",
                                       (long long)latest_open, (long long)bound));
  require(spanning >= 2, format("only %d discovery windows held reservation frames", spanning));
  require(env.model.discovery_windows() > windows_before, "no discovery window while the reservations ran");
  const ModelCounts& counts = env.model.counts();
  status().figure(format("collisions %llu, damaged fixed bursts %llu", (unsigned long long)counts.global[MO_COUNT_COLLISIONS],
                         (unsigned long long)counts.global[MO_COUNT_DAMAGED_FIXED]));
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  frame_figures(env);
  onu_figures(env);
}

// Corner cases of the requirements

void ofdma_timestamp_wrap_frame(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 8);
  config.sla[0].max_window = 16000;
  config.sla[1].max_window = 16000;
  for (int index = 0; index < 8; index++) config.llid[index].poll_interval = 16;
  // One RTT for every ONU, so that each ONU clock wraps at the same place in the frames. A short RTT range keeps the
  // frame lead below what eight trimmed grants fill, so the frames stay back to back across the wrap.
  config.disc_rtt_range_tq = 2000;
  for (int index = 0; index < 8; index++) add_onu(env, 900 * CYCLES_PER_TQ + 2, 0.0, 3);
  // The wrap comes after registration, with every ONU backlogged and the frames back to back
  config.time_load = 0u - 200000u;
  int64_t wrap = (int64_t(1) << 32) * CYCLES_PER_TQ;

  int frames_across = 0, onu_spans = 0, gates_across = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS) return;
    uint32_t target = message.timestamp + message.start;
    if (static_cast<uint64_t>(target) + message.length_tq > (uint64_t(1) << 32)) onu_spans++;
    if (target < message.timestamp) gates_across++;
  };
  env.burst_hook = [&](const UpstreamBurst& burst, Cycle now) {
    if (burst.onu != FRAME_BURST) return;
    int64_t arrival = env.olt_time(now) - PCS_RX_LATENCY_CYCLES;
    if (arrival < wrap && arrival + config.frame_cycles() > wrap) frames_across++;
  };
  env.model.set_latency_limit(300, false);
  if (!start(env)) return;
  Cycle wrap_cycle = wrap - env.olt_time(0);
  status().figure(format("registered by cycle %lld, the MPCP clock wraps at cycle %lld", (long long)env.now(),
                         (long long)wrap_cycle));
  require(env.now() + 100 * MICROSECOND < wrap_cycle, "registration ran past the clock wrap");
  start_load(env, 1.0);
  env.run_until([&] { return env.now() > wrap_cycle + 300 * MICROSECOND; }, 4000000, "the clock wrap");
  if (env.stopped()) return;
  status().figure(format("frames across the wrap at the receiver %d, member grants across the wrap of the ONU clock "
                         "%d, GATEs sent before the wrap for a target after it %d",
                         frames_across, onu_spans, gates_across));
  require(frames_across > 0, "no frame spans the wrap of the MPCP clock at the receiver");
  require(onu_spans > 0, "no member grant spans the wrap of its ONU clock");
  require(gates_across > 0, "no GATE was sent before the wrap for a target after it");
  env.finish();
  frame_figures(env);
  latency_figures(env);
  onu_figures(env);
}

void ofdma_report_all_bits_zero(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 2);
  // A poll interval well beyond the frame lead, so the poll is not due as soon as the REPORT arrives
  config.llid[0].poll_interval = 400;
  config.llid[0].service_interval = 1000;
  add_onu(env, 3000 * CYCLES_PER_TQ + 1, 0.4);
  env.model.set_latency_limit(300, false);
  int llid = -1;
  int zero_reports = 0;
  Cycle next_gate = 0, last_gate = 0;
  bool next_is_poll = false;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid != llid || next_gate) return;
    if (!zero_reports) {
      last_gate = frame.sof_cycle;
      return;
    }
    next_gate = frame.sof_cycle;
    int64_t total = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
    next_is_poll = message.bitmap == 0 && total == 0 && message.force_report == 0xFF;
  };
  if (!start(env)) return;
  llid = env.onus[0].llid();
  env.run(100 * MICROSECOND);

  // The ONU's REPORTs carry every bitmap bit, as its GATEs force them, so an empty queue gives eight zero lengths
  Cycle zero_at = 0;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (!frame.type.good || frame.type.opcode != OPCODE_REPORT || frame.llid != llid) return;
    bool zero = frame.bytes[REPORT_OFS_BITMAP] == 0xFF && frame.bytes[REPORT_OFS_QUEUE_COUNT] == 8;
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      zero = zero && get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH + 2 * queue) == 0;
    if (zero && !zero_reports++) zero_at = frame.end_cycle;
  };
  env.onus[0].set_load(0, env.now());
  env.onus[0].flush_queues();
  env.run_until([&] { return next_gate != 0; }, 1000 * MICROSECOND, "a GATE after the all-zero REPORT");
  if (env.stopped()) return;

  // The interval counts from the last grant, whose GATE came shortly after it. The poll may come up to 63 TQ early.
  Cycle interval = static_cast<Cycle>(config.llid[0].poll_interval) * 64 * CYCLES_PER_TQ;
  status().figure(format("all-zero REPORT at cycle %lld, next GATE %lld cycles later (%s) and %lld cycles after the "
                         "GATE before the REPORT, poll interval %lld cycles",
                         (long long)zero_at, (long long)(next_gate - zero_at), next_is_poll ? "a poll" : "not a poll",
                         (long long)(next_gate - last_gate), (long long)interval));
  require(next_is_poll, "the GATE after the all-zero REPORT is not a poll, so the REPORT sized a grant");
  require(next_gate - last_gate >= interval - 63 * CYCLES_PER_TQ - 300,
          format("the poll came %lld cycles after the last GATE, inside the poll interval of %lld",
                 (long long)(next_gate - last_gate), (long long)interval));

  env.onus[0].set_load(0.4, env.now());
  int grants = env.model.figures().grants_from_reports;
  env.run(300 * MICROSECOND);
  require(env.model.figures().grants_from_reports > grants, "no grant after traffic came back");
  env.finish();
  frame_figures(env);
  latency_figures(env);
}

void ofdma_jumbo_move_tag(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  reference_settings(config);
  ofdma_tables(config, 2);
  // Far enough that the GATE has about 110 TQ before its latest egress, less than a 9,600-byte frame
  OfdmaOnu& onu = add_onu(env, 12450 * CYCLES_PER_TQ + 2, 0.1);
  env.model.allow_moves(true);
  env.model.set_gate_timeout(8000);
  env.model.set_latency_limit(300, true);
  env.us_source.allow_stray_strobes(true);
  std::vector<Cycle> strobes;
  env.cycle_hook = [&](Cycle now) {
    if (env.top->brx_reset_o) strobes.push_back(now);
  };
  if (!start(env)) return;
  env.run(100 * MICROSECOND);
  if (env.stopped()) return;

  // A jumbo frame right after a REPORT that asks for data, so the member GATE cannot leave in time
  int llid = onu.llid();
  Cycle report_end = -1;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (report_end >= 0 || !frame.type.good || frame.type.opcode != OPCODE_REPORT || frame.llid != llid) return;
    bool data = false;
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      data = data || get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH + 2 * queue) != 0;
    if (!data) return;
    report_end = frame.end_cycle;
    env.ds_source.queue_frame(MAX_FRAME_BYTES);
  };
  int64_t moved_arrival = -1;
  Cycle moved_gate = -1, after_gate = -1;
  bool after_data = false;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (report_end < 0 || message.opcode != OPCODE_GATE || message.discovery() || frame.llid != llid) return;
    int64_t timestamp = unwrap_tq(message.timestamp, env.olt_time(env.now()) / CYCLES_PER_TQ);
    int64_t target = timestamp + static_cast<int32_t>(message.start);
    if (moved_gate < 0) {
      moved_gate = frame.sof_cycle;
      moved_arrival = CYCLES_PER_TQ * implied_arrival_tq(target, env.model.rtt(llid));
    } else if (after_gate < 0) {
      after_gate = frame.sof_cycle;
      after_data = message.bitmap != 0;
    }
  };
  // The REPORT the ONU sends in the moved grant, which the completion with the grant's own tag must let through
  Cycle moved_report = -1;
  env.run_until([&] { return moved_gate >= 0; }, 2000 * MICROSECOND, "the GATE of the grant behind the jumbo frame");
  if (env.stopped()) return;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (moved_report >= 0 || !frame.type.good || frame.type.opcode != OPCODE_REPORT || frame.llid != llid) return;
    if (env.olt_time(frame.sof_cycle) - PCS_RX_LATENCY_CYCLES < moved_arrival - 2) return;
    moved_report = frame.end_cycle;
  };
  env.run_until([&] { return after_gate >= 0; }, 600 * MICROSECOND, "the GATE after the moved grant");
  if (env.stopped()) return;
  env.run(200 * MICROSECOND);

  // The frame the grant left keeps its entry and strobe, and no member GATE names it
  int64_t plain = env.olt_time(report_end) + CYCLES_PER_TQ * config.frame_lead_tq();
  int64_t move_lead = CYCLES_PER_TQ * static_cast<int64_t>(config.frame_lead_tq() + MOVE_LEAD_TQ);
  std::vector<int64_t> left;
  for (Cycle strobe : strobes) {
    if (strobe < report_end) continue;
    int64_t arrival = env.olt_time(strobe) - PCS_RX_LATENCY_CYCLES + config.brx_lead_cycles;
    if (!env.model.frame_gates().count(arrival)) left.push_back(arrival);
  }
  status().figure(format("REPORT end at cycle %lld, GATE of the moved grant at %lld for the frame at %lld (%lld cycles "
                         "after the unmoved frame lead), frames left without a member %zu",
                         (long long)report_end, (long long)moved_gate, (long long)moved_arrival,
                         (long long)(moved_arrival - plain), left.size()));
  require(left.size() == 1, format("%zu frames with a strobe and no member GATE, expected the one the grant left",
                                   left.size()));
  require(env.us_source.stray_strobes() == static_cast<int>(left.size()),
          format("%d strobes for no frame the GATEs placed", env.us_source.stray_strobes()));
  if (left.size() == 1) {
    status().figure(format("frame left at %lld, moved grant in the frame at %lld", (long long)left[0],
                           (long long)moved_arrival));
    require(moved_arrival != left[0], "the moved grant rejoined the frame it left");
    require(left[0] < moved_arrival, "the frame the grant left is after its new frame");
  }
  require(moved_arrival >= env.olt_time(report_end) + move_lead,
          format("the moved grant's frame at %lld is less than the frame lead and 480 TQ after the REPORT at %lld",
                 (long long)moved_arrival, (long long)env.olt_time(report_end)));

  // A completion of the moved member with another tag would leave the LLID in service, and the REPORT sent in the
  // moved frame would wait as the pending request for a completion that never comes
  require(moved_report >= 0, "no REPORT from the moved grant's frame");
  if (moved_report >= 0 && after_gate >= 0) {
    status().figure(format("REPORT in the moved frame at cycle %lld, next GATE %lld cycles later, %s", (long long)moved_report,
                           (long long)(after_gate - moved_report), after_data ? "a data grant" : "a poll"));
    require(after_gate > moved_report && after_gate - moved_report <= 300,
            format("the GATE after the moved grant came %lld cycles after the REPORT in its frame, so the moved "
                   "member's completion did not end the grant",
                   (long long)(after_gate - moved_report)));
  }
  // The move is what the counters must show. The frame it left has no live member, so it raises no missing-burst
  // event.
  env.model.count(MO_COUNT_GATE_MOVES);
  env.finish();
  frame_figures(env);
  latency_figures(env);
}

void ofdma_deregistration_outstanding(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 6);
  for (int index = 0; index < 6; index++) add_onu(env, (1000 + 1500 * index) * CYCLES_PER_TQ + index % 5, 0.3);
  env.model.set_latency_limit(300, false);
  env.model.allow_missing_frames(true);
  if (!start(env)) return;
  env.run(100 * MICROSECOND);
  if (env.stopped()) return;

  // Members of deregistered LLIDs in the frames, and what reached the receiver from them
  struct Event {
    int onu, llid;
    Cycle at;
    int64_t frame;
    bool sent = false;
  };
  std::vector<Event> events;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    for (auto& event : events)
      if (frame.llid == event.llid && frame.type.opcode == OPCODE_REPORT &&
          std::llabs(env.olt_time(frame.sof_cycle) - PCS_RX_LATENCY_CYCLES - event.frame) < config.frame_cycles())
        event.sent = true;
  };

  // The first ONU has sent in its grant before it hears of the deregistration, the second has not
  Cycle windows[][2] = {{150, 2000}, {0, 0}};
  for (int pick = 0; pick < 2 && !env.stopped(); pick++) {
    OfdmaOnu& onu = env.onus[pick];
    int llid = onu.llid();
    Cycle up = onu.rtt_cycles() - onu.rtt_cycles() / 2;
    Cycle hears = onu.rtt_cycles() / 2 + CYCLES_PER_TQ * (PCS_TX_LATENCY_TQ + config.proc_margin_tq +
                                                          config.eq_margin_tq) + 2000;
    Cycle low = pick == 0 ? windows[0][0] : hears;
    Cycle high = pick == 0 ? windows[0][1] : hears + 40000;
    int64_t frame = -1;
    env.run_until(
        [&] {
          int64_t arrival = env.model.next_member_arrival(llid);
          if (arrival < 0) return false;
          Cycle transmit = arrival - env.olt_time(0) - up;
          frame = arrival;
          return transmit - env.now() > low && transmit - env.now() < high;
        },
        2000 * MICROSECOND, format("a member of LLID %d with its frame still to come", llid));
    if (env.stopped()) return;
    env.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(llid));
    env.model.deregister(llid, env.now());
    events.push_back({pick, llid, env.now(), frame});
    env.run(100 * MICROSECOND);
  }
  env.run(200 * MICROSECOND);
  if (env.stopped()) return;

  for (const auto& event : events)
    status().figure(format("LLID %d deregistered at cycle %lld with its member in the frame at %lld, %s", event.llid,
                           (long long)event.at, (long long)event.frame,
                           event.sent ? "which its ONU still used" : "which its ONU left empty"));
  require(events.size() == 2 && events[0].sent && !events[1].sent,
          "the deregistrations did not meet one member that was still used and one that was not");
  for (const auto& event : events) {
    require(env.onus[event.onu].state() == OfdmaOnu::State::UNREGISTERED,
            format("ONU %d still registered after the deregistering REGISTER", event.onu));
    require(!env.model.active(event.llid), format("LLID %d active in the model", event.llid));
  }
  const ModelCounts& counts = env.model.counts();
  status().figure(format("deregistrations %llu, REPORTs from the freed LLIDs dropped as unregistered %llu, frames "
                         "missing %llu, frames with unused blocks %d",
                         (unsigned long long)counts.global[MO_COUNT_DEREGISTRATIONS],
                         (unsigned long long)counts.global[MO_COUNT_UNREGISTERED],
                         (unsigned long long)counts.global[MO_COUNT_MISSING_BURSTS], env.upstream.frames_with_holes()));
  env.finish();
  frame_figures(env);
  latency_figures(env);
}

// LLID 0 alone in one reservation frame and LLIDs 1 and 2 together in another. Each of 0 and 1 is deregistered once
// its reservation GATE has left, so its ONU drops the grant. The first frame then has no live member and retires
// without an event, and the second is judged by LLID 2, which sends on time and counts it.
void ofdma_reservation_deregistered(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int fixed = 3;
  const Cycle rtts[] = {3000 * CYCLES_PER_TQ, 7000 * CYCLES_PER_TQ + 1, 11000 * CYCLES_PER_TQ + 3};
  for (Cycle rtt : rtts) add_onu(env, rtt, 0.01, 8);
  add_background(env, fixed);
  fixed_class(config, fixed);
  env.model.set_latency_limit(300, false);
  CalendarBank bank = {{0, 1000, 1500}, {1, 4500, 1500}, {2, 4500, 1000}};
  OfdmaCalendar calendar(env);
  if (!calendar_bring_up(env, calendar, bank)) return;
  if (!register_in_order(env, fixed)) return;
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  Cycle last_gate[NUM_LLIDS] = {};
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode == OPCODE_GATE && !message.discovery() && frame.llid < NUM_LLIDS)
      last_gate[frame.llid] = frame.sof_cycle;
  };
  const Cycle lead = CYCLES_PER_TQ * static_cast<Cycle>(config.release_lead_tq);
  for (int llid = 0; llid < 2 && !env.stopped(); llid++) {
    Cycle since = env.now();
    env.run_until([&] { return last_gate[llid] > since; }, 400 * MICROSECOND,
                  format("a reservation GATE for LLID %d", llid));
    if (env.stopped()) return;
    uint32_t missing = env.read(MO_REG_COUNT(MO_COUNT_MISSING_BURSTS));
    uint32_t damaged = env.read(MO_REG_COUNT(MO_COUNT_DAMAGED_FIXED));
    env.write(MO_REG_IRQ_CAUSE, (1u << MO_IRQ_MISSING_BURST) | (1u << MO_IRQ_EARLY_LATE));
    env.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(llid));
    env.model.deregister(llid, env.now());
    Cycle deregistered = env.now();

    // Every frame released before the deregistration has passed
    env.run(lead + 4 * config.frame_cycles() + 20000);
    if (env.stopped()) return;
    uint32_t missing_rise = env.read(MO_REG_COUNT(MO_COUNT_MISSING_BURSTS)) - missing;
    uint32_t damaged_rise = env.read(MO_REG_COUNT(MO_COUNT_DAMAGED_FIXED)) - damaged;
    uint32_t cause = env.read(MO_REG_IRQ_CAUSE);
    status().figure(format("LLID %d deregistered %lld cycles after its reservation GATE left (%s): missing bursts "
                           "+%u, damaged fixed +%u, IRQ_CAUSE 0x%03x",
                           llid, (long long)(deregistered - last_gate[llid]),
                           llid == 0 ? "its frame's only member" : "LLID 2 still sends in its frame", missing_rise,
                           damaged_rise, cause));
    require(missing_rise == 0 && damaged_rise == 0 && !(cause >> MO_IRQ_MISSING_BURST & 1),
            format("reservation frame of deregistered LLID %d gave %u missing-burst and %u damaged-fixed events "
                   "(IRQ_CAUSE 0x%03x)",
                   llid, missing_rise, damaged_rise, cause));
  }
  env.downstream_hook = nullptr;
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  frame_figures(env);
}

// Burst counters of the group's LLIDs and the frame events, read from the design and taken from the model at a
// time when no reservation frame is near
struct GroupCounts {
  uint64_t design[5] = {};
  uint64_t model[5] = {};
};

GroupCounts read_group_counts(OfdmaEnv& env, int members) {
  GroupCounts counts;
  const ModelCounts& model = env.model.counts();
  counts.design[0] = env.read(MO_REG_COUNT(MO_COUNT_MISSING_BURSTS));
  counts.design[1] = env.read(MO_REG_COUNT(MO_COUNT_DAMAGED_FIXED));
  counts.model[0] = model.global[MO_COUNT_MISSING_BURSTS];
  counts.model[1] = model.global[MO_COUNT_DAMAGED_FIXED];
  for (int llid = 0; llid < members && !env.stopped(); llid++) {
    // OK and BAD kept in one number, OK + 2^32 x BAD, so that one comparison covers both
    uint64_t ok = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_OK);
    uint64_t bad = env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_BAD);
    counts.design[2 + llid] = ok | bad << 32;
    counts.model[2 + llid] = model.llid[llid][MO_STAT_BURSTS_OK] | model.llid[llid][MO_STAT_BURSTS_BAD] << 32;
  }
  return counts;
}

// Half a period after the group's next frame, when that frame has retired and the one after it is far off
void run_between_frames(OfdmaEnv& env, OfdmaCalendar& calendar, const OfdmaCalendar::Group& group) {
  int64_t now = calendar.olt(env.now());
  int64_t period = calendar.period_of(now);
  while (calendar.scheduled(period, group) < now + 2000) period++;
  int64_t target = (calendar.scheduled(period, group) + calendar.scheduled(period + 1, group)) / 2;
  env.run(target - now);
}

// LLIDs 0, 1 and 2 share one reservation group, in that order. LLID 0, the group's first sending member, is
// deregistered once its reservation GATE has left, while LLIDs 1 and 2 still send in the frames already granted.
// Those frames are on time for LLIDs 1 and 2 and raise no missing-burst event. Then LLID 1, now the first sending
// member, is deregistered the same way while LLID 2's ONU is kept silent, so the frames already granted are missing
// and must still raise their missing-burst and damaged-fixed events, judged by LLID 2. Over each step the events and
// the burst counters of the three LLIDs must rise as the model's do.
void ofdma_reservation_group_deregistered(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int fixed = 3;
  const Cycle rtts[] = {3000 * CYCLES_PER_TQ, 7000 * CYCLES_PER_TQ + 1, 11000 * CYCLES_PER_TQ + 3};
  for (Cycle rtt : rtts) add_onu(env, rtt, 0.01, 8);
  add_background(env, fixed);
  fixed_class(config, fixed);
  env.model.set_latency_limit(300, false);
  CalendarBank bank = {{0, 1000, 1500}, {1, 1000, 1500}, {2, 1000, 1000}};
  std::vector<OfdmaCalendar::Group> groups = OfdmaCalendar::groups(config, bank);
  require(groups.size() == 1 && groups[0].members.size() == 3, "the calendar does not give one group of three");
  if (env.stopped()) return;
  const OfdmaCalendar::Group group = groups[0];
  OfdmaCalendar calendar(env);
  if (!calendar_bring_up(env, calendar, bank)) return;
  if (!register_in_order(env, fixed)) return;
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  Cycle last_gate[NUM_LLIDS] = {};
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode == OPCODE_GATE && !message.discovery() && frame.llid < NUM_LLIDS)
      last_gate[frame.llid] = frame.sof_cycle;
  };
  const Cycle lead = CYCLES_PER_TQ * static_cast<Cycle>(config.release_lead_tq);
  const char* const names[] = {"missing bursts", "damaged fixed", "LLID 0", "LLID 1", "LLID 2"};

  for (int step = 0; step < 2 && !env.stopped(); step++) {
    int first = step;
    OfdmaOnu& silent = env.onus[2];
    run_between_frames(env, calendar, group);
    GroupCounts before = read_group_counts(env, fixed);
    if (env.stopped()) return;

    // The first sending member's GATE and those of the members after it have left
    Cycle since = env.now();
    env.run_until([&] { return last_gate[2] > since && last_gate[first] > since; }, 400 * MICROSECOND,
                  format("reservation GATEs of LLIDs %d to 2", first));
    if (env.stopped()) return;
    env.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(first));
    env.model.deregister(first, env.now());
    Cycle deregistered = env.now();
    if (step == 1) {
      env.model.allow_missing_llid(silent.llid(), true);
      silent.set_mute(true);
    }

    // Every frame granted before the deregistration has passed. LLID 2's ONU speaks again half a period after it
    // would have sent in the last of them, so it sends in the next one.
    int64_t granted = calendar.olt(last_gate[first]) + lead;
    int64_t last_granted = calendar.scheduled(calendar.period_of(granted), group);
    if (last_granted < granted - lead / 2) last_granted = calendar.scheduled(calendar.period_of(granted) + 1, group);
    if (step == 1) {
      int64_t period = CYCLES_PER_TQ * static_cast<int64_t>(config.cycle_period) / 256;
      int64_t speak = last_granted - rtts[2] / 2 + period / 2;
      if (speak > calendar.olt(env.now())) env.run(speak - calendar.olt(env.now()));
      silent.set_mute(false);
    }
    env.run(last_granted + config.late_window_cycles + 4 * config.frame_cycles() + 2000 - calendar.olt(env.now()));
    if (step == 1) env.model.allow_missing_llid(silent.llid(), false);
    run_between_frames(env, calendar, group);
    GroupCounts after = read_group_counts(env, fixed);
    if (env.stopped()) return;

    std::string rises, differing;
    for (int index = 0; index < 5; index++) {
      uint64_t design = after.design[index] - before.design[index];
      uint64_t model = after.model[index] - before.model[index];
      auto text = [&](uint64_t rise) {
        return index < 2 ? format("+%llu", (unsigned long long)rise)
                         : format("OK +%llu BAD +%llu", (unsigned long long)(rise & 0xFFFFFFFF),
                                  (unsigned long long)(rise >> 32));
      };
      rises += format("%s%s %s", index ? ", " : "", names[index], text(design).c_str());
      if (design != model)
        differing += format(" %s %s (model %s)", names[index], text(design).c_str(), text(model).c_str());
    }
    status().figure(format("LLID %d deregistered %lld cycles after its reservation GATE left, %s: %s", first,
                           (long long)(deregistered - last_gate[first]),
                           step == 0 ? "LLIDs 1 and 2 still send" : "LLID 2 kept silent until its granted frames passed",
                           rises.c_str()));
    uint64_t model_missing = after.model[0] - before.model[0];
    uint64_t model_damaged = after.model[1] - before.model[1];
    uint64_t model_ok2 = (after.model[4] - before.model[4]) & 0xFFFFFFFF;
    if (step == 0)
      require(model_missing == 0 && model_ok2 > 0, "test error: the model saw no on-time frame of LLID 2 or a missing one");
    else
      require(model_missing > 0 && model_damaged == model_missing,
              "test error: the model saw no missing reservation frame judged by LLID 2");
    require(differing.empty(), format("after deregistering LLID %d the design's rises differ from the model's:%s", first,
                                      differing.c_str()));
  }
  env.downstream_hook = nullptr;
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  frame_figures(env);
}

void ofdma_reset_mid_traffic(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 4);
  for (int index = 0; index < 4; index++) add_onu(env, env.rng.range(0, 12500 * CYCLES_PER_TQ), 0.3);
  env.ds_source.set_mode(MacDownstreamSource::Mode::RANDOM, 0.004);
  env.model.set_latency_limit(300, true);
  if (!start(env)) return;
  env.run(200 * MICROSECOND);
  if (env.stopped()) return;
  status().figure(format("reset asserted at cycle %lld with %d member GATEs so far", (long long)env.now(),
                         env.model.figures().members_checked));

  // Reset in the middle of frames and data, then an access in the first cycle after it
  if (!env.reset_with_first_cycle_access(12)) return;
  require(env.read(MO_REG_CTRL) == 0, "CTRL is not at its reset value after reset");
  require(env.read(MO_REG_OFDMA_SYMBOL) == MO_OFDMA_SYMBOL_RESET && env.read(MO_REG_OFDMA_FRAME) == MO_OFDMA_FRAME_RESET,
          "the OFDMA settings are not at their reset values after reset");
  for (int counter = 0; counter < MO_NUM_GLOBAL_COUNTERS && !env.stopped(); counter++)
    require(env.read(MO_REG_COUNT(counter)) == 0, format("global counter %d not zero after reset", counter));

  // Everything again from reset values
  if (!env.bring_up(true)) return;
  if (!env.register_onus(3000000)) return;
  env.enable(false);
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  env.run(500 * MICROSECOND);
  env.finish();
  frame_figures(env);
  latency_figures(env);
  onu_figures(env);
}

// Service-cycle boundaries in OLT cycles, counted from the clock load
int64_t boundary_after(const OfdmaConfig& config, int64_t olt_cycle) {
  int64_t origin = static_cast<int64_t>(config.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(config.cycle_period);
  int64_t k = std::max<int64_t>(0, (olt_cycle - origin) * 256 / step);
  while (origin + k * step / 256 <= olt_cycle) k++;
  return origin + k * step / 256;
}

void run_to_olt(OfdmaEnv& env, int64_t olt_cycle) {
  Cycle target = olt_cycle - env.olt_time(0);
  if (target > env.now()) env.run(target - env.now());
}

void ofdma_live_reconfiguration(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int llids = 32;
  ofdma_tables(config, llids);
  config.sla[0].max_window = 3000;
  config.sla[1].max_window = 2400;
  config.disc_random_base_tq = 0x4000;
  for (int index = 0; index < llids; index++) add_onu(env, env.rng.range(0, 12500 * CYCLES_PER_TQ), 0.4);
  env.model.set_latency_limit(300, false);
  if (!start(env, 4000000)) return;
  env.run(300 * MICROSECOND);
  if (env.stopped()) return;

  // New windows on both classes and a new entry 2, new force-report flags, and a quarter of the LLIDs on entry 2
  std::vector<SlaEntry> sla = config.sla;
  sla[0].max_window = 2000;
  sla[1].max_window = 1700;
  sla[2] = SlaEntry();
  sla[2].max_window = 2600;
  std::vector<LlidEntry> llid = config.llid;
  for (int index = 0; index < llids; index++) {
    llid[index].force_report = index % 2 ? 0x0F : 0x30;
    if (index % 4 == 1) llid[index].sla_index = 2;
  }
  std::string violation = config.table_violation(sla, llid, llids);
  require(violation.empty(), "the new tables would be refused: " + violation);

  // Shadow writes just after a boundary, so that the swap command falls in the middle of the next cycle
  int64_t previous = boundary_after(config, env.olt_time(env.now()));
  run_to_olt(env, previous + 100);
  int64_t boundary = boundary_after(config, previous + 15000);
  Cycle boundary_cycle = boundary - env.olt_time(0);
  env.model.swap_tables_at(boundary, sla, llid);
  uint32_t words[MO_TABLE_DATA_WORDS];
  for (int index = 0; index < 3; index++) {
    pack_sla(sla[index], words);
    env.table_write(MO_TABLE_SLA, static_cast<uint32_t>(index), words, 4);
  }
  for (int index = 0; index < llids; index++) {
    pack_llid(llid[index], words);
    env.table_write(MO_TABLE_LLID, static_cast<uint32_t>(index), words, 2);
  }
  run_to_olt(env, previous + 15000);
  if (env.stopped()) return;
  require(boundary_after(config, env.olt_time(env.now()) + 4) == boundary, "the swap command missed its service cycle");
  env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  Cycle commanded = env.now();
  // A second command while the first is pending merges with it
  env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  require(MO_FIELD_GET(MO_STATUS_SWAP_PENDING, env.read(MO_REG_STATUS)),
          "STATUS.SWAP_PENDING is clear right after COMMAND.TABLE_SWAP");
  Cycle period_cycles = CYCLES_PER_TQ * (static_cast<Cycle>(config.cycle_period) >> 8);
  Cycle cleared = -1;
  while (!env.stopped() && env.now() < boundary_cycle + 3 * period_cycles + 20000) {
    uint32_t state = env.read(MO_REG_STATUS);
    if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state)) fail("the table swap was refused with a configuration error");
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, state)) {
      cleared = env.now();
      break;
    }
    env.run(100);
  }
  if (env.stopped()) return;
  require(cleared > boundary_cycle, format("STATUS.SWAP_PENDING cleared at cycle %lld, not after the boundary at %lld",
                                           (long long)cleared, (long long)boundary_cycle));
  status().figure(format("TABLE_SWAP at cycle %lld, boundary at cycle %lld (MPCP time 0x%08x), SWAP_PENDING clear by "
                         "cycle %lld",
                         (long long)commanded, (long long)boundary_cycle, static_cast<uint32_t>(boundary / CYCLES_PER_TQ),
                         (long long)cleared));

  // The new shadow bank is the refreshed copy of the new active bank
  uint32_t read_back[MO_TABLE_DATA_WORDS] = {};
  pack_llid(llid[5], words);
  env.table_read(MO_TABLE_LLID, 5, read_back, 2);
  require(read_back[0] == words[0] && read_back[1] == words[1],
          format("shadow LLID 5 reads %08x %08x after the refresh, the new active entry is %08x %08x", read_back[0],
                 read_back[1], words[0], words[1]));

  // Two more boundaries with the new tables, which the merged second command leaves as they are
  run_to_olt(env, boundary_after(config, boundary_after(config, boundary)) + 20000);
  if (env.stopped()) return;
  config.sla = sla;
  config.llid = llid;
  const auto& swaps = env.model.swap_counts();
  status().figure(format("grants sized before the boundary %d, after it %d, within 200 cycles of it %d (%d on the old "
                         "tables, %d on the new), none on the wrong tables",
                         swaps.before, swaps.after, swaps.either_old + swaps.either_new, swaps.either_old,
                         swaps.either_new));
  require(swaps.before >= 10 && swaps.after >= 10,
          format("only %d grants before and %d after the boundary", swaps.before, swaps.after));
  env.finish();
  const auto& reports = env.model.report_counts();
  status().figure(format("REPORTs accepted %d: %d granted at once, %d idle, %d pending, of which %d replaced by a "
                         "newer one and %d served; %d left pending",
                         reports.accepted, reports.granted, reports.idle, reports.pended, reports.replaced,
                         reports.served, env.model.pending_requests()));
  require(reports.granted + reports.idle + reports.pended == reports.accepted &&
              reports.replaced + reports.served + reports.dropped + env.model.pending_requests() == reports.pended &&
              env.model.pending_requests() == 0,
          "a REPORT was lost: the REPORT accounting does not add up");
  frame_figures(env);
  latency_figures(env);
}

void ofdma_rogue_burst(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 2);
  add_onu(env, 1500 * CYCLES_PER_TQ, 0.05);
  if (!start(env)) return;
  // Discovery windows are longer than their period, so the last ones close well after discovery stops
  env.run(500 * MICROSECOND);

  // irq_o on the rogue cause alone
  config.irq_mask = 1u << MO_IRQ_ROGUE_BURST;
  env.write(MO_REG_IRQ_MASK, config.irq_mask);
  env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_ROGUE_BURST);
  env.run(8);
  require(!env.irq.level(), "irq_o high with the rogue cause clear");

  const Cycle length = 60 * CYCLES_PER_TQ;
  for (int attempt = 0; attempt < 2 && !env.stopped(); attempt++) {
    // A start well inside the frame lead, where every frame is already placed and known, clear of them all
    Cycle start = env.now() + 1000;
    while (!env.model.clear_of_frames(env.olt_time(start) - PCS_RX_LATENCY_CYCLES, length)) start += 200;
    require(start < env.now() + 20000, "no gap for the rogue burst among the frames");
    UpstreamBurst burst;
    burst.onu = -1;
    burst.llid = 0x0123;
    burst.start = start;
    burst.laser_end = start + length;
    burst.end = start + length - 10;
    env.us_source.add_burst(burst, env.now());
    Cycle seen = -1;
    env.burst_hook = [&](const UpstreamBurst& item, Cycle now) {
      if (item.onu == -1) seen = now;
    };
    env.run_until([&] { return seen >= 0; }, start - env.now() + 10, "the rogue burst");

    // irq_o follows the event by three cycles, and the event comes the cycle after the start
    Cycle rise = -1;
    if (attempt == 0) {
      env.run_until(
          [&] {
            if (rise < 0 && env.irq.level()) rise = env.now() - 1;
            return rise >= 0;
          },
          40, "irq_o after the rogue burst");
      if (env.stopped()) return;
      status().figure(format("rogue burst start at cycle %lld, irq_o high from cycle %lld (%lld cycles, 1 to the rogue "
                             "event and 3 to irq_o)",
                             (long long)seen, (long long)rise, (long long)(rise - seen)));
      require(rise - seen == 4,
              format("irq_o rose %lld cycles after the rogue burst start, expected 4", (long long)(rise - seen)));
      require(env.read(MO_REG_IRQ_CAUSE) >> MO_IRQ_ROGUE_BURST & 1, "IRQ_CAUSE.ROGUE_BURST not set");
    }
    env.model.count(MO_COUNT_ROGUE_BURSTS);
    env.run(200);
    uint32_t count = env.read(MO_REG_COUNT(MO_COUNT_ROGUE_BURSTS));
    status().figure(format("COUNT_ROGUE_BURSTS %u after rogue burst %d", count, attempt + 1));
    require(count == static_cast<uint32_t>(attempt + 1),
            format("COUNT_ROGUE_BURSTS is %u after %d rogue bursts", count, attempt + 1));
  }
  env.burst_hook = nullptr;
  env.run(100 * MICROSECOND);
  env.finish();
  frame_figures(env);
}

// Twins of TDMA tests

// Twelve PCS stalls of 20,000 to 40,000 cycles, each longer than the frame lead, on 20 ONUs polled every 256 TQ with
// a light load. Every GATE the builder offers in a stall turns late. The allocator holds a poll for the full small
// queue and takes no move meanwhile, so a late dynamic head's move waits and the next late poll's move fills the move
// queue. A moved GATE that turns late again is dropped. None may leave late, and once the stalls end every LLID is
// served again within the drain bound.
void ofdma_ds_stall_long(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int llids = 20;
  ofdma_tables(config, llids);
  config.sla[0].max_window = 3000;
  for (int index = 0; index < llids; index++) {
    config.llid[index].sla_index = 0;
    config.llid[index].poll_interval = 4;
  }
  config.disc_rtt_range_tq = 800;
  config.proc_margin_tq = 2000;
  config.gate_lead_tq = 64;
  config.release_lead_tq = static_cast<uint32_t>(config.min_release_lead_tq() + config.eq_margin_tq + 64);
  for (int index = 0; index < llids; index++)
    add_onu(env, env.rng.range(0, 800 * CYCLES_PER_TQ - 10), 0.1, static_cast<int>(env.rng.range(2, 6)));
  if (!start(env)) return;
  env.run(200 * MICROSECOND);
  if (env.stopped()) return;

  // The design alone counts moves and drops, so the model retires a grant whose GATE never comes and the test checks
  // the drops against the per-LLID results itself
  env.model.allow_moves(true);
  env.model.allow_late_gates(true);
  env.model.set_service_check(false);
  env.model.set_latency_limit(1 << 30, true);
  env.model.set_gate_timeout(60000);
  env.model.data_blocking = [&](Cycle from, Cycle to) {
    int runs = 0;
    Cycle held = env.downstream_held(from, to, &runs);
    return held + CYCLES_PER_TQ * runs;
  };
  env.free_global_counter(MO_COUNT_GATE_MOVES);
  env.free_global_counter(MO_COUNT_LATE_GATE_DROPS);
  env.free_global_counter(MO_COUNT_MISSING_BURSTS);
  env.free_llid_counter(MO_STAT_BURSTS_OK);
  env.free_llid_counter(MO_STAT_BURSTS_BAD);
  env.free_llid_counter(MO_STAT_GRANT_BYTES);
  // A GATE held inside its frame past its start time is ignored by its ONU, and its frame may go missing. A frame
  // whose every member moved or was dropped keeps its entry and strobe.
  for (size_t index = 0; index < env.onus.size(); index++) {
    env.onus[index].set_ignore_held_gates(true);
    env.model.allow_missing_llid(env.onus[index].llid(), true);
  }
  env.us_source.allow_stray_strobes(true);

  std::vector<Cycle> last_gate(NUM_LLIDS, -1), first_after(NUM_LLIDS, -1);
  Cycle stalls_end = INT64_MAX;
  int gates = 0, data_gates = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS) return;
    last_gate[frame.llid] = frame.sof_cycle;
    if (frame.sof_cycle >= stalls_end && first_after[frame.llid] < 0) first_after[frame.llid] = frame.sof_cycle;
    gates++;
    if (message.bitmap != 0) data_gates++;
  };

  // The stalls, each starting inside the first control frame after the ready time if one comes
  Cycle stalled = 0, shortest = INT64_MAX, longest = 0;
  std::vector<int> gates_after;
  std::string counts;
  int inside = 0;
  // The two counters read through each stall, with the cycle of the reads
  struct Sample {
    Cycle at;
    uint32_t moves, drops;
  };
  std::vector<Sample> samples;
  uint32_t moves_before = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  uint32_t drops_before = env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS));
  for (int stall = 0; stall < 12 && !env.stopped(); stall++) {
    int length = static_cast<int>(env.rng.range(20000, 40000));
    int ready = static_cast<int>(env.rng.range(3000, 10000));
    shortest = std::min<Cycle>(shortest, length);
    longest = std::max<Cycle>(longest, length);
    stalled += length;
    int before = gates;
    for (Cycle waited = 0; waited < 20000 && !env.ds_sink.in_frame() && !env.stopped(); waited++) env.step();
    if (env.ds_sink.in_frame()) inside++;
    env.ds_sink.hold(length);
    Cycle stall_end = env.now() + length;
    while (env.now() < stall_end && !env.stopped()) {
      uint32_t moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
      uint32_t drops = env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS));
      samples.push_back({env.now(), moves, drops});
      env.run(40);
    }
    env.run(ready);
    gates_after.push_back(gates - before);
    uint32_t moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
    uint32_t drops = env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS));
    counts += format(" %u/%u", moves - moves_before, drops - drops_before);
    moves_before = moves;
    drops_before = drops;
  }
  if (env.stopped()) return;
  stalls_end = env.now();
  std::string pattern;
  for (int count : gates_after) pattern += format(" %d", count);
  status().figure(format("12 stalls of %lld to %lld cycles, %lld cycles in all, %d inside a control frame, GATEs from "
                         "each stall's start to the next:%s",
                         (long long)shortest, (long long)longest, (long long)stalled, inside, pattern.c_str()));
  status().figure("moves and late drops in each stall and the ready time after it:" + counts);

  // A moved grant joins a frame that closes at least the move lead after the move, so its GATE turns late again no
  // sooner than 543 TQ after it (the RTT range, 1 TQ, the GATE lead and the move lead, less the largest RTT and 2 TQ
  // of rounding). Drops counted at a read beyond the moves counted 2,600 cycles before it were therefore of held
  // heads that never moved, which the builder drops only while the move queue is full and its oldest move stuck.
  const Cycle again = 2600;
  int64_t held_drops = 0;
  size_t reach = 0;
  for (size_t index = 0; index < samples.size(); index++) {
    while (reach < samples.size() && samples[reach].at < samples[index].at - again) reach++;
    if (reach < samples.size())
      held_drops = std::max<int64_t>(held_drops, static_cast<int64_t>(samples[index].drops) - samples[reach].moves);
  }
  status().figure(format("at least %lld late drops of held heads that never moved, from %zu reads of the counters in "
                         "the stalls",
                         (long long)held_drops, samples.size()));

  // A grant placed just before the last stall ended may lie behind the frame lead, the move lead and two frames of
  // every LLID on the tail, because a moved grant leaves its frame behind. Its frame completes there, and the LLID's
  // next poll comes one poll interval later.
  int64_t spacing_tq = config.frame_tq() + config.guard_tq + 1;
  int64_t drain_tq = config.frame_lead_tq() + MOVE_LEAD_TQ + 2 * static_cast<int64_t>(llids) * spacing_tq;
  Cycle bound = CYCLES_PER_TQ * (drain_tq + 64 * static_cast<int64_t>(config.llid[0].poll_interval) +
                                 config.gate_lead_tq) +
                300;
  int gates_at_end = gates, data_at_end = data_gates;
  env.run(bound);
  if (env.stopped()) return;
  int served = 0;
  Cycle slowest = 0;
  std::string missing;
  for (size_t index = 0; index < env.onus.size(); index++) {
    int llid = env.onus[index].llid();
    if (llid >= 0 && first_after[llid] >= 0) {
      served++;
      slowest = std::max(slowest, first_after[llid] - stalls_end);
    } else if (missing.size() < 40) {
      missing += format(" %d", llid);
    }
  }
  status().figure(format("after the last stall: %d GATEs (%d REPORT-driven) in the %lld cycles of the drain bound, "
                         "%d of %d LLIDs served, the slowest %lld cycles after the stalls",
                         gates - gates_at_end, data_gates - data_at_end, (long long)bound, served, llids,
                         (long long)slowest));
  if (served < llids) {
    Cycle last = *std::max_element(last_gate.begin(), last_gate.end());
    fail(format("%d of %d LLIDs got no GATE within %lld cycles of the last stall (LLIDs%s), %d GATEs after it, the "
                "last GATE at cycle %lld",
                llids - served, llids, (long long)bound, missing.c_str(), gates - gates_at_end, (long long)last));
    return;
  }

  // REPORT-driven GATEs flow again within the plain REPORT-to-GATE bound, and the model judges every move again
  const OfdmaModel::Figures drained = env.model.figures();
  env.model.allow_moves(false);
  env.model.set_latency_limit(300, false);
  env.model.set_completion_latency(true);
  env.model.set_service_check(true);
  size_t reports = env.model.latencies().size();
  size_t completions = env.model.completion_latencies().size();
  data_at_end = data_gates;
  env.run(300 * MICROSECOND);
  if (env.stopped()) return;
  require(data_gates - data_at_end >= llids,
          format("only %d REPORT-driven GATEs in 300 us after the drain", data_gates - data_at_end));
  status().figure(format("after the drain: %d REPORT-driven GATEs in 300 us, %zu REPORT-to-GATE and %zu "
                         "frame-start-to-GATE samples for pending requests, each at most 300 cycles",
                         data_gates - data_at_end, env.model.latencies().size() - reports,
                         env.model.completion_latencies().size() - completions));
  status().figure(format("model over the stalls and the drain: %d grants whose GATE never came, %d replaced by the "
                         "pending REPORT's, %d GATEs decoded after their frame's time, %d frames placed beyond the "
                         "plain lead, %d REPORT-driven GATEs beyond 300 cycles",
                         drained.dropped, drained.lost, drained.held_gates, drained.late_placed, drained.slow_gates));

  // Every GATE a stall made late was moved or dropped, and every dropped member shows in its LLID's results
  uint32_t moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  uint32_t cause = env.read(MO_REG_IRQ_CAUSE);
  require(moves > 0, "no GATE was moved although the stalls held GATEs past their latest egress");
  require(cause >> MO_IRQ_GATE_LATE & 1, "IRQ_CAUSE.GATE_LATE is clear after the stalls");
  for (uint32_t move = 0; move < moves; move++) env.model.count(MO_COUNT_GATE_MOVES);
  env.downstream_hook = nullptr;
  env.finish();
  if (env.stopped()) return;

  uint32_t drops = env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS));
  uint32_t missing_seen = env.read(MO_REG_COUNT(MO_COUNT_MISSING_BURSTS));
  uint64_t missing_model = env.model.counts().global[MO_COUNT_MISSING_BURSTS];
  int64_t bad_beyond = 0, ok_beyond = 0;
  std::string negative;
  for (size_t index = 0; index < env.onus.size() && !env.stopped(); index++) {
    int llid = env.onus[index].llid();
    const auto& model = env.model.counts().llid[llid];
    int64_t bad = static_cast<int64_t>(env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_BAD)) -
                  static_cast<int64_t>(model[MO_STAT_BURSTS_BAD]);
    int64_t ok = static_cast<int64_t>(env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_OK)) -
                 static_cast<int64_t>(model[MO_STAT_BURSTS_OK]);
    if (bad < 0 || ok < 0) negative += format(" LLID %d (BAD %lld, OK %lld)", llid, (long long)bad, (long long)ok);
    bad_beyond += bad;
    ok_beyond += ok;
  }
  status().figure(format("COUNT_GATE_MOVES %u, COUNT_LATE_GATE_DROPS %u (%lld beyond the moves), STAT_BURSTS_BAD "
                         "beyond the model %lld, STAT_BURSTS_OK beyond it %lld, COUNT_MISSING_BURSTS %u (model %llu)",
                         moves, drops, (long long)std::max<int64_t>(0, static_cast<int64_t>(drops) - moves),
                         (long long)bad_beyond, (long long)ok_beyond, missing_seen, (unsigned long long)missing_model));
  require(negative.empty(), "burst results below the model for" + negative);
  // A member dropped late counts STAT_BURSTS_BAD when its drop cancel is taken, and its frame's result when the
  // allocator refuses the cancel, so every drop adds exactly one result the model cannot see
  require(bad_beyond + ok_beyond == drops,
          format("the burst results exceed the model's by %lld BAD and %lld OK over all LLIDs, but "
                 "COUNT_LATE_GATE_DROPS gives %u dropped members",
                 (long long)bad_beyond, (long long)ok_beyond, drops));
  require(missing_seen >= missing_model, format("COUNT_MISSING_BURSTS %u below the model's %llu", missing_seen,
                                                (unsigned long long)missing_model));
  frame_figures(env);
  onu_figures(env);
}

// A fixed LLID deregistered by software while its reservation GATEs are out and one waits in the timed queue behind
// a 9,600-byte frame. LLID 0 has a frame of its own and shares a second group with LLID 1, whose member GATE waits
// right behind LLID 0's. Nothing leaves for the old epoch, the group of its own sends nothing while LLID 0 is free,
// LLID 1 keeps its blocks in the shared frame, and the reservations come back with the new epoch once the ONU
// registers again on LLID 0.
void ofdma_deregistration_fixed(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int fixed = 2;
  ofdma_tables(config, 8);
  fixed_class(config, fixed);
  config.disc_random_base_tq = 0x2000;
  for (int index = 0; index < 8; index++)
    add_onu(env, index == 0 ? 7500 * CYCLES_PER_TQ + 2 : env.rng.range(0, 12500 * CYCLES_PER_TQ),
            index < fixed ? 0.0 : 0.3, 8);
  env.model.set_latency_limit(300, true);
  env.model.reuse_llids(true);
  CalendarBank bank = {{0, 1000, 1200}, {1, 3000, 1200}, {0, 5000, 1200}, {1, 5000, 1200}};
  std::vector<OfdmaCalendar::Group> groups = OfdmaCalendar::groups(config, bank);
  require(groups.size() == 3 && groups[2].members.size() == 2 && groups[2].members[1].block_first == 8,
          "test error: the calendar does not give LLID 1 blocks 8 and up in the shared group");
  if (env.stopped()) return;
  const OfdmaCalendar::Group shared = groups[2];
  OfdmaCalendar calendar(env);
  if (!calendar_bring_up(env, calendar, bank)) return;
  if (!register_in_order(env, fixed)) return;
  for (int index = fixed; index < 8; index++) env.onus[index].set_load(0.3, env.now());

  // Reservation GATEs of LLID 0, by the frame arrival their targets give
  OfdmaOnu& onu = env.onus[0];
  int llid = onu.llid();
  std::vector<int64_t> arrivals;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid != llid || message.bitmap != 0x01) return;
    int64_t egress = env.olt_time(frame.sof_cycle) / CYCLES_PER_TQ;
    int64_t target = unwrap_tq(message.timestamp, egress) + static_cast<int32_t>(message.start);
    arrivals.push_back(target * CYCLES_PER_TQ + env.model.rtt(llid));
  };
  env.run(500 * MICROSECOND);
  if (env.stopped()) return;

  // A 9,600-byte frame over the shared group's next release, and the deregistration while both GATEs wait
  int64_t now = calendar.olt(env.now());
  int64_t period = calendar.period_of(now);
  while (calendar.release(period, shared) <= now + 3000) period++;
  int64_t release = calendar.release(period, shared);
  env.run(release - 100 - now);
  env.ds_source.queue_frame(MAX_FRAME_BYTES);
  env.run(400);
  if (env.stopped()) return;
  int64_t at = calendar.olt(env.now());
  int out = static_cast<int>(std::count_if(arrivals.begin(), arrivals.end(), [&](int64_t arrival) {
    return arrival > at;
  }));
  uint8_t old_epoch = env.model.epoch(llid);
  env.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(llid));
  env.model.deregister(llid, env.now());
  Cycle deregistered = env.now();
  int gates_before = static_cast<int>(arrivals.size());
  int unsent_before = calendar.unsent();
  int holes_before = env.upstream.frames_with_holes();

  // Its reservations stay unsent until the ONU registers again, and LLID 1 sends alone at blocks 8 and up
  env.run(600 * MICROSECOND);
  if (env.stopped()) return;
  int unsent = calendar.unsent() - unsent_before;
  int lost_blocks = env.upstream.frames_with_holes() - holes_before;
  int while_free = static_cast<int>(arrivals.size()) - gates_before;
  env.enable(true);
  onu.set_discovery(true);
  env.run_until([&] { return onu.state() == OfdmaOnu::State::ACTIVE && env.model.active(onu.llid()); }, 3000000,
                "the deregistered ONU to register again");
  env.enable(false);
  onu.set_discovery(false);
  if (env.stopped()) return;
  int again = onu.llid();
  int returned_before = static_cast<int>(arrivals.size());
  env.run(1000 * MICROSECOND);
  if (env.stopped()) return;
  int returned = static_cast<int>(arrivals.size()) - returned_before;

  const ModelCounts& counts = env.model.counts();
  status().figure(format("LLID %d epoch %u deregistered at cycle %lld with %d reservation GATEs out, the shared "
                         "group's GATE released at OLT cycle %lld, registered again as LLID %d epoch %u",
                         llid, old_epoch, (long long)deregistered, out, (long long)release, again,
                         env.model.epoch(again)));
  status().figure(format("reservations kept unsent %d, frames with unused blocks %d, reservation GATEs while "
                         "deregistered %d, in 1 ms after the return %d, stale bursts %llu",
                         unsent, lost_blocks, while_free, returned,
                         (unsigned long long)counts.global[MO_COUNT_STALE_BURSTS]));
  require(out >= 1, "no reservation GATE of LLID 0 was out at the deregistration");
  require(unsent >= 2, format("only %d reservations of the deregistered LLID passed unsent", unsent));
  require(lost_blocks >= 2, format("only %d frames with LLID 0's blocks unused while it was free", lost_blocks));
  require(again == llid, format("the ONU registered again as LLID %d, not as the LLID %d its calendar entries name",
                                again, llid));
  require(while_free == 0, format("%d reservation GATEs for LLID %d while it was deregistered", while_free, llid));
  require(returned >= 8, format("LLID %d got only %d reservation GATEs in 1 ms after it registered again", llid,
                                returned));
  env.downstream_hook = nullptr;
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  frame_figures(env);
}

// Discovery windows due every 20,000 TQ over a full calendar, 32 entries in six groups with one dynamic frame's gap
// between neighbours, while 224 LLIDs report. After each window the placement walker catches up over the
// reservation frames it spans, and a REPORT that reaches the allocator then must still get its GATE within 300
// cycles. A window is placed on the tail, which the releases keep about the release lead ahead of now, and the next
// one waits for its close, so the windows follow each other's closes rather than the period.
void ofdma_discovery_full_calendar(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int fixed = CAL_ENTRIES;
  ofdma_tables(config, NUM_LLIDS);
  fixed_class(config, fixed);
  for (int index = 0; index < NUM_LLIDS; index++) {
    config.llid[index].poll_interval = 500;
    config.llid[index].service_interval = 2000;
  }
  // ONUs within 5 km keep the windows at 4,256 TQ, a fifth of the time between them
  config.disc_rtt_range_tq = 3200;
  config.disc_random_base_tq = 0xC000;
  config.disc_max_exponent = 0;
  for (int index = 0; index < NUM_LLIDS; index++) add_onu(env, env.rng.range(0, 3100 * CYCLES_PER_TQ), 0.0, 8);

  // Six groups 1,302 TQ apart, each gap just above the 1,299 TQ a dynamic frame needs
  CalendarBank bank;
  const int group_sizes[] = {6, 6, 5, 5, 5, 5};
  int entry = 0;
  for (int group = 0; group < 6; group++)
    for (int member = 0; member < group_sizes[group]; member++)
      bank.push_back({entry++, 100 + static_cast<uint32_t>(group) * 1302, 200});
  std::vector<OfdmaCalendar::Group> groups = OfdmaCalendar::groups(config, bank);
  std::string violation = OfdmaCalendar::violation(config, bank);
  require(violation.empty() && groups.size() == 6, "test error: the full calendar breaks a swap check: " + violation);
  if (env.stopped()) return;

  // Discovery GATEs with their windows, in OLT cycles
  struct Window {
    int64_t gate, open, close;
  };
  std::vector<Window> windows;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (!message.discovery()) return;
    int64_t egress = env.olt_time(frame.sof_cycle);
    int64_t open = unwrap_tq(message.start, egress / CYCLES_PER_TQ) * CYCLES_PER_TQ;
    windows.push_back({egress, open, open + CYCLES_PER_TQ * static_cast<int64_t>(message.length_tq)});
  };

  // The ONUs register under an empty calendar, and the full calendar is swapped in after
  OfdmaCalendar calendar(env);
  if (!calendar_bring_up(env, calendar, CalendarBank())) return;
  if (!env.register_onus(6000000)) return;
  env.enable(false);
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  status().figure(format("256 ONUs registered by cycle %lld through %zu discovery windows", (long long)env.now(),
                         windows.size()));
  env.run_until([&] { return windows.empty() || calendar.olt(env.now()) > windows.back().close + 2000; }, 600000,
                "the last discovery window to close");
  if (env.stopped()) return;
  calendar.write_shadow(bank);
  run_to_mid_period(env, calendar);
  calendar.swap(bank, env.now());
  if (!env.swap_tables()) return;

  // Shorter windows, more often, while discovery is off
  config.disc_random_base_tq = 1024;
  config.disc_period_tq = 20000;
  env.write(MO_REG_DISC_RANDOM, MO_FIELD_SET(MO_DISC_RANDOM_BASE, config.disc_random_base_tq) |
                                    MO_FIELD_SET(MO_DISC_RANDOM_MAX_EXPONENT, config.disc_max_exponent));
  env.write(MO_REG_DISC_PERIOD, config.disc_period_tq);
  // Every sample is kept from the start of the load, and the bound is checked at the end
  env.model.set_latency_limit(1000000, false);
  size_t first_sample = env.model.latencies().size();
  size_t first_window = windows.size();
  int frames_before = calendar.frames_checked();
  for (size_t index = 0; index < env.onus.size(); index++)
    if (env.onus[index].llid() >= fixed) env.onus[index].set_load(0.002, env.now());
  env.enable(true);
  int64_t enabled = calendar.olt(env.now());
  env.run(1200000);
  int64_t ended = calendar.olt(env.now());
  env.enable(false);

  // The figures are printed for the samples taken so far, also when a check has stopped the run
  std::vector<Cycle> samples(env.model.latencies().begin() + static_cast<long>(first_sample),
                             env.model.latencies().end());
  int count = static_cast<int>(windows.size() - first_window);
  if (samples.empty()) {
    fail("no REPORT-driven GATE during the discovery windows");
    return;
  }
  Cycle slowest = *std::max_element(samples.begin(), samples.end());
  double mean = std::accumulate(samples.begin(), samples.end(), 0.0) / samples.size();
  int beyond = static_cast<int>(std::count_if(samples.begin(), samples.end(), [](Cycle value) { return value > 300; }));
  status().figure(format("%d discovery windows over %d calendar entries in %zu groups: REPORT-to-GATE max %lld "
                         "cycles, mean %.1f cycles over %zu REPORTs, %d beyond 300 cycles",
                         count, CAL_ENTRIES, groups.size(), (long long)slowest, mean, samples.size(), beyond));

  // Each window due a period after the last discovery GATE or once the last window has closed at the receiver,
  // whichever is later, the first a period after the enable at the latest
  const int64_t period = CYCLES_PER_TQ * static_cast<int64_t>(config.disc_period_tq);
  int64_t due = enabled + period;
  int64_t latest = INT64_MIN, nearest = INT64_MAX, farthest = 0;
  int spanning = 0, spanned_frames = 0;
  std::string early, skipped;
  for (size_t index = first_window; index < windows.size(); index++) {
    const Window& window = windows[index];
    int64_t closed = index > first_window ? windows[index - 1].close + PCS_RX_LATENCY_CYCLES : enabled;
    if (window.gate <= closed && early.empty())
      early = format("discovery GATE at OLT cycle %lld, before the window ahead of it closed at the receiver in cycle "
                     "%lld",
                     (long long)window.gate, (long long)closed);
    if (window.gate - due >= period && skipped.empty())
      skipped = format("discovery GATE at OLT cycle %lld, %lld cycles after it was due", (long long)window.gate,
                       (long long)(window.gate - due));
    latest = std::max(latest, window.gate - due);
    nearest = std::min(nearest, window.open - window.gate);
    farthest = std::max(farthest, window.open - window.gate);
    due = std::max(window.gate + period, window.close + PCS_RX_LATENCY_CYCLES);
    int inside = 0;
    for (int64_t candidate = calendar.period_of(window.open); candidate <= calendar.period_of(window.close);
         candidate++)
      for (const auto& group : groups) {
        int64_t time = calendar.scheduled(candidate, group);
        if (time >= window.open && time < window.close) inside++;
      }
    spanning += inside > 0;
    spanned_frames += inside;
  }
  if (skipped.empty() && ended - due >= period)
    skipped = format("no discovery window in the %lld cycles since one was due", (long long)(ended - due));
  if (count > 0)
    status().figure(format("discovery GATEs at most %lld cycles after due, windows opened %lld to %lld TQ after their "
                           "GATEs, %d windows over %d reservation frames, %d reservation frames received",
                           (long long)latest, (long long)(nearest / CYCLES_PER_TQ),
                           (long long)(farthest / CYCLES_PER_TQ), spanning, spanned_frames,
                           calendar.frames_checked() - frames_before));
  if (env.stopped()) return;
  require(count > 0, "no discovery window during the load");
  require(spanning == count, format("only %d of %d discovery windows held reservation frames", spanning, count));
  require(early.empty(), early);
  require(skipped.empty(), skipped);
  require(slowest <= 300, format("REPORT-to-GATE latency of %lld cycles beside discovery windows over a full calendar, "
                                 "beyond 300 (%d of %zu REPORTs)",
                                 (long long)slowest, beyond, samples.size()));
  env.model.set_latency_limit(300, false);
  env.downstream_hook = nullptr;
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  frame_figures(env);
  onu_figures(env);
}

// Sixteen idle LLIDs at RTTs of 0 to 3,906 cycles polled every 1,024 TQ, with a GATE lead of 64 TQ, while the MAC
// sends data frames back to back, four in five of them 9,600 bytes. Behind such a frame the polls that come due fill
// the small queue and turn late, and each late poll must be moved, to a later frame, through the allocator. No late
// GATE is dropped, and every LLID gets its next GATE within its poll interval and the waits a moved poll may see.
void ofdma_jumbo_late_polls(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int llids = 16;
  ofdma_tables(config, llids);
  for (int index = 0; index < llids; index++) {
    config.llid[index].sla_index = 0;
    config.llid[index].poll_interval = 16;
  }
  config.proc_margin_tq = 128;
  config.gate_lead_tq = 64;
  config.disc_rtt_range_tq = 800;
  config.release_lead_tq = static_cast<uint32_t>(config.min_release_lead_tq() + config.eq_margin_tq + 64);
  config.cycle_period = 4096u << 8;
  for (int index = 0; index < llids; index++) add_onu(env, env.rng.range(0, 3906), 0.0);
  // Moved polls leave their frames behind, with their entries and strobes. The model takes a frame placed with the
  // move lead as a move, and a moved REPORT-driven GATE must still meet 300 cycles plus the data frame in flight,
  // which the test checks from the model's figures. A poll sized ahead of a REPORT can leave long after it, behind a
  // data frame and its move, and the model takes it as that race however late it comes.
  env.model.allow_moves(true);
  env.model.allow_late_gates(true);
  env.model.set_latency_limit(300, true);
  env.free_global_counter(MO_COUNT_GATE_MOVES);
  env.us_source.allow_stray_strobes(true);
  if (!start(env)) return;
  Cycle low_rtt = INT64_MAX, high_rtt = 0;
  for (size_t index = 0; index < env.onus.size(); index++) {
    low_rtt = std::min(low_rtt, env.onus[index].rtt_cycles());
    high_rtt = std::max(high_rtt, env.onus[index].rtt_cycles());
  }

  // An LLID's next poll is due one poll interval after its last grant, or when that grant completes at its frame's
  // start, if later. The sweep reaches the LLID within one pass of 256 visits of 8 cycles and pauses at most while
  // one data frame holds the small queue full. The poll then waits up to 300 cycles on the path and behind control
  // frames, the data frame in flight, and its move, which the allocator places and pushes back 20 cycles later, to
  // start at the next phase 0.
  const Cycle interval = 64 * CYCLES_PER_TQ * static_cast<Cycle>(config.llid[0].poll_interval);
  const Cycle allowance = 256 * 8 + MAX_FRAME_CYCLES + 300 + MAX_FRAME_CYCLES + 20 + CYCLES_PER_TQ;
  Cycle begin = env.now();
  std::vector<Cycle> last_gate(NUM_LLIDS, begin), due(NUM_LLIDS, -1);
  std::vector<int> polls(NUM_LLIDS, 0);
  Cycle worst_wait = INT64_MIN;
  int worst_llid = -1, gates = 0, late = 0;
  std::string first_late;
  auto over = [&](int llid, Cycle at) {
    if (late++ == 0)
      first_late = format("LLID %d got no GATE from cycle %lld, when its poll was due, to cycle %lld (%lld cycles, "
                          "allowed %lld)",
                          llid, (long long)due[llid], (long long)at, (long long)(at - due[llid]),
                          (long long)allowance);
    due[llid] = -1;
  };
  // Every member of a frame completes at the frame's start
  env.burst_hook = [&](const UpstreamBurst& burst, Cycle now) {
    if (burst.onu != FRAME_BURST) return;
    for (const auto& frame : burst.frames)
      if (frame.llid < NUM_LLIDS) due[frame.llid] = std::max(last_gate[frame.llid] + interval, now);
  };
  Cycle frame_end = -1;
  int after_frame = 0, held_frames = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS) return;
    int llid = frame.llid;
    if (due[llid] >= 0) {
      Cycle wait = frame.sof_cycle - due[llid];
      if (wait > worst_wait) {
        worst_wait = wait;
        worst_llid = llid;
      }
      if (wait > allowance) over(llid, frame.sof_cycle);
    }
    due[llid] = -1;
    last_gate[llid] = frame.sof_cycle;
    gates++;
    int64_t total = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
    if (message.bitmap == 0 && message.force_report == 0xFF && total == 0) polls[llid]++;
    // A run of GATEs right behind a 9,600-byte frame shows that the frame held the small queue full
    const auto& spans = env.data_spans();
    if (spans.empty() || spans.back().second >= frame.sof_cycle) return;
    if (spans.back().second != frame_end) {
      frame_end = spans.back().second;
      after_frame = 0;
    }
    if (spans.back().second - spans.back().first + 1 == MAX_FRAME_CYCLES && ++after_frame == 4) held_frames++;
  };
  auto check_due = [&](Cycle now) {
    for (int llid = 0; llid < NUM_LLIDS; llid++)
      if (due[llid] >= 0 && now - due[llid] > allowance) over(llid, now);
  };

  // Data frames back to back, and now and then a few upstream frames for one ONU, which its next REPORT carries
  int jumbos = 0, others = 0, reported = 0;
  Cycle next_data = begin + env.rng.range(500, 3000);
  env.cycle_hook = [&](Cycle now) {
    if (!env.ds_source.busy()) {
      bool jumbo = env.rng.chance(0.8);
      env.ds_source.queue_frame(jumbo ? MAX_FRAME_BYTES : static_cast<int>(env.rng.range(64, MAX_FRAME_BYTES)));
      (jumbo ? jumbos : others)++;
    }
    if ((now & 63) == 0) check_due(now);
    if (now < next_data) return;
    OfdmaOnu& onu = env.onus[static_cast<size_t>(env.rng.range(0, llids - 1))];
    // Whole words with their gap, so that a grant of the reported bytes carries every frame and the LLID turns idle
    onu.add_frames(static_cast<int>(env.rng.range(0, NUM_QUEUES - 1)), 4 * static_cast<int>(env.rng.range(16, 379)),
                   static_cast<int>(env.rng.range(1, 4)));
    reported++;
    next_data = now + env.rng.range(500, 3000);
  };
  env.run(6000 * MICROSECOND);
  env.cycle_hook = nullptr;
  if (env.stopped()) return;

  // The frames end and the OLT settles before the counters are read
  env.run(20000);
  check_due(env.now());
  env.burst_hook = nullptr;
  env.downstream_hook = nullptr;
  if (env.stopped()) return;
  uint32_t moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  uint32_t drops = env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS));
  int sent = 0, least = INT32_MAX;
  for (size_t index = 0; index < env.onus.size(); index++) {
    int llid = env.onus[index].llid();
    sent += polls[llid];
    least = std::min(least, polls[llid]);
  }
  const OfdmaModel::Figures& figures = env.model.figures();
  status().figure(format("%d ONUs at RTTs of %lld to %lld cycles, traffic from cycle %lld to %lld: %d data frames of "
                         "9,600 bytes and %d shorter, %d upstream frame batches, %d 9,600-byte frames followed by 4 "
                         "or more GATEs",
                         llids, (long long)low_rtt, (long long)high_rtt, (long long)begin, (long long)env.now(),
                         jumbos, others, reported, held_frames));
  status().figure(format("COUNT_GATE_MOVES %u, COUNT_LATE_GATE_DROPS %u, %d GATEs, %d polls (at least %d per LLID), "
                         "longest wait from a due poll to the LLID's GATE %lld cycles (LLID %d), allowed %lld",
                         moves, drops, gates, sent, least, (long long)worst_wait, worst_llid, (long long)allowance));
  status().figure(format("frames placed beyond the plain lead %d, frames left with their strobe and no member %d, "
                         "REPORT-driven GATEs beyond 300 cycles plus the frame in flight %d, grants never sent %d",
                         figures.late_placed, env.us_source.stray_strobes(), figures.slow_gates, figures.dropped));
  require(drops == 0, format("COUNT_LATE_GATE_DROPS is %u with discovery off: late GATEs were dropped instead of "
                             "moved (%u moves)",
                             drops, moves));
  require(late == 0, format("%s, %d waits over", first_late.c_str(), late));
  require(figures.dropped == 0 && figures.lost == 0,
          format("the model retired %d grants whose GATE never came and replaced %d by a later REPORT's",
                 figures.dropped, figures.lost));
  require(figures.held_gates == 0, format("%d GATEs reached the PCS after their frame's time", figures.held_gates));
  require(figures.slow_gates == 0,
          format("%d REPORT-driven GATEs left later than 300 cycles plus the data frame in flight",
                 figures.slow_gates));
  require(moves > 0, "no GATE was moved, so no data frame held a poll past its latest egress");
  require(held_frames > 0, "no 9,600-byte frame was followed by 4 GATEs, so none held the small queue full");
  if (env.stopped()) return;

  // The model takes the moves counted, so that IRQ_CAUSE.GATE_LATE is expected set
  for (uint32_t move = 0; move < moves; move++) env.model.count(MO_COUNT_GATE_MOVES);
  env.finish();
  latency_figures(env);
  frame_figures(env);
  onu_figures(env);
}

const std::vector<OfdmaTestCase>& ofdma_test_cases() {
  static const std::vector<OfdmaTestCase> cases = {
      {"ofdma_three_onu", 6000000, ofdma_three_onu},
      {"ofdma_equal_rtt", 6000000, ofdma_equal_rtt},
      {"ofdma_shared_frame_move", 6000000, ofdma_shared_frame_move},
      {"ofdma_saturated", 6000000, ofdma_saturated},
      {"ofdma_fast_grant_256", 9000000, ofdma_fast_grant_256},
      {"ofdma_registration", 9000000, ofdma_registration},
      {"ofdma_enable_refused", 3000000, ofdma_enable_refused},
      {"ofdma_fixed_frames", 12000000, ofdma_fixed_frames},
      {"ofdma_discovery_reservations", 9000000, ofdma_discovery_reservations},
      {"ofdma_reservation_spacing", 9000000, ofdma_reservation_spacing},
      {"ofdma_fast_grant_loaded", 6000000, ofdma_fast_grant_loaded},
      {"ofdma_ds_backpressure", 6000000, ofdma_ds_backpressure},
      {"ofdma_timestamp_wrap_frame", 9000000, ofdma_timestamp_wrap_frame},
      {"ofdma_report_all_bits_zero", 6000000, ofdma_report_all_bits_zero},
      {"ofdma_jumbo_move_tag", 6000000, ofdma_jumbo_move_tag},
      {"ofdma_deregistration_outstanding", 9000000, ofdma_deregistration_outstanding},
      {"ofdma_reset_mid_traffic", 9000000, ofdma_reset_mid_traffic},
      {"ofdma_live_reconfiguration", 9000000, ofdma_live_reconfiguration},
      {"ofdma_rogue_burst", 6000000, ofdma_rogue_burst},
      {"ofdma_cancelled_frame", 6000000, ofdma_cancelled_frame},
      {"ofdma_reservation_deregistered", 9000000, ofdma_reservation_deregistered},
      {"ofdma_member_counters", 6000000, ofdma_member_counters},
      {"ofdma_reservation_group_deregistered", 9000000, ofdma_reservation_group_deregistered},
      {"ofdma_ds_stall_long", 4000000, ofdma_ds_stall_long},
      {"ofdma_deregistration_fixed", 8000000, ofdma_deregistration_fixed},
      {"ofdma_discovery_full_calendar", 10000000, ofdma_discovery_full_calendar},
      {"ofdma_jumbo_late_polls", 8000000, ofdma_jumbo_late_polls},
  };
  return cases;
}

}  // namespace

const OfdmaTestCase* find_ofdma_test(const std::string& name) {
  for (const auto& candidate : ofdma_test_cases())
    if (candidate.name == name) return &candidate;
  return nullptr;
}

void run_ofdma_test(const OfdmaTestCase& test, VerilatedContext* context, uint64_t seed) {
  OfdmaEnv env(context, seed, test.watchdog);
  test.run(env);
  fprintf(stderr, "%s: %lld cycles, %d data and %d control frames downstream, %d payload frames upstream\n",
          test.name.c_str(), (long long)env.now(), env.data_frames(), env.control_frames(),
          env.us_sink.payload_checked());
}

}  // namespace tb
