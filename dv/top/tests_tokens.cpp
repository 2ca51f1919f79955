#include "tests_tokens.h"

#include <algorithm>
#include <cmath>
#include <numeric>

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;  // 312.5 cycles

// A GATE's opening is at most this far behind the DBA operation that sized it
constexpr Cycle OPERATION_TO_GATE = 300;

struct Grant {
  Cycle sof;
  int64_t total;
};

// Every unicast GATE by LLID, with its total bytes
class GrantLog {
 public:
  explicit GrantLog(Env& env) : grants_(NUM_LLIDS) {
    env.downstream_hook = [this](const DownstreamFrame& frame, const DownstreamMpcp& message) {
      if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS) return;
      int64_t total = 0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) total += message.lengths[queue];
      grants_[frame.llid].push_back({frame.sof_cycle, total});
    };
  }

  std::vector<Grant> between(int llid, Cycle from, Cycle to) const {
    std::vector<Grant> result;
    for (const Grant& grant : grants_[llid])
      if (grant.sof >= from && grant.sof < to) result.push_back(grant);
    return result;
  }
  int64_t bytes(int llid, Cycle from, Cycle to) const {
    int64_t sum = 0;
    for (const Grant& grant : between(llid, from, to)) sum += grant.total;
    return sum;
  }

 private:
  std::vector<std::vector<Grant>> grants_;
};

// Payload frames each LLID delivered to the MAC
class FrameLog {
 public:
  explicit FrameLog(Env& env) : frames_(NUM_LLIDS) {
    env.upstream_hook = [this](const UpstreamFrame& frame) {
      if (frame.type.mpcpdu || !frame.type.good || frame.llid >= NUM_LLIDS) return;
      frames_[frame.llid].push_back({frame.sof_cycle, static_cast<int>(frame.bytes.size())});
    };
  }
  int count(int llid, Cycle from, Cycle to) const {
    int total = 0;
    for (const auto& frame : frames_[llid])
      if (frame.first >= from && frame.first < to) total++;
    return total;
  }

 private:
  std::vector<std::vector<std::pair<Cycle, int>>> frames_;
};

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

double cycles_to_ms(Cycle cycles) { return cycles / 312500.0; }

// Most bytes a bucket of this rate and depth can pay for in a span of cycles, with the operation-time slack
int64_t bucket_allows(uint32_t rate, uint32_t depth, Cycle span) {
  int64_t tq = (span + 2 * OPERATION_TO_GATE) / CYCLES_PER_TQ + 1;
  return static_cast<int64_t>(rate) * tq / 65536 + depth;
}

// TQ a bucket drained to zero needs to hold this many whole bytes again
int64_t refill_tq(uint32_t rate, int64_t bytes) { return ceil_div(bytes * 65536, rate); }

SlaEntry service_level(uint8_t sla_class, double committed_mbps, uint32_t committed_depth, double peak_mbps,
                       uint32_t peak_depth, uint16_t window, uint16_t excess_cap) {
  SlaEntry entry;
  entry.sla_class = sla_class;
  entry.cir_rate = rate_of(committed_mbps);
  entry.cir_depth = committed_depth;
  entry.pir_rate = rate_of(peak_mbps);
  entry.pir_depth = peak_depth;
  entry.max_window = window;
  entry.excess_cap = excess_cap;
  return entry;
}

// One service-level entry per LLID, every LLID enabled
void own_entries(OltConfig& config, const std::vector<SlaEntry>& entries) {
  config.configured_llids = static_cast<int>(entries.size());
  config.sla = entries;
  for (size_t index = 0; index < entries.size(); index++) {
    LlidEntry& entry = config.llid[index];
    entry = LlidEntry();
    entry.enable = true;
    entry.poll_interval = 400;
    entry.service_interval = 1000;
    entry.sla_index = static_cast<uint8_t>(index);
  }
}

void add_onus_at(Env& env, const std::vector<double>& distances_km) {
  for (double distance : distances_km) {
    OnuSettings settings;
    settings.distance_km = distance;
    settings.load_bytes_per_cycle = 0.0;
    settings.pending_depth = 4;
    env.onus.add(settings);
  }
}

bool start(Env& env) {
  env.reset(16);
  if (!env.bring_up(true)) return false;
  if (!env.register_onus(2000000)) return false;
  env.enable(false);
  return !env.stopped();
}

Onu* onu_of(Env& env, int llid) {
  for (size_t index = 0; index < env.onus.size(); index++)
    if (env.onus[index].llid() == llid) return &env.onus[index];
  fail(format("no ONU registered on LLID %d", llid));
  return nullptr;
}

// Offered load in bytes per cycle for a rate in Mb/s
double load_of(double mbps) { return mbps * 1e6 / 8 / 312.5e6; }

// Data grants of one LLID must come one bucket refill apart at least, and at most one REPORT-only loop later
struct Pacing {
  int data = 0;
  int report_only = 0;
  int other_size = 0;
  Cycle shortest = INT64_MAX;
  Cycle longest = 0;
  Cycle longest_loop = 0;
  double mean = 0;
};

Pacing pacing(const std::vector<Grant>& grants, int64_t size) {
  Pacing result;
  Cycle previous_data = -1, previous = -1, sum = 0;
  int gaps = 0;
  for (const Grant& grant : grants) {
    if (previous >= 0) result.longest_loop = std::max(result.longest_loop, grant.sof - previous);
    previous = grant.sof;
    if (grant.total == 0) {
      result.report_only++;
      continue;
    }
    result.data++;
    if (grant.total != size) result.other_size++;
    if (previous_data >= 0) {
      Cycle gap = grant.sof - previous_data;
      result.shortest = std::min(result.shortest, gap);
      result.longest = std::max(result.longest, gap);
      sum += gap;
      gaps++;
    }
    previous_data = grant.sof;
  }
  result.mean = gaps ? static_cast<double>(sum) / gaps : 0.0;
  return result;
}

// A best-effort LLID also waits for the pool, which is empty until the first donor's REPORT of each service cycle, so
// it may need a few loops more
void check_pacing(const char* what, const Pacing& seen, uint32_t rate, int64_t size, int loops) {
  Cycle refill = CYCLES_PER_TQ * refill_tq(rate, size);
  status().figure(format("%s: %d grants of %lld bytes, %d REPORT-only grants, data grants %.3f to %.3f ms apart "
                         "(mean %.3f ms), refill of %lld bytes %.4f ms, longest GATE spacing %.3f ms",
                         what, seen.data, (long long)size, seen.report_only, cycles_to_ms(seen.shortest),
                         cycles_to_ms(seen.longest), cycles_to_ms(static_cast<Cycle>(seen.mean)), (long long)size,
                         cycles_to_ms(refill), cycles_to_ms(seen.longest_loop)));
  require(seen.data >= 5, format("%s: only %d data grants", what, seen.data));
  require(seen.other_size == 0,
          format("%s: %d data grants differ from %lld bytes, the bucket depth", what, seen.other_size, (long long)size));
  require(seen.report_only >= seen.data, format("%s: %d REPORT-only grants for %d data grants", what,
                                                seen.report_only, seen.data));
  require(seen.data < 2 || seen.shortest >= refill - 2 * OPERATION_TO_GATE,
          format("%s: data grants %lld cycles apart, a refill takes %lld", what, (long long)seen.shortest,
                 (long long)refill));
  require(seen.data < 2 || seen.longest <= refill + loops * seen.longest_loop + 2 * OPERATION_TO_GATE,
          format("%s: data grants %lld cycles apart, more than a refill (%lld) and %d GATE loops (%lld each)", what,
                 (long long)seen.longest, (long long)refill, loops, (long long)seen.longest_loop));
}

}  // namespace

void token_figures(Env& env) {
  const TokenModel& tokens = env.model.tokens();
  status().figure(format("grants checked against the buckets %d: %d sized exactly, %d within bounds (widest %lld "
                         "bytes), %d REPORT-only, %d drew from the pool",
                         tokens.checked(), tokens.exact_checks(), tokens.checked() - tokens.exact_checks(),
                         (long long)tokens.widest(), tokens.report_only(), tokens.pool_draws()));
}

uint32_t rate_of(double mbps) { return static_cast<uint32_t>(std::llround(mbps * 1e6 / 8 * 16e-9 * 65536)); }

double mbps_of(uint32_t rate) { return rate / 65536.0 / 16e-9 * 8 / 1e6; }

// An assured LLID at 10 Mb/s and a best-effort LLID at a 20 Mb/s peak, both with 1,518-byte frames and depths equal
// to the minimum grant. A bucket then holds at most one minimum grant, so every data grant is exactly 1,622 bytes
// and the next one waits a full refill: 81,083 TQ (1.297 ms) at 10.002 Mb/s and 40,542 TQ (0.649 ms) at 20.004
// Mb/s, plus up to one REPORT-only loop.
void low_rate_tokens(Env& env) {
  OltConfig& config = env.config;
  const uint16_t depth = config.min_grant_bytes;
  own_entries(config, {service_level(MO_CLASS_ASSURED, 10, depth, 10, depth, 8000, 0),
                       service_level(MO_CLASS_BEST_EFFORT, 5, depth, 20, depth, 8000, 0xFFFF),
                       service_level(MO_CLASS_ASSURED, 1000, 30000, 1000, 30000, 20000, 0)});
  add_onus_at(env, {1.0, 2.0, 3.0});
  env.model.set_latency_limit(300, false);
  GrantLog grants(env);
  FrameLog frames(env);
  if (!start(env)) return;

  // Both low-rate LLIDs offered well above their rates, and LLID 2 lightly loaded so that it leaves excess
  Onu* assured = onu_of(env, 0);
  Onu* best_effort = onu_of(env, 1);
  Onu* donor = onu_of(env, 2);
  if (!assured || !best_effort || !donor) return;
  assured->set_frame_bytes(1518);
  best_effort->set_frame_bytes(1518);
  assured->start_load(load_of(40), env.now());
  best_effort->start_load(load_of(60), env.now());
  donor->start_load(load_of(100), env.now());
  status().figure(format("committed rate %u (%.3f Mb/s), best-effort peak %u (%.3f Mb/s) and committed %u "
                         "(%.3f Mb/s), depths and minimum grant %u bytes",
                         config.sla[0].cir_rate, mbps_of(config.sla[0].cir_rate), config.sla[1].pir_rate,
                         mbps_of(config.sla[1].pir_rate), config.sla[1].cir_rate, mbps_of(config.sla[1].cir_rate),
                         depth));

  env.run(4000 * MICROSECOND);
  Cycle begin = env.now();
  env.run(20000 * MICROSECOND);
  Cycle end = env.now();
  if (env.stopped()) return;

  Pacing low = pacing(grants.between(0, begin, end), depth);
  check_pacing("assured 10 Mb/s", low, config.sla[0].cir_rate, depth, 1);

  Pacing peak = pacing(grants.between(1, begin, end), depth);
  check_pacing("best effort, 20 Mb/s peak", peak, config.sla[1].pir_rate, depth, 4);
  int64_t granted = grants.bytes(1, begin, end);
  int64_t committed_share = bucket_allows(config.sla[1].cir_rate, depth, end - begin);
  status().figure(format("best effort granted %lld bytes in %.2f ms, its committed bucket alone allows %lld",
                         (long long)granted, cycles_to_ms(end - begin), (long long)committed_share));
  require(granted > committed_share, "the best-effort LLID took no excess above its committed rate");

  // Each data grant carries one frame, which reaches the MAC well within 100 us of its GATE
  env.finish();
  Cycle shift = 100 * MICROSECOND;
  int assured_frames = frames.count(0, begin + shift, end + shift);
  int peak_frames = frames.count(1, begin + shift, end + shift);
  status().figure(format("frames delivered: %d from the assured LLID, %d from the best-effort LLID", assured_frames,
                         peak_frames));
  require(std::abs(assured_frames - low.data) <= 1,
          format("assured LLID delivered %d frames for %d data grants", assured_frames, low.data));
  require(std::abs(peak_frames - peak.data) <= 1,
          format("best-effort LLID delivered %d frames for %d data grants", peak_frames, peak.data));
  token_figures(env);
}

// Assured and best-effort LLIDs at assorted rates, backlogged, beside two light assured LLIDs and two idle ones
void token_conformance(Env& env) {
  OltConfig& config = env.config;
  std::vector<SlaEntry> entries = {
      service_level(MO_CLASS_ASSURED, 50, 4000, 50, 4000, 8000, 0),
      service_level(MO_CLASS_ASSURED, 100, 6000, 100, 6000, 8000, 0),
      service_level(MO_CLASS_ASSURED, 200, 8000, 200, 8000, 6000, 0),
      // One grant of at most the window per round trip, about 230 us at 20 km, so
      // 400 Mb/s needs a window above 11,500 bytes
      service_level(MO_CLASS_ASSURED, 400, 16000, 400, 16000, 16000, 0),
      service_level(MO_CLASS_BEST_EFFORT, 20, 3000, 100, 3000, 6000, 1500),
      service_level(MO_CLASS_BEST_EFFORT, 50, 4000, 200, 5000, 8000, 2500),
      service_level(MO_CLASS_BEST_EFFORT, 50, 4000, 300, 6000, 8000, 4000),
      service_level(MO_CLASS_BEST_EFFORT, 100, 5000, 500, 8000, 8000, 8000),
      service_level(MO_CLASS_ASSURED, 1000, 20000, 1000, 20000, 16000, 0),
      service_level(MO_CLASS_ASSURED, 1000, 20000, 1000, 20000, 16000, 0),
      service_level(MO_CLASS_ASSURED, 100, 4000, 100, 4000, 4000, 0),
      service_level(MO_CLASS_BEST_EFFORT, 50, 4000, 200, 4000, 4000, 2000),
  };
  own_entries(config, entries);
  for (int index = 0; index < 12; index++) add_onus_at(env, {env.rng.uniform() * 20.0});
  env.model.set_latency_limit(300, false);
  GrantLog grants(env);
  if (!start(env)) return;

  // Offered at 1.5 times the limiting rate, the donors light and the last two idle
  for (int llid = 0; llid < 10; llid++) {
    Onu* onu = onu_of(env, llid);
    if (!onu) return;
    const SlaEntry& entry = entries[llid];
    double limit = mbps_of(entry.sla_class == MO_CLASS_ASSURED ? entry.cir_rate : entry.pir_rate);
    onu->start_load(llid >= 8 ? load_of(80) : load_of(1.5 * limit), env.now());
  }
  env.run(3000 * MICROSECOND);
  Cycle begin = env.now();
  env.run(21000 * MICROSECOND);
  Cycle end = env.now();
  if (env.stopped()) return;

  for (int llid = 0; llid < 12; llid++) {
    const SlaEntry& entry = entries[llid];
    bool assured = entry.sla_class == MO_CLASS_ASSURED;
    int64_t granted = grants.bytes(llid, begin, end);
    int64_t committed = bucket_allows(entry.cir_rate, entry.cir_depth, end - begin);
    int64_t peak = bucket_allows(entry.pir_rate, entry.pir_depth, end - begin);
    int64_t limit = assured ? committed : peak;
    double tq = static_cast<double>(end - begin) / CYCLES_PER_TQ;
    double rate_seen = granted / tq * 65536;
    status().figure(format("LLID %2d %-11s committed %4.0f Mb/s peak %4.0f Mb/s: granted %7lld bytes (%6.1f Mb/s), "
                           "limit %7lld",
                           llid, assured ? "assured" : "best effort", mbps_of(entry.cir_rate),
                           mbps_of(entry.pir_rate), (long long)granted, mbps_of(static_cast<uint32_t>(rate_seen)),
                           (long long)limit));
    require(granted <= limit, format("LLID %d granted %lld bytes in %.2f ms, its %s bucket allows %lld", llid,
                                     (long long)granted, cycles_to_ms(end - begin), assured ? "committed" : "peak",
                                     (long long)limit));
    // Backlogged assured LLIDs spend nearly all their tokens
    if (assured && llid < 4) {
      int64_t floor = static_cast<int64_t>(0.9 * entry.cir_rate * tq / 65536) - entry.cir_depth;
      require(granted >= floor, format("backlogged assured LLID %d granted only %lld bytes, its rate gives %lld",
                                       llid, (long long)granted, (long long)floor));
    }
  }
  status().figure(format("measured over %.2f ms after a %.2f ms warm-up", cycles_to_ms(end - begin), 3.0));
  env.finish();
  token_figures(env);
}

// Phase 1: light assured LLIDs leave window unused, and backlogged best-effort LLIDs with small committed rates
// take it, each grant drawing at most its cap. Phase 2: the assured LLIDs turn backlogged, the pool stays empty and
// best effort falls back to its committed rate.
void excess_redistribution(Env& env) {
  OltConfig& config = env.config;
  std::vector<SlaEntry> entries;
  for (int index = 0; index < 4; index++)
    entries.push_back(service_level(MO_CLASS_ASSURED, 400, 16000, 400, 16000, 12000, 0));
  const uint16_t caps[] = {1000, 2000, 4000, 8000};
  for (uint16_t cap : caps) entries.push_back(service_level(MO_CLASS_BEST_EFFORT, 20, 4000, 400, 8000, 8000, cap));
  own_entries(config, entries);
  add_onus_at(env, {1.0, 4.0, 7.0, 10.0, 2.5, 5.5, 8.5, 11.5});
  env.model.set_latency_limit(300, false);
  GrantLog grants(env);
  if (!start(env)) return;

  std::vector<Onu*> onus;
  for (int llid = 0; llid < 8; llid++) {
    onus.push_back(onu_of(env, llid));
    if (!onus.back()) return;
  }
  for (int llid = 0; llid < 4; llid++) onus[llid]->start_load(load_of(60), env.now());
  for (int llid = 4; llid < 8; llid++) onus[llid]->start_load(load_of(800), env.now());
  env.run(2000 * MICROSECOND);
  int draws_before = env.model.tokens().pool_draws();
  Cycle first = env.now();
  env.run(6000 * MICROSECOND);
  Cycle first_end = env.now();
  int draws = env.model.tokens().pool_draws() - draws_before;
  if (env.stopped()) return;

  for (int llid = 0; llid < 4; llid++) onus[llid]->set_load(load_of(1600));
  env.run(2000 * MICROSECOND);
  int draws_between = env.model.tokens().pool_draws();
  Cycle second = env.now();
  env.run(6000 * MICROSECOND);
  Cycle second_end = env.now();
  int late_draws = env.model.tokens().pool_draws() - draws_between;
  if (env.stopped()) return;

  status().figure(format("phase 1 over %.2f ms: %d grants drew from the pool; phase 2 over %.2f ms: %d",
                         cycles_to_ms(first_end - first), draws, cycles_to_ms(second_end - second), late_draws));
  require(draws > 0, "no best-effort grant drew from the pool while the assured LLIDs left excess");
  require(late_draws == 0, format("%d grants drew from the pool while every assured LLID was backlogged", late_draws));
  for (int llid = 4; llid < 8; llid++) {
    const SlaEntry& entry = entries[llid];
    int64_t committed_first = bucket_allows(entry.cir_rate, entry.cir_depth, first_end - first);
    int64_t committed_second = bucket_allows(entry.cir_rate, entry.cir_depth, second_end - second);
    int64_t peak_first = bucket_allows(entry.pir_rate, entry.pir_depth, first_end - first);
    int64_t with_excess = grants.bytes(llid, first, first_end);
    int64_t without = grants.bytes(llid, second, second_end);
    int64_t largest = 0;
    for (const Grant& grant : grants.between(llid, first, first_end)) largest = std::max(largest, grant.total);
    status().figure(format("best effort LLID %d, cap %u: %lld bytes with excess (committed alone allows %lld, peak "
                           "%lld, largest grant %lld), %lld bytes without (committed allows %lld)",
                           llid, entry.excess_cap, (long long)with_excess, (long long)committed_first,
                           (long long)peak_first, (long long)largest, (long long)without,
                           (long long)committed_second));
    require(with_excess > committed_first,
            format("best-effort LLID %d took no excess: %lld bytes, its committed bucket allows %lld", llid,
                   (long long)with_excess, (long long)committed_first));
    require(with_excess <= peak_first, format("best-effort LLID %d granted %lld bytes, above its peak bucket's %lld",
                                              llid, (long long)with_excess, (long long)peak_first));
    require(largest <= entry.cir_depth + entry.excess_cap,
            format("best-effort LLID %d got a grant of %lld bytes, above its committed depth and cap", llid,
                   (long long)largest));
    require(without <= committed_second,
            format("best-effort LLID %d granted %lld bytes with no excess, its committed bucket allows %lld", llid,
                   (long long)without, (long long)committed_second));
  }
  env.finish();
  token_figures(env);
}

}  // namespace tb
