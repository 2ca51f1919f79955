// OFDMA top-level tests of the frame length changed under a checked calendar swap, and of frames longer than the period
#include <algorithm>
#include <map>

#include "tests_ofdma_steps.h"

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;  // 312.5 cycles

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

// 625 TQ of round trip per km, and a cycle phase
Cycle rtt_of_km(double km, int phase) { return static_cast<Cycle>(km * 625) * CYCLES_PER_TQ + phase; }

// The stopped scheduler and the enable, as seen by STATUS some 3,000 cycles later. A refused enable leaves the
// scheduler stopped with a configuration error.
bool enable_and_check(OfdmaEnv& env, bool discovery, uint32_t* control, uint32_t* state) {
  env.enable(discovery);
  env.run(3100);
  *control = env.read(MO_REG_CTRL);
  *state = env.read(MO_REG_STATUS);
  if (!MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, *state) && !MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, *state))
    fail(format("the enable neither started the scheduler nor raised a configuration error (CTRL 0x%x, %s)", *control,
                status_bits(*state).c_str()));
  return MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, *state);
}

// The OFDMA form of swap_settings_change: two groups at the smallest spacing the swap check takes with frames of 64
// symbols of 10 TQ, 649 TQ apart, and the frame doubled to 128 symbols once the check has passed, while the swap
// waits for its boundary with the scheduler stopped. The enable comes before the boundary. Reservation frames must
// never arrive closer than the spacing rule of the frame length in force, and the swap may not vanish without a
// configuration error.
void ofdma_swap_settings_change(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 2);
  fixed_class(config, 2);
  // Polls every 16,000 cycles, so that the stop can outlast the poll interval and the restart polls are due
  for (int llid = 0; llid < 2; llid++) config.llid[llid].poll_interval = 50;
  config.cycle_period = 30000u << 8;
  config.symbol_tq = 10;
  config.frame_symbols = 64;
  add_onu(env, rtt_of_km(4.0, 1), 0.0, 8);
  add_onu(env, rtt_of_km(13.0, 3), 0.0, 8);
  env.model.set_latency_limit(300, false);
  OfdmaCalendar calendar(env);

  const uint32_t first_phase = 1000;
  const uint32_t second_phase = first_phase + static_cast<uint32_t>(config.frame_tq() + config.guard_tq + 1);
  CalendarBank bank = {{0, first_phase, 600}, {1, second_phase, 600}};
  OfdmaConfig doubled = config;
  doubled.frame_symbols = 128;
  const int checked_frame = config.frame_tq();
  if (!OfdmaCalendar::violation(config, bank).empty() || OfdmaCalendar::violation(doubled, bank).empty()) {
    fail(format("test error: the calendar breaks the swap checks with the first frame length (%s) or keeps them with "
                "the doubled one",
                OfdmaCalendar::violation(config, bank).c_str()));
    return;
  }

  // Every reservation frame against its neighbours, by the spacing rule of the frame length in force. A member's
  // target is rounded to a TQ, so one TQ of slack is allowed.
  std::map<int64_t, int> frame_arrivals;
  int64_t closest = INT64_MAX;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid > 1 || message.bitmap != 0x01) return;
    int64_t egress = env.olt_time(frame.sof_cycle) / CYCLES_PER_TQ;
    int64_t target = unwrap_tq(message.timestamp, egress) + static_cast<int32_t>(message.start);
    int64_t arrival = CYCLES_PER_TQ * implied_arrival_tq(target, env.model.rtt(frame.llid));
    int64_t rule = CYCLES_PER_TQ * static_cast<int64_t>(config.frame_tq() + config.guard_tq + 1);
    auto check = [&](int64_t earlier, int64_t later) {
      if (later == earlier) return;
      closest = std::min(closest, later - earlier);
      if (later - earlier < rule - CYCLES_PER_TQ)
        fail(format("reservation frames arrive at %lld and %lld, %lld cycles apart, below the %lld cycles of a frame, "
                    "the guard and 1 TQ with the frame length in force",
                    (long long)earlier, (long long)later, (long long)(later - earlier), (long long)rule));
    };
    auto next = frame_arrivals.lower_bound(arrival);
    if (next != frame_arrivals.end()) check(arrival, next->first);
    if (next != frame_arrivals.begin()) check(std::prev(next)->first, arrival);
    frame_arrivals[arrival] = frame.llid;
  };

  // Registration under an empty calendar, then the scheduler stopped with nothing in flight
  if (!calendar_bring_up(env, calendar, CalendarBank())) return;
  if (!register_in_order(env, 2)) return;
  env.model.set_service_check(false);
  env.run(100 * MICROSECOND);
  if (env.stopped()) return;
  env.write(MO_REG_CTRL, 0);
  env.run_until([&] { return env.model.quiet() && !env.us_source.pending() && !env.upstream.pending(); }, 400000,
                "the grants out at the stop to complete");
  env.run(64 * CYCLES_PER_TQ * static_cast<Cycle>(config.llid[0].poll_interval));
  if (env.stopped()) return;

  // The swap just after a boundary, and its checks done long before the frame length changes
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
    fail(format("a calendar that keeps the swap checks with the frame length in force was refused or lost before its "
                "boundary (%s, 3,000 cycles after the command)",
                status_bits(checked).c_str()));
    return;
  }

  // 64 to 128 symbols, then the enable, both before the boundary
  auto write = env.axi.write(MO_REG_OFDMA_FRAME, doubled.frame_symbols, env.now());
  env.run_until([&] { return write->done; }, 2000, "the OFDMA_FRAME write");
  uint32_t symbols = env.read(MO_REG_OFDMA_FRAME);
  bool doubled_taken = symbols == doubled.frame_symbols;
  if (!doubled_taken && symbols != config.frame_symbols)
    fail(format("OFDMA_FRAME reads %u after %u was written over %u", symbols, doubled.frame_symbols,
                config.frame_symbols));
  if (doubled_taken) config.frame_symbols = doubled.frame_symbols;
  uint32_t control = 0, enabled = 0;
  bool running = enable_and_check(env, false, &control, &enabled);
  if (env.stopped()) return;
  if (!running) calendar.cancel_swap();
  status().figure(format("calendar groups at phases %u and %u: frames of %d TQ as checked and %d TQ doubled, spacing "
                         "rule %d and %d TQ",
                         first_phase, second_phase, checked_frame, doubled.frame_tq(),
                         checked_frame + config.guard_tq + 1, doubled.frame_tq() + config.guard_tq + 1));
  status().figure(format("swap commanded %lld cycles after a boundary with the scheduler stopped, %s 3,000 cycles "
                         "later; OFDMA_FRAME write answered %s and reads %u (%s); enable before the boundary: CTRL "
                         "0x%x, %s",
                         (long long)(calendar.olt(commanded) - boundary), status_bits(checked).c_str(),
                         response_name(write->response), symbols, doubled_taken ? "doubled" : "kept", control,
                         status_bits(enabled).c_str()));

  // The swap ends at the boundary or before it
  uint32_t ended = 0;
  Cycle cleared = -1;
  Cycle end = env.now() + env.swap_limit();
  while (!env.stopped() && env.now() < end && cleared < 0) {
    ended = env.read(MO_REG_STATUS);
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, ended)) cleared = env.now();
    else env.run(200);
  }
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
  else outcome = doubled_taken ? "the calendar became active with the doubled frame" :
                                 "the frame write was refused and the calendar became active as checked";
  status().figure(format("SWAP_PENDING clear %lld cycles after the boundary, %s: %s",
                         (long long)(calendar.olt(cleared) - swap_boundary), status_bits(ended).c_str(),
                         outcome.c_str()));
  if (running && refused) calendar.cancel_swap();

  // The shadow bank holds the calendar whether the swap was refused or done and refreshed
  for (int index = 0; index < 3 && !env.stopped(); index++) {
    uint32_t expected[MO_TABLE_DATA_WORDS], words[MO_TABLE_DATA_WORDS] = {};
    pack_calendar(index < static_cast<int>(bank.size()) ? &bank[index] : nullptr, expected);
    env.table_read(MO_TABLE_CALENDAR, static_cast<uint32_t>(index), words, 2);
    require(words[0] == expected[0] && (words[1] & 0xFFFF) == expected[1],
            format("calendar entry %d reads %04x_%08x in the shadow bank after the swap ended, expected %04x_%08x",
                   index, words[1] & 0xFFFF, words[0], expected[1], expected[0]));
  }

  // Several periods on whatever calendar the walkers now run
  int64_t period_cycles = CYCLES_PER_TQ * static_cast<int64_t>(config.cycle_period >> 8);
  env.run(4 * period_cycles);
  status().figure(format("reservation GATEs %d, closest frame arrivals %s",
                         calendar.gates(),
                         closest == INT64_MAX ? "none" : format("%lld cycles apart", (long long)closest).c_str()));
  if (env.stopped()) return;
  if (running && !refused)
    require(calendar.gates() >= 4, format("only %d reservation GATEs in the four periods after the swap became active",
                                          calendar.gates()));
  else
    require(calendar.gates() == 0, format("%d reservation GATEs from a calendar that never became active",
                                          calendar.gates()));
  if (refused || !running) env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_CONFIG_ERROR);
  if (!running) return;
  env.downstream_hook = nullptr;
  calendar_finish(env, calendar);
  if (running && !refused) calendar_figures(calendar);
  frame_figures(env);
}

// One run of ofdma_long_frame with the period given: frames of 255 symbols of 64 TQ, which the enable must refuse or
// serve. Served, each ONU registers through a REGISTER_ACK frame of that length, and both keep being granted.
void long_frame_phase(OfdmaEnv& env, uint32_t cycle_period) {
  OfdmaConfig& config = env.config;
  config.cycle_period = cycle_period;
  config.symbol_tq = 40;
  config.frame_symbols = 16;
  env.reset(16);
  if (!env.bring_up(false)) return;
  env.write(MO_REG_CTRL, 0);
  config.symbol_tq = 64;
  config.frame_symbols = 255;
  env.write(MO_REG_OFDMA_SYMBOL, config.symbol_tq);
  env.write(MO_REG_OFDMA_FRAME, config.frame_symbols);
  if (env.read(MO_REG_OFDMA_SYMBOL) != config.symbol_tq || env.read(MO_REG_OFDMA_FRAME) != config.frame_symbols) {
    fail("test error: the OFDMA frame settings did not take with the scheduler stopped");
    return;
  }
  const Cycle frame_cycles = config.frame_cycles();
  const Cycle service = 64 * CYCLES_PER_TQ * static_cast<Cycle>(config.llid[0].service_interval);
  std::string label = format("period %.1f TQ", cycle_period / 256.0);

  int frames_before = env.control_frames();
  uint32_t control = 0, state = 0;
  bool running = enable_and_check(env, true, &control, &state);
  if (env.stopped()) return;
  if (!running) {
    status().figure(format("%s, frames of %d TQ: enable refused, CTRL 0x%x, %s, %d control frames sent",
                           label.c_str(), config.frame_tq(), control, status_bits(state).c_str(),
                           env.control_frames() - frames_before));
    require(env.control_frames() == frames_before, "control frames sent after a refused enable");
    env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_CONFIG_ERROR);
    return;
  }

  // Registration, with a REGISTER_ACK frame of 16,320 TQ for each ONU. An activation polls at once, so the poll's
  // GATE must leave within the 3,000 cycles the model allows any grant.
  const Cycle registration = 1000000;
  const Cycle activation_poll = 3000;
  std::map<int, Cycle> acked;
  Cycle slowest_poll = 0;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (frame.type.opcode == OPCODE_REGISTER_ACK && frame.llid < NUM_LLIDS) acked[frame.llid] = frame.end_cycle;
  };
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || !acked.count(frame.llid)) return;
    Cycle delay = frame.sof_cycle - acked[frame.llid];
    acked.erase(frame.llid);
    slowest_poll = std::max(slowest_poll, delay);
    if (delay > activation_poll)
      fail(format("%s: the first GATE for LLID %d left %lld cycles after its REGISTER_ACK, beyond the %lld cycles of "
                  "a poll at activation",
                  label.c_str(), frame.llid, (long long)delay, (long long)activation_poll));
  };
  Cycle enabled = env.now();
  env.model.set_gate_timeout(static_cast<int>(registration));
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(true);
  while (!env.stopped() && env.now() < enabled + registration &&
         !(env.onus.all_active() && env.model.active_llids() == static_cast<int>(env.onus.size())))
    env.step();
  if (env.stopped()) return;
  int active = env.model.active_llids();
  if (active < static_cast<int>(env.onus.size())) {
    fail(format("%s: %d of %zu ONUs registered within %lld cycles with frames of %d TQ, and the enable was not "
                "refused (%d discovery windows, %d frames placed, %s)",
                label.c_str(), active, env.onus.size(), (long long)registration, config.frame_tq(),
                env.model.discovery_windows(), env.model.figures().frames,
                status_bits(env.read(MO_REG_STATUS)).c_str()));
    return;
  }
  env.run(activation_poll);
  if (env.stopped()) return;
  env.upstream_hook = nullptr;
  env.downstream_hook = nullptr;
  require(acked.empty(), format("%s: no GATE for an LLID within %lld cycles of its REGISTER_ACK", label.c_str(),
                                (long long)activation_poll));
  status().figure(format("%s, frames of %d TQ (%lld cycles): %zu ONUs registered %lld cycles after the enable, first "
                         "GATE at most %lld cycles after a REGISTER_ACK",
                         label.c_str(), config.frame_tq(), (long long)frame_cycles, env.onus.size(),
                         (long long)(env.now() - enabled), (long long)slowest_poll));
  env.enable(false);
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  env.model.set_gate_timeout(3000);

  // Light load on both, each served within a frame and its service interval
  std::vector<int> gates_before;
  for (size_t index = 0; index < env.onus.size(); index++) {
    gates_before.push_back(env.model.waits(env.onus[index].llid()).count);
    env.onus[index].set_load(0.02, env.now());
  }
  env.run(2 * (frame_cycles + service));
  if (env.stopped()) return;
  for (size_t index = 0; index < env.onus.size(); index++) {
    int llid = env.onus[index].llid();
    int gates = env.model.waits(llid).count - gates_before[index];
    status().figure(format("%s: LLID %d got %d GATEs in %lld cycles", label.c_str(), llid, gates,
                           (long long)(2 * (frame_cycles + service))));
    require(gates >= 2, format("%s: LLID %d got only %d GATEs in two frames and service intervals", label.c_str(), llid,
                               gates));
  }
  env.finish();
  frame_figures(env);
  latency_figures(env);
}

// Frames of 16,320 TQ, beside the smallest period the enable takes and beside the period's reset value
void ofdma_long_frame(OfdmaEnv& env) {
  ofdma_tables(env.config, 2);
  // The model does not follow the ACK timeout, so it is set beyond the registration bound
  env.config.ack_timeout_tq = 300000;
  add_onu(env, rtt_of_km(3.0, 2), 0.0);
  add_onu(env, rtt_of_km(11.0, 4), 0.0);
  env.model.set_latency_limit(300, false);
  long_frame_phase(env, 4096u << 8);
  if (env.stopped()) return;
  long_frame_phase(env, 0x1E8480);
}

const std::vector<OfdmaTestCase>& calendar_release_cases() {
  static const std::vector<OfdmaTestCase> cases = {
      {"ofdma_swap_settings_change", 6000000, ofdma_swap_settings_change},
      {"ofdma_long_frame", 6000000, ofdma_long_frame},
  };
  return cases;
}

}  // namespace

const OfdmaTestCase* find_ofdma_calendar_release_test(const std::string& name) {
  for (const auto& candidate : calendar_release_cases())
    if (candidate.name == name) return &candidate;
  return nullptr;
}

}  // namespace tb
