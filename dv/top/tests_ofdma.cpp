#include "tests_ofdma.h"

#include <algorithm>
#include <functional>
#include <numeric>

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;  // 312.5 cycles

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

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

// The reference method's settings: 35 us processing margin, 10 us equalization, 20 km of RTT range
void reference_settings(OfdmaConfig& config) {
  config.proc_margin_tq = 2188;
  config.eq_margin_tq = 625;
  config.gate_lead_tq = 64;
  config.disc_rtt_range_tq = 12500;
}

OfdmaOnu& add_onu(OfdmaEnv& env, Cycle rtt_cycles, double load, int pending_depth = 4) {
  OfdmaOnuSettings settings;
  settings.rtt_cycles = rtt_cycles;
  settings.load_bytes_per_cycle = load;
  settings.pending_depth = pending_depth;
  settings.processing_tq = env.config.proc_margin_tq;
  settings.jitter_tq = env.config.eq_margin_tq;
  return env.onus.add(settings);
}

bool start(OfdmaEnv& env, Cycle registration_timeout = 3000000) {
  env.reset(16);
  if (!env.bring_up(true)) return false;
  if (!env.register_onus(registration_timeout)) return false;
  env.enable(false);
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  return !env.stopped();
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

void start_load(OfdmaEnv& env, double load) {
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_load(load, env.now());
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

void ofdma_shared_frame_move(OfdmaEnv& env) {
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
  env.free_global_counter(MO_COUNT_MISSING_BURSTS);
  env.free_llid_counter(MO_STAT_BURSTS_BAD);
  // A frame whose only member moved still has its entry and strobe
  env.us_source.allow_stray_strobes(true);
  if (!start(env)) return;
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
  env.finish();
  wait_figures(env);
  frame_figures(env);
  onu_figures(env);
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

const std::vector<OfdmaTestCase>& ofdma_test_cases() {
  static const std::vector<OfdmaTestCase> cases = {
      {"ofdma_three_onu", 6000000, ofdma_three_onu},
      {"ofdma_equal_rtt", 6000000, ofdma_equal_rtt},
      {"ofdma_shared_frame_move", 6000000, ofdma_shared_frame_move},
      {"ofdma_saturated", 6000000, ofdma_saturated},
      {"ofdma_fast_grant_256", 9000000, ofdma_fast_grant_256},
      {"ofdma_registration", 9000000, ofdma_registration},
      {"ofdma_enable_refused", 3000000, ofdma_enable_refused},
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
