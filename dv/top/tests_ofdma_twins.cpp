#include "tests_ofdma.h"

#include <algorithm>
#include <numeric>

#include "crc32.h"
#include "ofdma_calendar.h"

namespace tb {

namespace {

constexpr Cycle MICROSECOND = 312;  // 312.5 cycles

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

// Common steps, as the other OFDMA tests take them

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

// 625 TQ of round trip per km, and a cycle phase
Cycle rtt_of_km(double km, int phase) { return static_cast<Cycle>(km * 625) * CYCLES_PER_TQ + phase; }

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
  status().figure(format("frames %d, shared by two or more members %d, at most %d members, %d member GATEs checked",
                         figures.frames, figures.shared_frames, figures.most_members, figures.members_checked));
  if (figures.arrival_error_low <= figures.arrival_error_high)
    status().figure(format("member arrival minus frame time from %d to %d cycles (limit 2), frames delivered %d",
                           figures.arrival_error_low, figures.arrival_error_high, env.upstream.frames_delivered()));
  status().figure(format("grants %d from REPORTs and %d from pending, polls %d, trims %d", figures.grants_from_reports,
                         figures.grants_from_pending, figures.polls, figures.trims));
}

void report_accounting(OfdmaEnv& env) {
  const auto& counts = env.model.report_counts();
  status().figure(format("REPORTs accepted %d: %d granted at once, %d idle, %d pending, of which %d replaced by a "
                         "newer one and %d served; %d left pending",
                         counts.accepted, counts.granted, counts.idle, counts.pended, counts.replaced, counts.served,
                         env.model.pending_requests()));
  require(counts.granted + counts.idle + counts.pended == counts.accepted &&
              counts.replaced + counts.served + counts.dropped + env.model.pending_requests() == counts.pended,
          "a REPORT was lost: the REPORT accounting does not add up");
}

// Reservation steps

constexpr uint8_t FIXED_SLA = 3;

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
  for (size_t index = 0; index < env.onus.size(); index++)
    env.onus[index].set_request_filter([&calendar](Cycle arrival, Cycle length) {
      return calendar.clear_of_reservations(calendar.olt(arrival), length);
    });
  env.reset(16);
  if (!env.bring_up(true, [&] { calendar.write_shadow(bank); })) return false;
  calendar.start(bank, env.loaded_at(), env.now());
  return !env.stopped();
}

// ONU n of the first ones registers alone, so that it gets the LLID n the calendar names, and the rest follow
bool register_fixed_first(OfdmaEnv& env, int fixed) {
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
  if (!env.register_onus(3000000)) return false;
  env.enable(false);
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_discovery(false);
  return !env.stopped();
}

void run_to_mid_period(OfdmaEnv& env, OfdmaCalendar& calendar) {
  int64_t now = calendar.olt(env.now());
  int64_t period = calendar.period_of(now);
  int64_t middle = (calendar.boundary(period) + calendar.boundary(period + 1)) / 2;
  if (middle < now + 200) middle = (calendar.boundary(period + 1) + calendar.boundary(period + 2)) / 2;
  env.run(middle - now);
}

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
  status().figure(format("reservation GATEs %d in %d frames, %d frames received, reservations owed %d", calendar.gates(),
                         calendar.frames(), calendar.frames_checked(), calendar.required()));
  if (calendar.deviation_low() <= calendar.deviation_high())
    status().figure(format("member arrival minus A from %lld to %lld cycles (limit 2), minus A* from %lld to %lld "
                           "cycles (limit 5)",
                           (long long)calendar.deviation_low(), (long long)calendar.deviation_high(),
                           (long long)calendar.offset_low(), (long long)calendar.offset_high()));
  else
    fail("no symbols of a reservation frame arrived");
  if (!calendar.target_mismatch().empty()) fail(calendar.target_mismatch());
  if (calendar.wait_low() <= calendar.wait_high())
    status().figure(format("reservation wait times %lld to %lld TQ, longest release to GATE %lld cycles",
                           (long long)calendar.wait_low(), (long long)calendar.wait_high(),
                           (long long)calendar.longest_release_to_gate()));
}

// Tests

// LLID 0 at 20 km has a reservation frame of its own twice a period, released at the smallest release lead the
// OFDMA enable check takes, while 9,600-byte frames fill the downstream. Every reservation GATE must still leave by
// its latest egress, so none is dropped, and every member must arrive within 1 TQ of A*.
void ofdma_jumbo_fixed_release(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 4);
  fixed_class(config, 1);
  config.release_lead_tq = static_cast<uint32_t>(config.min_release_lead_tq() + config.eq_margin_tq);
  const double distances[] = {20.0, 3.0, 9.0, 16.0};
  for (int index = 0; index < 4; index++)
    add_onu(env, rtt_of_km(distances[index], (index * 2 + 1) % CYCLES_PER_TQ), index ? 0.2 : 0.0, 8);
  env.model.set_latency_limit(300, true);
  CalendarBank bank = {{0, 100, 1500}, {0, 4000, 1500}};
  OfdmaCalendar calendar(env);

  // Slack of every reservation GATE against its latest egress
  int64_t least_slack = INT64_MAX;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid != 0 || message.bitmap != 0x01) return;
    int64_t egress = env.olt_time(frame.sof_cycle) / CYCLES_PER_TQ;
    int64_t target = unwrap_tq(message.timestamp, egress) + static_cast<int32_t>(message.start);
    least_slack = std::min<int64_t>(least_slack, target - config.wait_minimum_tq() - PCS_TX_LATENCY_TQ - egress);
  };

  if (!calendar_bring_up(env, calendar, bank)) return;
  if (!register_fixed_first(env, 1)) return;
  env.ds_source.set_mode(MacDownstreamSource::Mode::JUMBO);
  int gates_before = calendar.gates();
  Cycle begin = env.now();
  env.run(2000 * MICROSECOND);
  if (env.stopped()) return;
  int periods = static_cast<int>((env.now() - begin) * 256 / (CYCLES_PER_TQ * static_cast<int64_t>(config.cycle_period)));
  int gates = calendar.gates() - gates_before;
  uint32_t drops = env.read(MO_REG_COUNT(MO_COUNT_FIXED_GATE_DROPS));
  status().figure(format("release lead %u TQ, %d jumbo frames, %d reservation GATEs in %d periods, least slack to the "
                         "latest egress %s, FIXED_GATE_DROPS %u",
                         config.release_lead_tq, env.data_frames(), gates, periods,
                         least_slack == INT64_MAX ? "none" : format("%lld TQ", (long long)least_slack).c_str(), drops));
  require(drops == 0, format("%u reservation GATEs dropped at the minimum release lead", drops));
  require(env.data_frames() >= 100, "the downstream carried fewer than 100 jumbo frames");
  require(gates >= 2 * (periods - 1), format("only %d reservation GATEs in %d periods of two", gates, periods));
  env.downstream_hook = nullptr;
  calendar_finish(env, calendar);
  calendar_figures(calendar);
  frame_figures(env);
  latency_figures(env);
}

// One ONU's upstream delay grows by 13 cycles (41.6 ns), above the 10-cycle threshold, and another's by 9, below
// it. The first REPORT after the step raises one drift alarm and deregisters the first LLID. The second keeps its
// registration, and its later GATEs carry wait times for the RTT ranging measured after the step.
void ofdma_drift_alarm(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 4);
  for (int index = 0; index < 3; index++)
    add_onu(env, env.rng.range(0, 12500 * CYCLES_PER_TQ), 0.3);
  env.model.set_latency_limit(300, false);
  env.model.allow_drift(true);
  if (!start(env)) return;

  // No drift, no alarm
  env.run(1000 * MICROSECOND);
  if (env.stopped()) return;
  uint32_t alarms = env.read(MO_REG_COUNT(MO_COUNT_DRIFT_ALARMS));
  uint32_t cause = env.read(MO_REG_IRQ_CAUSE);
  status().figure(format("1 ms without drift: COUNT_DRIFT_ALARMS %u, IRQ_CAUSE 0x%03x", alarms, cause));
  require(alarms == 0 && !(cause >> MO_IRQ_DRIFT & 1), "a drift alarm was raised without drift");

  OfdmaOnu& victim = env.onus[0];
  OfdmaOnu& below = env.onus[1];
  int llid = victim.llid();
  int other = below.llid();
  int64_t other_rtt = env.model.rtt(other);
  std::vector<Deregistration> deregistrations;
  env.model.on_deregistration = [&](const Deregistration& event) { deregistrations.push_back(event); };
  Cycle drifted = env.now();
  victim.add_upstream_delay(13);
  below.add_upstream_delay(9);
  env.run_until([&] { return !deregistrations.empty(); }, 400 * MICROSECOND, "the drift deregistration");
  if (env.stopped()) return;
  Cycle alarm = 0;
  env.run_until(
      [&] {
        if (!alarm && (env.read(MO_REG_IRQ_CAUSE) >> MO_IRQ_DRIFT & 1)) alarm = env.now();
        return alarm != 0;
      },
      20000, "IRQ_CAUSE.DRIFT");
  if (env.stopped()) return;
  require(deregistrations[0].llid == llid && deregistrations[0].cause == DeregCause::DRIFT,
          "the first deregistration after the drift is not the drifted LLID's drift alarm");
  require(env.read(MO_REG_COUNT(MO_COUNT_DRIFT_ALARMS)) == 1, "COUNT_DRIFT_ALARMS is not 1 after the drift");
  status().figure(format("LLID %d drifted 13 cycles (41.6 ns) at cycle %lld, deregistered in the model at %lld, "
                         "IRQ_CAUSE.DRIFT read set at %lld",
                         llid, (long long)drifted, (long long)deregistrations[0].cycle, (long long)alarm));

  // The LLID 9 cycles off its reference keeps sending, and no further alarm comes
  Cycle quiet_from = env.now();
  int gates_before = env.model.waits(other).count;
  env.run(3000 * MICROSECOND);
  if (env.stopped()) return;
  uint32_t after = env.read(MO_REG_COUNT(MO_COUNT_DRIFT_ALARMS));
  int gates = env.model.waits(other).count - gates_before;
  status().figure(format("LLID %d RTT %lld cycles before the step and %lld after, %d GATEs for it in the %.2f ms that "
                         "followed, members sent on a GATE of the old RTT %d, GATEs placed with the old RTT %d",
                         other, (long long)other_rtt, (long long)env.model.rtt(other), gates,
                         (env.now() - quiet_from) / 312500.0, env.model.figures().stepped_members,
                         env.model.figures().old_rtt_gates));
  require(env.model.rtt(other) == other_rtt + 9, "ranging did not measure the 9-cycle step");
  require(env.model.active(other) && below.state() == OfdmaOnu::State::ACTIVE,
          format("LLID %d, 9 cycles from its reference, lost its registration", other));
  require(gates >= 5, format("only %d GATEs for LLID %d after its step", gates, other));
  require(after == 1, format("COUNT_DRIFT_ALARMS went from 1 to %u with no further drift", after));
  require(deregistrations.size() == 1, format("%zu deregistrations, expected the one drift", deregistrations.size()));
  status().figure(format("MPCPDUs dropped as unregistered %llu, as stale %llu, frames started early or late %d",
                         (unsigned long long)env.model.counts().global[MO_COUNT_UNREGISTERED],
                         (unsigned long long)env.model.counts().global[MO_COUNT_STALE_MPCPDUS],
                         env.model.early_late()));
  env.finish();
  latency_figures(env);
  frame_figures(env);
}

// Many LLIDs fill their member shares with REPORTs, one every 4 TQ, while 9,600-byte frames and long ready gaps hold
// the downstream. No MPCPDU may be dropped, and every REPORT-driven GATE must leave within 300 cycles plus the time
// the downstream was held.
void ofdma_mpcpdu_flood_ds_stall(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  const int count = 48;
  ofdma_tables(config, count);
  config.sla[0].max_window = 2000;
  config.sla[1].max_window = 1800;
  for (int index = 0; index < count; index++) config.llid[index].service_interval = 4000;
  // GATEs wait behind jumbo frames that ready gaps stretch. ONUs within 5 km keep the frame lead near 32,000
  // cycles, so that every LLID comes back often enough to keep the frames full of REPORTs.
  config.gate_lead_tq = 2400;
  config.disc_rtt_range_tq = 3200;
  for (int index = 0; index < count; index++) add_onu(env, env.rng.range(0, 3100 * CYCLES_PER_TQ), 0.0);
  if (!start(env, 4000000)) return;
  status().figure(format("%d ONUs registered by cycle %lld", count, (long long)env.now()));
  // The last discovery windows close
  env.run(200 * MICROSECOND);

  env.ds_source.set_mode(MacDownstreamSource::Mode::JUMBO);
  env.ds_sink.set_gaps(0.15, 300);
  env.model.set_latency_limit(300, true);
  env.model.set_completion_latency(true);
  env.model.set_gate_timeout(30000);
  // Each hold can also cost a wait for the next phase 0
  env.model.data_blocking = [&](Cycle from, Cycle to) {
    int runs = 0;
    Cycle held = env.downstream_held(from, to, &runs);
    return held + CYCLES_PER_TQ * runs;
  };
  for (size_t index = 0; index < env.onus.size(); index++) {
    env.onus[index].set_report_flood(true);
    env.onus[index].set_load(2.0, env.now());
  }

  // Drops counted so far come from the colliding REGISTER_REQs of discovery
  static const uint32_t drops[] = {MO_COUNT_DROP_FCS,     MO_COUNT_DROP_LENGTH, MO_COUNT_DROP_TRUNCATED,
                                   MO_COUNT_DROP_OPCODE,  MO_COUNT_DROP_FIELDS, MO_COUNT_DROP_LLID,
                                   MO_COUNT_UNREGISTERED, MO_COUNT_STALE_MPCPDUS};
  std::vector<uint32_t> drops_before;
  for (uint32_t counter : drops) drops_before.push_back(env.read(MO_REG_COUNT(counter)));

  // Measured once the flood frames follow each other
  std::vector<Cycle> reports;
  bool measuring = false;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (measuring && frame.type.opcode == OPCODE_REPORT) reports.push_back(frame.end_cycle);
  };
  env.run(150000);
  if (env.stopped()) return;
  Cycle begin = env.now();
  measuring = true;
  env.run(200000);
  measuring = false;
  if (env.stopped()) return;
  Cycle span = env.now() - begin;
  Cycle closest = INT64_MAX;
  for (size_t index = 1; index < reports.size(); index++)
    closest = std::min(closest, reports[index] - reports[index - 1]);
  int runs = 0;
  Cycle held = env.downstream_held(begin, env.now(), &runs);
  status().figure(format("%zu REPORTs in %lld cycles, one every %.1f cycles on average, closest %lld cycles apart",
                         reports.size(), (long long)span, reports.empty() ? 0.0 : double(span) / reports.size(),
                         (long long)(reports.size() > 1 ? closest : 0)));
  status().figure(format("downstream held %.1f%% of the time (%d holds), %d data frames", 100.0 * held / span, runs,
                         env.data_frames()));
  require(reports.size() * 40 >= static_cast<size_t>(span),
          format("the flood reached only %zu REPORTs in %lld cycles", reports.size(), (long long)span));

  std::string nonzero;
  for (size_t index = 0; index < drops_before.size(); index++) {
    uint32_t value = env.read(MO_REG_COUNT(drops[index])) - drops_before[index];
    if (value) nonzero += format(" counter %u rose by %u", drops[index], value);
  }
  require(nonzero.empty(), "MPCPDUs dropped during the flood:" + nonzero);
  require(!MO_FIELD_GET(MO_STATUS_STAT_OVERFLOW, env.read(MO_REG_STATUS)), "STATUS.STAT_OVERFLOW set by the flood");

  env.upstream_hook = nullptr;
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_report_flood(false);
  env.ds_sink.set_gaps(0.0, 0);
  env.finish();
  report_accounting(env);
  latency_figures(env);
  const auto& samples = env.model.completion_latencies();
  if (!samples.empty())
    status().figure(format("frame-start-to-GATE latency: max %lld cycles over %zu grants from pending requests",
                           (long long)*std::max_element(samples.begin(), samples.end()), samples.size()));
  status().figure(format("largest latency beyond 300 cycles plus the downstream holds: %lld cycles",
                         (long long)env.model.worst_latency_excess()));
  frame_figures(env);
}

// A second REPORT behind the data of every member becomes the pending request, and the DBA still holds one grant
// in service for the LLID, which the model checks at every GATE
void ofdma_two_reports_one_burst(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 2);
  // A short RTT range keeps the frame lead near 23,000 cycles, so the grants come often
  config.disc_rtt_range_tq = 3200;
  add_onu(env, rtt_of_km(5.0, 2), 0.8);
  env.model.set_latency_limit(300, false);
  if (!start(env)) return;
  env.onus[0].set_two_reports(true);
  int reports_before = env.onus[0].reports_sent();
  int frames_before = env.onus[0].frames_sent();
  env.run(1200 * MICROSECOND);
  if (env.stopped()) return;
  int frames = env.onus[0].frames_sent() - frames_before;
  int reports = env.onus[0].reports_sent() - reports_before;
  status().figure(format("%d members sent with %d REPORTs, %d grants from pending requests", frames, reports,
                         env.model.figures().grants_from_pending));
  require(reports > frames + 5, "the ONU sent too few second REPORTs");
  require(env.model.figures().grants_from_pending > 5, "the second REPORTs never became pending requests");
  env.finish();
  report_accounting(env);
  latency_figures(env);
  frame_figures(env);
}

std::vector<uint8_t> report_frame(uint64_t mac, uint32_t timestamp, uint8_t epoch) {
  ReportFields fields;
  fields.bitmap = 0x03;
  fields.count = 2;
  fields.epoch = epoch;
  fields.lengths[0] = 1000;
  fields.lengths[1] = 200;
  return encode_report(mac, timestamp, fields);
}

// MPCPDUs for every drop reason and a payload frame with a bad FCS, the same set the TDMA ONUs inject. The parser
// drops each one before its timestamp matters.
std::vector<InjectedFrame> malformed_frames(OfdmaEnv& env, const OfdmaOnu& onu) {
  uint16_t llid = static_cast<uint16_t>(onu.llid());
  uint64_t mac = onu.mac();
  uint8_t epoch = onu.epoch();
  std::vector<InjectedFrame> frames;

  // FCS
  {
    auto bytes = report_frame(mac, 0, epoch);
    bytes[44] ^= 0x40;
    frames.push_back({bytes, llid, -1});
  }
  // LENGTH: 68 bytes with a correct FCS
  {
    auto bytes = report_frame(mac, 0, epoch);
    bytes.resize(60);
    bytes.insert(bytes.end(), 4, 0);
    append_fcs(bytes);
    frames.push_back({bytes, llid, -1});
  }
  // TRUNCATED by the next start of frame
  frames.push_back({report_frame(mac, 0, epoch), llid, 10});
  // OPCODE: GATE and REGISTER, which only the OLT sends
  {
    auto bytes = mpcp_header(MAC_CONTROL_DA, mac, OPCODE_GATE, 0);
    append_fcs(bytes);
    frames.push_back({bytes, llid, -1});
    bytes = mpcp_header(MAC_CONTROL_DA, mac, OPCODE_REGISTER, 0);
    append_fcs(bytes);
    frames.push_back({bytes, llid, -1});
  }
  // LLID: REPORT on the broadcast LLID, REGISTER_REQ on a unicast one
  frames.push_back({report_frame(mac, 0, epoch), LLID_BROADCAST, -1});
  frames.push_back({encode_register_req(mac, 0, REQ_FLAG_REGISTER, 4), llid, -1});
  // FIELDS: count against bitmap, a length in a clear slot, a bad ACK flag
  {
    auto bytes = report_frame(mac, 0, epoch);
    bytes[REPORT_OFS_QUEUE_COUNT] = 3;
    bytes.resize(60);
    append_fcs(bytes);
    frames.push_back({bytes, llid, -1});
    bytes = report_frame(mac, 0, epoch);
    put16(bytes, REPORT_OFS_QUEUE_LENGTH + 2 * 5, 64);
    bytes.resize(60);
    append_fcs(bytes);
    frames.push_back({bytes, llid, -1});
    frames.push_back({encode_register_ack(mac, 0, 0x07, epoch, llid, 0), llid, -1});
  }
  // A payload frame with a bad FCS passes with the error flag
  {
    auto bytes = make_payload(env.rng, 200, 0x020000000001ull, mac, 0x0800);
    bytes[100] ^= 1;
    frames.push_back({bytes, llid, -1});
  }
  // TRUNCATED at the end of the member's share, by the next member's first frame or the end of the burst
  frames.push_back({report_frame(mac, 0, epoch), llid, 6});
  return frames;
}

// One ONU sends a malformed MPCPDU of every drop reason after the REPORT of its members. Each reason is counted,
// and the counters read over AXI equal the model's at the end.
void ofdma_malformed_mpcpdus(OfdmaEnv& env) {
  OfdmaConfig& config = env.config;
  ofdma_tables(config, 2);
  OfdmaOnu& onu = add_onu(env, rtt_of_km(8.0, 3), 0.4);
  env.model.set_latency_limit(300, false);
  if (!start(env)) return;
  env.run(50 * MICROSECOND);

  std::vector<InjectedFrame> frames = malformed_frames(env, onu);
  for (const auto& frame : frames) onu.inject(frame);
  int sent = onu.frames_sent();
  env.run_until([&] { return !onu.holds_injected(); }, 2000 * MICROSECOND, "members to carry the frames");
  if (env.stopped()) return;
  int members = onu.frames_sent() - sent;
  env.run(100 * MICROSECOND);
  if (env.stopped()) return;
  const ModelCounts& counts = env.model.counts();
  std::string summary;
  for (int reason = 0; reason < NUM_DROP_REASONS; reason++) {
    summary += format(" %s %llu", drop_name(static_cast<Drop>(reason)), (unsigned long long)counts.global[reason]);
    require(counts.global[reason] > 0, format("no %s drop was produced", drop_name(static_cast<Drop>(reason))));
  }
  status().figure(format("%zu frames injected in %d members, drops by reason:%s", frames.size(), members,
                         summary.c_str()));
  env.finish();
  frame_figures(env);
}

const std::vector<OfdmaTestCase>& twin_cases() {
  static const std::vector<OfdmaTestCase> cases = {
      {"ofdma_jumbo_fixed_release", 6000000, ofdma_jumbo_fixed_release},
      {"ofdma_drift_alarm", 6000000, ofdma_drift_alarm},
      {"ofdma_mpcpdu_flood_ds_stall", 6000000, ofdma_mpcpdu_flood_ds_stall},
      {"ofdma_two_reports_one_burst", 3000000, ofdma_two_reports_one_burst},
      {"ofdma_malformed_mpcpdus", 3000000, ofdma_malformed_mpcpdus},
  };
  return cases;
}

}  // namespace

const OfdmaTestCase* find_ofdma_twin_test(const std::string& name) {
  for (const auto& candidate : twin_cases())
    if (candidate.name == name) return &candidate;
  return nullptr;
}

}  // namespace tb
