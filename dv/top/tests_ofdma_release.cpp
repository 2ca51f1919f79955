// OFDMA twins of the moved-GATE tests
#include <vector>

#include "tests_ofdma_steps.h"
#include "tests_release.h"

namespace tb {

namespace {

// A member GATE's latest egress also takes the equalization margin off its target
bool ofdma_moved_gate_phase(OfdmaEnv& env, uint16_t gate_lead, SweepResult* result) {
  OfdmaConfig& config = env.config;
  config.gate_lead_tq = gate_lead;
  if (!start(env)) return false;
  int llid = env.onus[0].llid();
  env.onus[0].set_load(0.5, env.now());
  env.run(20000);

  SweepSettings settings;
  settings.llid = llid;
  settings.moved_after = CYCLES_PER_TQ * static_cast<int64_t>(config.frame_lead_tq()) + MAX_FRAME_CYCLES / 2;
  settings.timing = [&env, llid](const DownstreamMpcp& message) {
    int64_t timestamp = unwrap_tq(message.timestamp, env.olt_time(env.now()) / CYCLES_PER_TQ);
    int64_t target = timestamp + static_cast<int32_t>(message.start);
    const OfdmaConfig& config = env.config;
    return GateTiming{CYCLES_PER_TQ * implied_arrival_tq(target, env.model.rtt(llid)),
                      CYCLES_PER_TQ * (target - config.proc_margin_tq - config.eq_margin_tq - PCS_TX_LATENCY_TQ)};
  };
  *result = sweep_frame_ends(env, settings, [&](bool moved) {
    if (moved) env.model.count(MO_COUNT_GATE_MOVES);
  });
  if (env.stopped()) return false;

  uint32_t moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  status().figure(format("GATE_LEAD %u TQ: %d REPORTs, %d with two frames placed, frame ends from %lld to %lld cycles "
                         "after the latest egress",
                         gate_lead, result->reports, result->rounds, (long long)result->low_offset,
                         (long long)result->high_offset));
  status().figure(format("GATE_LEAD %u TQ: max latency %lld cycles (bound %lld there), largest excess %lld cycles "
                         "(latency %lld, bound %lld), %d REPORTs over the bound, %d moved grants seen, "
                         "COUNT_GATE_MOVES %u",
                         gate_lead, (long long)result->worst_latency, (long long)result->worst_bound,
                         (long long)result->worst_excess, (long long)result->excess_latency,
                         (long long)result->excess_bound, result->over, result->moved, moves));
  if (result->rounds == 0) fail(format("GATE_LEAD %u TQ: no frame could be placed around a REPORT", gate_lead));
  if (result->moved == 0 || moves == 0)
    fail(format("GATE_LEAD %u TQ: no GATE was moved (%d seen, COUNT_GATE_MOVES %u), so the sweep never made one late",
                gate_lead, result->moved, moves));
  env.finish();
  return !env.stopped();
}

// One ONU at an RTT of 3,954 cycles, with the RTT range just above it, so that its member GATEs have about the GATE
// lead before their latest egress as in TDMA
void ofdma_moved_gate_one_frame(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 2);
  config.proc_margin_tq = 600;
  config.disc_rtt_range_tq = 800;
  add_onu(env, 3954, 0.0);
  env.model.allow_moves(true);
  env.model.set_latency_limit(300, true);
  env.model.set_gate_timeout(8000);
  // The frame a moved member left keeps its entry and strobe
  env.us_source.allow_stray_strobes(true);

  const uint16_t leads[] = {64, MO_GATE_LEAD_RESET};
  SweepResult results[2];
  for (int phase = 0; phase < 2; phase++)
    if (!ofdma_moved_gate_phase(env, leads[phase], &results[phase])) return;
  for (int phase = 0; phase < 2; phase++)
    if (results[phase].over > 0) {
      fail(format("GATE_LEAD %u TQ: %s, %d REPORTs over the bound", leads[phase], results[phase].first_over.c_str(),
                  results[phase].over));
      return;
    }
  frame_figures(env);
  onu_figures(env);
}

const std::vector<OfdmaTestCase>& release_cases() {
  static const std::vector<OfdmaTestCase> cases = {
      {"ofdma_moved_gate_one_frame", 4000000, ofdma_moved_gate_one_frame},
  };
  return cases;
}

}  // namespace

const OfdmaTestCase* find_ofdma_release_test(const std::string& name) {
  for (const auto& candidate : release_cases())
    if (candidate.name == name) return &candidate;
  return nullptr;
}

}  // namespace tb
