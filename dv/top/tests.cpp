#include "tests.h"

#include <algorithm>
#include <deque>
#include <functional>
#include <numeric>

#include "crc32.h"
#include "test_steps.h"
#include "tests_tokens.h"

namespace tb {

void default_tables(OltConfig& config, int llids) {
  config.configured_llids = llids;
  config.sla[0] = SlaEntry();
  config.sla[1] = SlaEntry();
  config.sla[1].sla_class = MO_CLASS_BEST_EFFORT;
  config.sla[1].max_window = 4000;
  for (int index = 0; index < llids; index++) {
    LlidEntry& entry = config.llid[index];
    entry.enable = true;
    entry.poll_interval = 400;
    entry.service_interval = 1000;
    entry.force_report = index % 3 == 2 ? 0x81 : 0;
    entry.sla_index = static_cast<uint8_t>(index % 2);
  }
}

void add_onus(Env& env, int count, double load, double max_km) {
  for (int index = 0; index < count; index++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * max_km;
    settings.load_bytes_per_cycle = load;
    settings.pending_depth = static_cast<int>(env.rng.range(2, 6));
    env.onus.add(settings);
  }
}

bool start(Env& env, Cycle registration_timeout) {
  env.reset(16);
  if (!env.bring_up(true)) return false;
  if (!env.register_onus(registration_timeout)) return false;
  env.enable(false);
  return !env.stopped();
}

void latency_figures(Env& env) {
  const auto& samples = env.model.latencies();
  if (samples.empty()) {
    status().figure("REPORT-to-GATE latency: no samples");
    return;
  }
  Cycle low = *std::min_element(samples.begin(), samples.end());
  Cycle high = *std::max_element(samples.begin(), samples.end());
  double mean = std::accumulate(samples.begin(), samples.end(), 0.0) / samples.size();
  status().figure(format("REPORT-to-GATE latency: min %lld, mean %.1f, max %lld cycles over %zu REPORTs",
                         (long long)low, mean, (long long)high, samples.size()));
}

void traffic_figures(Env& env) {
  int bursts = 0, reports = 0;
  for (size_t index = 0; index < env.onus.size(); index++) {
    bursts += env.onus[index].bursts_sent();
    reports += env.onus[index].reports_sent();
  }
  status().figure(format("ONUs %zu, bursts %d, REPORTs %d, grants %d from REPORTs and %d from pending, polls %d",
                         env.onus.size(), bursts, reports, env.model.grants_from_reports(),
                         env.model.grants_from_pending(), env.model.polls()));
  status().figure(format("upstream payload frames checked %d, downstream data frames %d, control frames %d",
                         env.us_sink.payload_checked(), env.data_frames(), env.control_frames()));
  int attempts = 0;
  for (size_t index = 0; index < env.onus.size(); index++) attempts += env.onus[index].attempts();
  status().figure(format("discovery windows %d, REGISTER_REQs %d, collisions %llu, brx_reset_o strobes checked %d, "
                         "interrupt rises %d",
                         env.model.discovery_windows(), attempts,
                         (unsigned long long)env.model.counts().global[MO_COUNT_COLLISIONS],
                         env.us_source.strobes_seen(), env.irq.rises()));
}

namespace {

constexpr Cycle MICROSECOND = 312;  // 312.5 cycles

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

void set_rates(SlaEntry& entry, double committed_mbps, uint32_t committed_depth, double peak_mbps,
               uint32_t peak_depth) {
  entry.cir_rate = rate_of(committed_mbps);
  entry.cir_depth = committed_depth;
  entry.pir_rate = rate_of(peak_mbps);
  entry.pir_depth = peak_depth;
}

void rate_figure(const OltConfig& config, int entries) {
  std::string text;
  for (int index = 0; index < entries; index++) {
    const SlaEntry& entry = config.sla[index];
    text += format("%s %d: %s, committed %.0f Mb/s depth %u, peak %.0f Mb/s depth %u, window %u", index ? ";" : "",
                   index, entry.sla_class == MO_CLASS_ASSURED ? "assured" : "best effort", mbps_of(entry.cir_rate),
                   entry.cir_depth, mbps_of(entry.pir_rate), entry.pir_depth, entry.max_window);
  }
  status().figure("service levels" + text);
}

// Tests

// A read and a write of one register offered together: the read sees the old value unless the write got in first
void read_during_write(Env& env) {
  uint32_t old_mask = env.read(MO_REG_IRQ_MASK);
  uint32_t new_mask = old_mask ^ 0x3;
  env.axi.set_max_delay(0);
  auto write = env.axi.write(MO_REG_IRQ_MASK, new_mask, env.now());
  auto read = env.axi.read(MO_REG_IRQ_MASK, env.now());
  env.run_until([&] { return write->done && read->done; }, 100, "a read and a write of IRQ_MASK");
  env.axi.set_max_delay(2);
  if (env.stopped()) return;
  Cycle written = std::max(write->address_cycle, write->data_cycle);
  uint32_t expected = read->address_cycle <= written ? old_mask : new_mask;
  require(read->read_data == expected,
          format("IRQ_MASK read beside a write returned 0x%03x, expected 0x%03x (read taken at %lld, write at %lld)",
                 read->read_data, expected, (long long)read->address_cycle, (long long)written));
  status().figure(format("read and write of IRQ_MASK offered together: read taken %lld cycles from the write",
                         (long long)(read->address_cycle - written)));
  env.write(MO_REG_IRQ_MASK, old_mask);
}

void one_onu_end_to_end(Env& env) {
  default_tables(env.config, 4);
  // The MPCP clock wraps about 1 ms after it is loaded, in the middle of the traffic
  env.config.time_load = 0xFFFF0000u;
  add_onus(env, 1, 0.4);
  env.ds_source.set_mode(MacDownstreamSource::Mode::RANDOM, 0.002);
  env.model.set_latency_limit(300, true);
  if (!start(env)) return;
  status().figure(format("ONU at %.2f km (RTT %lld cycles) registered at cycle %lld", env.onus[0].distance_km(),
                         (long long)env.onus[0].rtt_cycles(), (long long)env.now()));

  read_during_write(env);
  int bursts_before = env.onus[0].bursts_sent();
  env.run(1100 * MICROSECOND);
  require(env.onus[0].bursts_sent() - bursts_before > 20, "fewer than 20 bursts in 1.1 ms");
  require(env.model.grants_from_reports() > 10, "fewer than 10 REPORT-driven grants in 1.1 ms");
  require(env.us_sink.payload_checked() > 0, "no upstream payload frame reached the MAC");
  Cycle wrap = (int64_t(1) << 32) * CYCLES_PER_TQ - env.olt_time(0);
  require(wrap < env.now(), "the MPCP clock did not wrap during the test");
  status().figure(format("MPCP clock wrapped at cycle %lld", (long long)wrap));
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}

void fast_grant(Env& env, bool loaded) {
  default_tables(env.config, 8);
  // ONUs in pairs at one distance and a narrow random range, so REGISTER_REQs collide and back off
  env.config.disc_random_base_tq = 128;
  for (int pair = 0; pair < 4; pair++) {
    OnuSettings settings;
    settings.distance_km = env.rng.uniform() * 10.0;
    settings.load_bytes_per_cycle = 0.4;
    env.onus.add(settings);
    env.onus.add(settings);
  }
  if (!start(env)) return;

  env.model.set_latency_limit(300, loaded);
  if (loaded) env.ds_source.set_mode(MacDownstreamSource::Mode::JUMBO);
  env.run(800 * MICROSECOND);
  require(env.model.latencies().size() >= 40, "fewer than 40 REPORT-to-GATE samples");
  if (loaded) require(env.data_frames() >= 50, "the downstream carried fewer than 50 jumbo frames");
  env.finish();
  latency_figures(env);
  if (loaded)
    status().figure(format("largest latency beyond 300 cycles plus the data frame in flight: %lld cycles",
                           (long long)env.model.worst_latency_excess()));
  traffic_figures(env);
}

void fast_grant_idle(Env& env) { fast_grant(env, false); }
void fast_grant_loaded(Env& env) { fast_grant(env, true); }

void jumbo_move(Env& env) {
  default_tables(env.config, 2);
  env.config.gate_lead_tq = 60;
  add_onus(env, 1, 0.5, 5.0);
  if (!start(env)) return;

  // Hold the downstream with a jumbo frame right after a REPORT, so its GATE cannot leave in time
  bool armed = false;
  Cycle report_end = 0;
  int llid = env.onus[0].llid();
  env.run(50 * MICROSECOND);
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (armed || !frame.type.good || frame.type.opcode != OPCODE_REPORT || frame.llid != llid) return;
    bool data = false;
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      data = data || get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH + 2 * queue) != 0;
    if (!data) return;
    armed = true;
    report_end = frame.end_cycle;
    env.ds_source.queue_frame(MAX_FRAME_BYTES);
  };
  int64_t moved_by = -1;
  Cycle moved_gate = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (!armed || moved_by >= 0 || message.opcode != OPCODE_GATE || frame.llid != llid || message.bitmap == 0) return;
    int64_t timestamp = unwrap_tq(message.timestamp, env.olt_time(env.now()) / CYCLES_PER_TQ);
    int64_t arrival = unwrap_tq(message.start, timestamp) * CYCLES_PER_TQ + env.onus[0].rtt_cycles();
    int64_t plain = env.olt_time(report_end) + env.onus[0].rtt_cycles() + CYCLES_PER_TQ * env.config.lead_tq();
    moved_by = arrival - plain;
    moved_gate = frame.sof_cycle;
  };
  env.model.set_latency_limit(300, true);
  env.model.set_expected_moves(1);
  env.run_until([&] { return moved_by >= 0; }, 600 * MICROSECOND, "the GATE behind the jumbo frame");
  if (env.stopped()) return;
  status().figure(format("GATE behind the jumbo frame left %lld cycles after the REPORT, burst placed %lld cycles "
                         "after the earliest unmoved placement",
                         (long long)(moved_gate - report_end), (long long)moved_by));
  require(moved_by >= CYCLES_PER_TQ * (MAX_FRAME_CYCLES / CYCLES_PER_TQ) - 2 * CYCLES_PER_TQ,
          format("the late GATE was not moved: its burst is only %lld cycles after the unmoved placement",
                 (long long)moved_by));
  // The test saw the move; the counter and the interrupt must agree
  env.model.count(MO_COUNT_GATE_MOVES);
  env.run(200 * MICROSECOND);
  env.finish();
  traffic_figures(env);
}

void report_all_bits_zero(Env& env) {
  default_tables(env.config, 2);
  env.config.llid[0].poll_interval = 100;
  env.config.llid[0].service_interval = 400;
  add_onus(env, 1, 0.4, 3.0);
  if (!start(env)) return;
  env.run(100 * MICROSECOND);

  int llid = env.onus[0].llid();
  int zero_reports = 0;
  Cycle zero_at = 0;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (!frame.type.good || frame.type.opcode != OPCODE_REPORT || frame.llid != llid) return;
    bool zero = frame.bytes[REPORT_OFS_BITMAP] == 0xFF && frame.bytes[REPORT_OFS_QUEUE_COUNT] == 8;
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      zero = zero && get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH + 2 * queue) == 0;
    if (zero && !zero_reports++) zero_at = frame.end_cycle;
  };
  Cycle poll_at = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (zero_reports && !poll_at && message.opcode == OPCODE_GATE && frame.llid == llid) poll_at = frame.sof_cycle;
  };

  env.onus[0].set_load(0);
  env.onus[0].flush_queues();
  env.run_until([&] { return poll_at != 0; }, 400 * MICROSECOND, "a poll after the all-zero REPORT");
  if (env.stopped()) return;
  int polls = env.model.polls();
  require(polls >= 2, "the idle LLID was not polled after its all-zero REPORT");
  status().figure(format("all-zero REPORT at cycle %lld, next GATE (a poll) %lld cycles later, poll interval %d cycles",
                         (long long)zero_at, (long long)(poll_at - zero_at),
                         env.config.llid[0].poll_interval * 64 * CYCLES_PER_TQ));

  env.onus[0].set_load(0.4);
  int grants = env.model.grants_from_reports();
  env.run(300 * MICROSECOND);
  require(env.model.grants_from_reports() > grants, "no grant after traffic came back");
  env.finish();
  traffic_figures(env);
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

// MPCPDUs for every drop reason and a payload frame with a bad FCS, in the order an ONU's bursts carry them.
// The parser drops each one before its timestamp matters.
std::vector<InjectedFrame> malformed_frames(Env& env, const Onu& onu) {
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
  // TRUNCATED by the end of the burst, last in its burst
  frames.push_back({report_frame(mac, 0, epoch), llid, 6});

  return frames;
}

void malformed_mpcpdus(Env& env) {
  default_tables(env.config, 2);
  add_onus(env, 1, 0.4, 8.0);
  if (!start(env)) return;
  env.run(50 * MICROSECOND);

  Onu& onu = env.onus[0];
  std::vector<InjectedFrame> frames = malformed_frames(env, onu);

  // Timestamps of the injected MPCPDUs do not matter to the parser; three or four go in each burst
  for (size_t index = 0; index < frames.size(); index++) {
    onu.inject(frames[index]);
    if (index % 4 == 3 || index + 1 == frames.size()) {
      int sent = onu.bursts_sent();
      env.run_until([&] { return onu.bursts_sent() > sent + 1; }, 400 * MICROSECOND, "bursts to carry the frames");
      if (env.stopped()) return;
    }
  }
  env.run(100 * MICROSECOND);
  const ModelCounts& counts = env.model.counts();
  std::string summary;
  for (int reason = 0; reason < NUM_DROP_REASONS; reason++) {
    summary += format(" %s %llu", drop_name(static_cast<Drop>(reason)), (unsigned long long)counts.global[reason]);
    require(counts.global[reason] > 0, format("no %s drop was produced", drop_name(static_cast<Drop>(reason))));
  }
  status().figure("drops injected by reason:" + summary);
  env.finish();
  traffic_figures(env);
}

void reset_mid_traffic(Env& env) {
  default_tables(env.config, 4);
  add_onus(env, 4, 0.4);
  env.ds_source.set_mode(MacDownstreamSource::Mode::RANDOM, 0.004);
  env.model.set_latency_limit(300, true);
  if (!start(env)) return;
  env.run(200 * MICROSECOND);
  status().figure(format("reset asserted at cycle %lld with %d REPORT-driven grants so far", (long long)env.now(),
                         env.model.grants_from_reports()));

  // Reset in the middle of bursts and data, then an access in the first cycle it is released
  if (!env.reset_with_first_cycle_access(12)) return;
  require(env.read(MO_REG_CTRL) == 0, "CTRL is not at its reset value after reset");
  require(env.read(0xFFC, AXI_SLVERR) == 0, "a read of an unmapped address did not return zero");

  // Everything again from reset values
  if (!env.wait_init()) return;
  if (!env.bring_up(true)) return;
  if (!env.register_onus(1500000)) return;
  env.enable(false);
  env.run(300 * MICROSECOND);
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}

// Power-on from many random initial states: ready outputs low through reset, no assertion in or after it
void power_on_sweep(Env& env, int seeds) {
  for (int seed = 1; seed <= seeds && !env.stopped(); seed++) {
    VerilatedContext context;
    Verilated::threadContextp(&context);
    context.fatalOnError(false);
    context.randReset(2);
    context.randSeed(seed * 7919);
    Vmo_top top(&context);
    top.clk_i = 0;
    top.rst_ni = 1;
    top.ds_in_valid_i = 0;
    top.us_in_valid_i = 0;
    top.us_in_keep_i = 0;
    top.us_burst_start_i = 0;
    top.us_burst_end_i = 0;
    top.ds_out_ready_i = 1;
    top.s_axil_awvalid_i = 0;
    top.s_axil_wvalid_i = 0;
    top.s_axil_arvalid_i = 0;
    top.s_axil_bready_i = 1;
    top.s_axil_rready_i = 1;
    top.eval();
    top.rst_ni = 0;
    top.eval();
    for (int cycle = 0; cycle < 24; cycle++) {
      if (cycle == 12) top.rst_ni = 1;
      top.clk_i = 0;
      top.eval();
      bool ready = top.ds_in_ready_o || top.s_axil_awready_o || top.s_axil_wready_o || top.s_axil_arready_o;
      if (cycle > 0 && cycle < 12 && ready)
        fail(format("power-on with random state %d: a ready output is high in reset cycle %d", seed, cycle));
      if (top.ds_out_valid_o || top.us_out_valid_o || top.brx_reset_o || top.irq_o)
        if (cycle > 0) fail(format("power-on with random state %d: an output is active in cycle %d", seed, cycle));
      top.clk_i = 1;
      top.eval();
      if (cycle == 0) {
        context.gotError(false);
        context.gotFinish(false);
        context.errorCount(0);
      }
      if (context.gotError()) fail(format("power-on with random state %d: RTL assertion in cycle %d", seed, cycle));
    }
    top.final();
  }
  Verilated::threadContextp(env.context());
}

void random_initial_state(Env& env) {
  power_on_sweep(env, 16);
  if (env.stopped()) return;
  status().figure("16 power-ons from random initial state, reset outputs checked");

  default_tables(env.config, 4);
  add_onus(env, 4, 0.4);
  env.ds_source.set_mode(MacDownstreamSource::Mode::RANDOM, 0.002);
  env.model.set_latency_limit(300, true);
  env.reset(1);
  if (!env.bring_up(true)) return;
  if (!env.register_onus(1500000)) return;
  env.enable(false);
  env.run(400 * MICROSECOND);
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}

void ds_backpressure(Env& env) {
  default_tables(env.config, 4);
  // A jumbo frame behind ready gaps takes up to twice its 2,400 cycles, so GATEs get a longer lead
  env.config.gate_lead_tq = 1200;
  add_onus(env, 4, 0.4);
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
  traffic_figures(env);
}

void two_reports_one_burst(Env& env) {
  default_tables(env.config, 2);
  add_onus(env, 1, 0.8, 10.0);
  if (!start(env)) return;
  env.onus[0].set_two_reports(true);
  env.run(600 * MICROSECOND);
  require(env.model.grants_from_pending() > 5, "the second REPORTs never became pending requests");
  require(env.model.max_grants_held() == 1, format("the LLID held %d grants at once", env.model.max_grants_held()));
  status().figure(format("most grants held by the LLID at once: %d", env.model.max_grants_held()));
  env.finish();
  traffic_figures(env);
}


void fast_grant_256(Env& env) {
  default_tables(env.config, NUM_LLIDS);
  // Only the activation poll until the swap below, so that no LLID is due before it
  for (int index = 0; index < NUM_LLIDS; index++) {
    env.config.llid[index].poll_interval = 20000;
    env.config.llid[index].service_interval = 30000;
  }
  // Busy LLIDs move to a short window at the swap, so their REPORTs come often
  env.config.sla[2].max_window = 2000;
  // Real rates. The busy LLIDs get 2 Gb/s, which refills their 2,000-byte window faster than their GATE loop can
  // spend it, so the latency figures are not mixed with REPORT-only grants.
  set_rates(env.config.sla[0], 125, 8000, 125, 8000);
  set_rates(env.config.sla[1], 50, 8000, 250, 8000);
  set_rates(env.config.sla[2], 2000, 8000, 2000, 8000);
  // The widest random range whose window still fits 65,535 TQ, so one window registers most of the population
  env.config.disc_random_base_tq = 0xC000;
  env.config.disc_max_exponent = 0;
  add_onus(env, NUM_LLIDS, 0.0);
  env.model.set_latency_limit(300, false);

  // Poll GATEs, with the other control frames sent since the one before
  std::vector<Cycle> last_gate(NUM_LLIDS, 0);
  std::vector<Cycle> poll_gates;
  std::vector<int> frames_between;
  std::vector<std::pair<Cycle, int>> data_gates;
  int others = 0;
  bool recording = false;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    bool unicast = message.opcode == OPCODE_GATE && !message.discovery() && frame.llid < NUM_LLIDS;
    if (unicast) last_gate[frame.llid] = frame.sof_cycle;
    if (!recording) return;
    if (unicast && message.bitmap == 0) {
      poll_gates.push_back(frame.sof_cycle);
      frames_between.push_back(others);
      others = 0;
    } else {
      others++;
      if (unicast) data_gates.push_back({frame.sof_cycle, frame.llid});
    }
  };
  if (!start(env, 4000000)) return;
  status().figure(format("256 ONUs registered by cycle %lld through %d discovery windows", (long long)env.now(),
                         env.model.discovery_windows()));
  rate_figure(env.config, 3);

  // The 32 nearest ONUs turn busy, and they are polled with the rest until their first REPORT with data
  std::vector<int> by_distance(env.onus.size());
  std::iota(by_distance.begin(), by_distance.end(), 0);
  std::sort(by_distance.begin(), by_distance.end(),
            [&](int a, int b) { return env.onus[a].rtt_cycles() < env.onus[b].rtt_cycles(); });
  std::vector<bool> busy(NUM_LLIDS, false);
  for (int rank = 0; rank < 32; rank++) {
    Onu& onu = env.onus[by_distance[rank]];
    onu.set_load(0.3);
    busy[onu.llid()] = true;
  }
  std::vector<std::pair<Cycle, int>> busy_reports;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (!frame.type.good || frame.type.opcode != OPCODE_REPORT || frame.llid >= NUM_LLIDS || !busy[frame.llid]) return;
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      if (get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH + 2 * queue) != 0) {
        busy_reports.push_back({frame.end_cycle, frame.llid});
        return;
      }
  };

  // A shorter poll interval through the shadow table. Every LLID has been quiet for longer than it when the swap
  // takes place, so all of them fall due at that boundary and the sweep polls them in one pass. Later rounds stay
  // together because a round's polls complete well within the interval.
  const uint16_t poll_interval = 500;
  const uint16_t service_interval = 2000;
  Cycle poll_cycles = static_cast<Cycle>(poll_interval) * 64 * CYCLES_PER_TQ;
  env.run_until(
      [&] {
        for (int llid = 0; llid < NUM_LLIDS; llid++)
          if (env.model.outstanding(llid) > 0 || env.now() - last_gate[llid] < poll_cycles) return false;
        return true;
      },
      1000000, "every LLID to be idle for a poll interval");
  if (env.stopped()) return;
  for (int llid = 0; llid < NUM_LLIDS; llid++) {
    LlidEntry& entry = env.config.llid[llid];
    entry.poll_interval = poll_interval;
    if (busy[llid]) entry.sla_index = 2;
    LlidEntry written = entry;
    written.service_interval = service_interval;
    uint32_t words[MO_TABLE_DATA_WORDS];
    pack_llid(written, words);
    env.table_write(MO_TABLE_LLID, static_cast<uint32_t>(llid), words, 2);
  }
  Cycle swapped = env.now();
  recording = true;
  if (!env.swap_tables()) return;

  // The model checks the new service interval once every LLID has had its poll
  env.run_until(
      [&] {
        for (int llid = 0; llid < NUM_LLIDS; llid++)
          if (last_gate[llid] < swapped) return false;
        return true;
      },
      200000, "a GATE to every LLID after the swap");
  if (env.stopped()) return;
  for (int llid = 0; llid < NUM_LLIDS; llid++) env.config.llid[llid].service_interval = service_interval;
  env.run(swapped + 4 * poll_cycles + 20000 - env.now());
  recording = false;
  if (env.stopped()) return;

  // One poll is in the path at a time, so consecutive poll GATEs of a run are at most the internal path apart, plus
  // one control frame time for each REPORT-driven GATE that went between them
  const Cycle path_cycles = 100;
  const Cycle frame_cycles = 21;
  struct Run {
    Cycle first, last;
    int gates;
  };
  std::vector<Run> runs;
  for (size_t index = 0; index < poll_gates.size(); index++) {
    bool joined = index > 0 &&
                  poll_gates[index] - poll_gates[index - 1] <= path_cycles + frame_cycles * frames_between[index];
    if (joined) {
      runs.back().last = poll_gates[index];
      runs.back().gates++;
    } else {
      runs.push_back({poll_gates[index], poll_gates[index], 1});
    }
  }
  int longest = 0, long_runs = 0, met = 0;
  Cycle worst = 0;
  for (const Run& run : runs) {
    longest = std::max(longest, run.gates);
    if (run.gates < 32) continue;
    long_runs++;
    for (const auto& report : busy_reports) {
      if (report.first < run.first || report.first > run.last) continue;
      met++;
      for (const auto& gate : data_gates)
        if (gate.second == report.second && gate.first > report.first) {
          worst = std::max(worst, gate.first - report.first);
          break;
        }
    }
  }
  std::string lengths;
  for (const Run& run : runs)
    if (run.gates >= 32) lengths += format(" %d", run.gates);
  status().figure(format("poll GATEs %zu in %zu runs, %d runs of 32 or more (lengths%s)", poll_gates.size(),
                         runs.size(), long_runs, lengths.c_str()));
  status().figure(format("busy REPORTs %zu, %d of them arrived during a run of 32 or more poll GATEs, their GATEs "
                         "followed within %lld cycles",
                         busy_reports.size(), met, (long long)worst));
  require(longest >= 32, format("the longest run of poll GATEs is only %d", longest));
  require(met >= 10, format("only %d busy REPORTs arrived during a run of 32 or more poll GATEs", met));
  env.finish();
  latency_figures(env);
  traffic_figures(env);
  token_figures(env);
}

void saturated_upstream(Env& env) {
  default_tables(env.config, 64);
  for (int index = 0; index < 64; index++) env.config.llid[index].poll_interval = 16;
  // Real rates, which refill more than a full window in one round of every LLID's grant, so tokens never hold the
  // upstream idle
  set_rates(env.config.sla[0], 250, 16000, 250, 16000);
  set_rates(env.config.sla[1], 250, 16000, 500, 16000);
  int64_t round_tq = 0;
  for (int index = 0; index < 64; index++)
    round_tq += env.config.burst_tq(env.config.sla[index % 2].max_window) + env.config.guard_tq;
  for (int index = 0; index < 2; index++) {
    const SlaEntry& entry = env.config.sla[index];
    int64_t refill = static_cast<int64_t>(entry.cir_rate) * round_tq / 65536;
    require(refill >= entry.max_window && entry.cir_depth >= entry.max_window,
            format("service level %d refills %lld bytes in a round of %lld TQ, below its window of %u", index,
                   (long long)refill, (long long)round_tq, entry.max_window));
  }
  rate_figure(env.config, 2);
  status().figure(format("one round of 64 full windows takes %lld TQ at the receiver", (long long)round_tq));
  env.config.disc_random_base_tq = 0x4000;
  add_onus(env, 64, 0.0);
  env.model.set_latency_limit(300, false);
  if (!start(env, 3000000)) return;
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].start_load(1.0, env.now());

  // Warm-up: polls and the last discovery window placed before the load pass
  // first, so the window opens once every LLID has sent two bursts under load
  std::vector<int> loaded_bursts(64, 0);
  int warm = 0;
  env.burst_hook = [&](const UpstreamBurst& burst, Cycle) {
    if (burst.discovery || burst.llid >= loaded_bursts.size()) return;
    if (++loaded_bursts[burst.llid] == 2) warm++;
  };
  Cycle warm_start = env.now();
  while (warm < 64 && env.now() - warm_start < 2000 * MICROSECOND && !env.stopped()) env.run(10 * MICROSECOND);
  env.burst_hook = nullptr;
  if (env.stopped()) return;
  require(warm == 64, format("only %d of 64 LLIDs sent two bursts within 2 ms of the load", warm));
  status().figure(format("warm-up under load %.3f ms", (env.now() - warm_start) / 312500.0));

  struct Burst {
    Cycle start, end;
  };
  std::vector<Burst> bursts;
  Cycle begin = env.now();
  Cycle span = 2000 * MICROSECOND + 1000;  // 2 ms
  env.burst_hook = [&](const UpstreamBurst& burst, Cycle now) {
    if (now >= begin && burst.laser_end <= begin + span) bursts.push_back({burst.start, burst.laser_end});
  };
  env.run(span);
  env.burst_hook = nullptr;
  if (env.stopped()) return;
  require(bursts.size() > 100, format("only %zu bursts in 2 ms", bursts.size()));
  if (bursts.size() < 2) return;

  // Gap to the burst before, against the guard
  int64_t guard = CYCLES_PER_TQ * env.config.guard_tq;
  int64_t low = INT64_MAX, high = INT64_MIN, granted = 0;
  for (size_t index = 0; index < bursts.size(); index++) {
    granted += bursts[index].end - bursts[index].start;
    if (index == 0) continue;
    int64_t gap = bursts[index].start - bursts[index - 1].end;
    low = std::min(low, gap - guard);
    high = std::max(high, gap - guard);
    if (gap - guard > CYCLES_PER_TQ)
      fprintf(stderr, "gap of %lld cycles before the burst at cycle %lld\n", (long long)gap,
              (long long)bursts[index].start);
  }
  // Ideal: from the first burst's start to the last one's end plus its guard, less one guard per burst
  int64_t available = bursts.back().end + guard - bursts.front().start;
  int64_t ideal = available - static_cast<int64_t>(bursts.size()) * guard;
  double fraction = static_cast<double>(granted) / ideal;
  status().figure(format("%zu bursts from 64 LLIDs over %.3f ms at the receiver, gap minus guard from %lld to %lld "
                         "cycles (guard %lld)",
                         bursts.size(), available / 312500.0, (long long)low, (long long)high, (long long)guard));
  status().figure(format("granted %lld cycles, ideal %lld cycles (%lld available less %zu guards), granted fraction "
                         "%.4f",
                         (long long)granted, (long long)ideal, (long long)available, bursts.size(), fraction));
  require(low >= -CYCLES_PER_TQ && high <= CYCLES_PER_TQ,
          format("a gap between bursts is %lld to %lld cycles off the guard", (long long)low, (long long)high));
  require(fraction >= 0.97, format("granted fraction %.4f is below 0.97", fraction));
  env.finish();
  latency_figures(env);
  traffic_figures(env);
  token_figures(env);
}

void registration_20km(Env& env) {
  default_tables(env.config, 16);
  // A narrow random range for twelve ONUs, so the first windows collide and the backoff climbs
  env.config.disc_random_base_tq = 64;
  env.config.disc_max_exponent = 6;
  // Four groups of four at one distance each, so their requests collide
  double distances[] = {0.0, 20.0, env.rng.uniform() * 20.0, env.rng.uniform() * 20.0};
  for (int index = 0; index < 16; index++) {
    OnuSettings settings;
    settings.distance_km = distances[index % 4];
    settings.load_bytes_per_cycle = 0.1;
    settings.pending_depth = static_cast<int>(env.rng.range(2, 6));
    env.onus.add(settings);
  }
  std::vector<int> exponents;
  env.downstream_hook = [&](const DownstreamFrame&, const DownstreamMpcp& message) {
    if (!message.discovery()) return;
    int exponent = 0;
    while ((env.config.disc_random_base_tq << exponent) < message.random_range && exponent < 15) exponent++;
    exponents.push_back(exponent);
  };
  env.reset(16);
  if (!env.bring_up(true)) return;
  if (!env.register_onus(3000000)) return;
  Cycle registered = env.now();

  // Windows without collisions bring the backoff down again
  env.run_until([&] { return !exponents.empty() && exponents.back() == 0; }, 3000000, "the backoff to fall to 0");
  env.enable(false);
  if (env.stopped()) return;
  uint32_t backoff = MO_FIELD_GET(MO_REG_STATUS_BACKOFF, env.read(MO_REG_REG_STATUS));
  env.run(200 * MICROSECOND);

  int rises = 0, falls = 0, top = 0;
  std::string sequence;
  for (size_t index = 0; index < exponents.size(); index++) {
    sequence += format("%s%d", index ? " " : "", exponents[index]);
    top = std::max(top, exponents[index]);
    if (index && exponents[index] > exponents[index - 1]) rises++;
    if (index && exponents[index] < exponents[index - 1]) falls++;
  }
  Cycle nearest = INT64_MAX, farthest = 0;
  for (size_t index = 0; index < env.onus.size(); index++) {
    nearest = std::min(nearest, env.onus[index].rtt_cycles());
    farthest = std::max(farthest, env.onus[index].rtt_cycles());
  }
  uint64_t collisions = env.model.counts().global[MO_COUNT_COLLISIONS];
  status().figure(format("16 ONUs with RTTs from %lld to %lld cycles registered by cycle %lld", (long long)nearest,
                         (long long)farthest, (long long)registered));
  status().figure(format("discovery windows %zu, collisions %llu, backoff exponents by window: %s", exponents.size(),
                         (unsigned long long)collisions, sequence.c_str()));
  status().figure(format("largest exponent %d, %d rises, %d falls, REG_STATUS.BACKOFF %u at the end", top, rises, falls,
                         backoff));
  require(collisions >= 2 && rises >= 1 && falls >= 1, "the backoff did not both rise and fall through collisions");
  require(backoff == 0, format("REG_STATUS.BACKOFF reads %u after a window with exponent 0", backoff));
  env.finish();
  traffic_figures(env);
}

void drift_alarm(Env& env) {
  default_tables(env.config, 4);
  add_onus(env, 3, 0.3);
  if (!start(env)) return;
  env.run(100 * MICROSECOND);
  env.clear_cause(MO_IRQ_DRIFT);

  // 40 ns is 12.5 cycles; the ONU model moves in whole cycles, so 13 on one ONU and 9, below the threshold, on another
  Onu& victim = env.onus[0];
  int llid = victim.llid();
  std::vector<Deregistration> deregistrations;
  env.model.on_deregistration = [&](const Deregistration& event) { deregistrations.push_back(event); };
  Cycle drifted = env.now();
  victim.add_upstream_delay(13);
  env.onus[1].add_upstream_delay(9);
  victim.set_discovery(false);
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
  require(env.model.counts().global[MO_COUNT_DRIFT_ALARMS] == 1, "the model did not see exactly one drift alarm");
  status().figure(format("LLID %d drifted 13 cycles (41.6 ns) at cycle %lld, deregistered in the model at %lld, "
                         "IRQ_CAUSE.DRIFT read set at %lld",
                         llid, (long long)drifted, (long long)deregistrations[0].cycle, (long long)alarm));

  // The drifted ONU registers again with its new reference
  victim.set_discovery(true);
  env.enable(true);
  env.run_until([&] { return victim.state() == Onu::State::ACTIVE && env.model.active_llids() == 3; },
                1500000, "the drifted ONU to register again");
  env.enable(false);
  if (env.stopped()) return;
  env.run(50 * MICROSECOND);

  // A long run without drift raises no alarm
  env.clear_cause(MO_IRQ_DRIFT);
  uint32_t before = env.read(MO_REG_COUNT(MO_COUNT_DRIFT_ALARMS));
  Cycle quiet_from = env.now();
  env.run(10000 * MICROSECOND);
  if (env.stopped()) return;
  uint32_t after = env.read(MO_REG_COUNT(MO_COUNT_DRIFT_ALARMS));
  uint32_t cause = env.read(MO_REG_IRQ_CAUSE);
  status().figure(format("no drift for %.2f ms: drift alarms %u to %u, IRQ_CAUSE 0x%03x at the end",
                         (env.now() - quiet_from) / 312500.0, before, after, cause));
  require(after == before && !(cause >> MO_IRQ_DRIFT & 1), "a drift alarm was raised without drift");
  status().figure(format("MPCPDUs dropped as unregistered %llu, as stale %llu",
                         (unsigned long long)env.model.counts().global[MO_COUNT_UNREGISTERED],
                         (unsigned long long)env.model.counts().global[MO_COUNT_STALE_MPCPDUS]));
  require(deregistrations.size() == 1, format("%zu deregistrations, expected the one drift", deregistrations.size()));
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}

void rogue_burst(Env& env) {
  default_tables(env.config, 2);
  add_onus(env, 1, 0.05, 5.0);
  if (!start(env)) return;
  env.run(50 * MICROSECOND);

  // irq_o on the rogue cause alone
  env.config.irq_mask = 1u << MO_IRQ_ROGUE_BURST;
  env.write(MO_REG_IRQ_MASK, env.config.irq_mask);
  env.clear_cause(MO_IRQ_ROGUE_BURST);
  env.run(8);
  require(!env.irq.level(), "irq_o high with the rogue cause clear");

  const Cycle length = 60 * CYCLES_PER_TQ;
  for (int attempt = 0; attempt < 2 && !env.stopped(); attempt++) {
    // A start at least 1,000 cycles out, clear of every window the OLT has handed out so far
    Cycle start = env.now() + 1000;
    while (!env.model.outside_windows(env.olt_time(start) - PCS_RX_LATENCY_CYCLES, length)) start += 200;
    UpstreamBurst burst;
    burst.onu = -1;
    burst.llid = 0x0123;
    burst.start = start;
    burst.laser_end = start + length;
    burst.end = start + length - 10;
    env.us_source.add_burst(burst, env.now());
    Cycle seen = -1;
    env.burst_hook = [&](const UpstreamBurst& item, Cycle now) {
      if (item.onu < 0) seen = now;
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
      status().figure(format("rogue burst start at cycle %lld, irq_o high from cycle %lld (%lld cycles, "
                             "1 to the rogue event and 3 to irq_o)",
                             (long long)seen, (long long)rise, (long long)(rise - seen)));
      require(rise - seen == 4, format("irq_o rose %lld cycles after the rogue burst start, expected 4",
                                       (long long)(rise - seen)));
      require(env.read(MO_REG_IRQ_CAUSE) >> MO_IRQ_ROGUE_BURST & 1, "IRQ_CAUSE.ROGUE_BURST not set");
    }
    env.run(200);
    uint32_t count = env.read(MO_REG_COUNT(MO_COUNT_ROGUE_BURSTS));
    status().figure(format("COUNT_ROGUE_BURSTS %u after rogue burst %d", count, attempt + 1));
    require(count == static_cast<uint32_t>(attempt + 1), format("COUNT_ROGUE_BURSTS is %u after %d rogue bursts", count,
                                                                attempt + 1));
  }
  env.burst_hook = nullptr;
  env.run(100 * MICROSECOND);
  env.finish();
  traffic_figures(env);
}

const char* cause_name(DeregCause cause) {
  static const char* names[] = {"ONU request", "software", "watchdog", "drift", "ACK timeout", "nack"};
  return names[static_cast<int>(cause)];
}

void deregistration_outstanding(Env& env) {
  default_tables(env.config, 8);
  for (int index = 0; index < 8; index++) {
    env.config.llid[index].poll_interval = 2;
    env.config.llid[index].service_interval = 300;
  }
  // Above 64 service intervals, and short enough to expire within the test
  env.config.watchdog_timeout_tq = 30000;
  const double distances[] = {1.5, 1.0, 2.0, 1.2, 10.0, 0.5};
  const double loads[] = {0.3, 0.3, 0.0, 0.3, 0.0, 0.0};
  for (int index = 0; index < 6; index++) {
    OnuSettings settings;
    settings.distance_km = distances[index];
    settings.load_bytes_per_cycle = loads[index];
    settings.pending_depth = 4;
    env.onus.add(settings);
  }
  std::vector<Deregistration> events;
  env.model.on_deregistration = [&](const Deregistration& event) {
    fprintf(stderr, "deregistration of LLID %d by %s at cycle %lld\n", event.llid, cause_name(event.cause),
            (long long)event.cycle);
    events.push_back(event);
  };
  auto wait_cause = [&](DeregCause cause, Cycle timeout) {
    env.run_until([&] {
      for (const auto& event : events)
        if (event.cause == cause) return true;
      return false;
    }, timeout, format("deregistration by %s", cause_name(cause)));
    env.run(30 * MICROSECOND);
  };

  env.reset(16);
  if (!env.bring_up(true)) return;
  for (int index = 0; index < 6; index++) env.onus[index].set_discovery(index < 4);
  env.run_until(
      [&] {
        for (int index = 0; index < 4; index++)
          if (env.onus[index].state() != Onu::State::ACTIVE) return false;
        return env.model.active_llids() == 4;
      },
      1500000, "four ONUs to register");
  for (int index = 0; index < 6; index++) env.onus[index].set_discovery(false);
  env.enable(false);
  env.run(50 * MICROSECOND);
  if (env.stopped()) return;

  // Software, timed so the ONU still sends in its grant before it hears of the deregistration
  Onu& first = env.onus[0];
  int64_t offset = env.olt_time(0);
  env.run_until(
      [&] {
        int64_t arrival = env.model.next_arrival(first.llid());
        if (arrival < 0) return false;
        Cycle transmit = arrival - offset - first.up_cycles() - PCS_RX_LATENCY_CYCLES;
        return transmit - env.now() > 150 && transmit - env.now() < 300;
      },
      400 * MICROSECOND, "a grant about to be used");
  if (env.stopped()) return;
  env.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(first.llid()));
  env.model.deregister_software(first.llid(), env.now());
  env.run(30 * MICROSECOND);

  env.onus[1].request_deregistration();
  wait_cause(DeregCause::ONU_REQUEST, 400 * MICROSECOND);

  env.onus[2].set_silent(true);
  wait_cause(DeregCause::WATCHDOG, 800 * MICROSECOND);

  env.onus[3].add_upstream_delay(13);
  wait_cause(DeregCause::DRIFT, 400 * MICROSECOND);

  // The far ONU's REGISTER_ACK arrives after its timeout, in a grant that is still out. Its grant is placed
  // behind the discovery window, at least 5,000 TQ after the REGISTER, while the ONU sends from about 800 TQ on.
  env.config.ack_timeout_tq = 3000;
  env.write(MO_REG_ACK_TIMEOUT, env.config.ack_timeout_tq);
  env.enable(true);
  env.onus[4].set_discovery(true);
  // An ONU can take its REGISTER and the REGISTER_ACK grant in one cycle, so accepted means either state
  auto accepted = [&](int index) {
    return env.onus[index].state() == Onu::State::REGISTERED || env.onus[index].state() == Onu::State::ACTIVE;
  };
  env.run_until([&] { return accepted(4); }, 1500000, "the far ONU's REGISTER");
  env.onus[4].set_discovery(false);
  wait_cause(DeregCause::ACK_TIMEOUT, 400 * MICROSECOND);
  env.config.ack_timeout_tq = 100000;
  env.write(MO_REG_ACK_TIMEOUT, env.config.ack_timeout_tq);

  env.onus[5].set_ack_flag(ACK_FLAG_NACK);
  env.onus[5].set_discovery(true);
  env.run_until([&] { return accepted(5); }, 1500000, "the nacking ONU's REGISTER");
  env.onus[5].set_discovery(false);
  wait_cause(DeregCause::ACK_NACK, 400 * MICROSECOND);
  env.enable(false);
  env.run(200 * MICROSECOND);
  if (env.stopped()) return;

  std::string summary;
  for (const auto& event : events)
    summary += format(" %s (LLID %d, %d out)", cause_name(event.cause), event.llid, event.outstanding);
  const ModelCounts& counts = env.model.counts();
  status().figure("deregistrations with grants out:" + summary);
  status().figure(format("stale bursts %llu, GATEs that left just after their deregistration %d, rogue %llu, missing "
                         "%llu, early or late %d",
                         (unsigned long long)counts.global[MO_COUNT_STALE_BURSTS], env.model.stale_gates(),
                         (unsigned long long)counts.global[MO_COUNT_ROGUE_BURSTS],
                         (unsigned long long)counts.global[MO_COUNT_MISSING_BURSTS], env.model.early_late()));
  require(events.size() == 6, format("%zu deregistrations, expected one for each of the six causes", events.size()));
  for (const auto& event : events)
    if (event.cause == DeregCause::SOFTWARE || event.cause == DeregCause::ACK_TIMEOUT ||
        event.cause == DeregCause::ONU_REQUEST)
      require(event.outstanding > 0, format("no grant was out at the %s deregistration", cause_name(event.cause)));
  require(counts.global[MO_COUNT_STALE_BURSTS] >= 2, "fewer than two stale bursts");

  // Restore a watchdog that the quiet tables at the end can live with
  env.config.watchdog_timeout_tq = 5000000;
  env.write(MO_REG_WATCHDOG_TIMEOUT, env.config.watchdog_timeout_tq);
  env.finish();
  traffic_figures(env);
}

void timestamp_wrap_grant(Env& env) {
  default_tables(env.config, 4);
  for (int index = 0; index < 4; index++) env.config.llid[index].poll_interval = 16;
  // Long bursts from a few near ONUs keep the upstream full, so the guard gaps cover little of it and the clock
  // wrap lands inside a granted burst
  env.config.sla[0].max_window = 40000;
  env.config.sla[1].max_window = 40000;
  // One distance for every ONU, so each ONU clock wraps at the same place in the upstream, inside one burst
  for (int index = 0; index < 4; index++) {
    OnuSettings settings;
    settings.distance_km = 1.5;
    settings.load_bytes_per_cycle = 1.5;
    env.onus.add(settings);
  }
  // The wrap comes about 2.5 ms after the load, after registration and inside backlogged traffic
  env.config.time_load = 0u - 160000u;
  int64_t wrap = (int64_t(1) << 32) * CYCLES_PER_TQ;
  struct Span {
    int64_t arrival, end;
    int llid;
  };
  std::vector<Span> spanning;
  env.model.on_slot = [&](int64_t arrival, int64_t length, int llid) {
    if (arrival < wrap && arrival + length > wrap) spanning.push_back({arrival, arrival + length, llid});
  };

  // Grants whose ONU start and end lie on both sides of the wrap of the ONU clock, and GATEs sent before the
  // wrap for a start after it
  int onu_spans = 0, gates_across = 0;
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS) return;
    if (static_cast<uint64_t>(message.start) + message.length_tq > (uint64_t(1) << 32)) {
      onu_spans++;
      status().figure(format("LLID %d granted %d TQ from ONU time 0x%08x, across the wrap of its clock", frame.llid,
                             message.length_tq, message.start));
    }
    if (message.start < message.timestamp && static_cast<int32_t>(message.start - message.timestamp) > 0)
      gates_across++;
  };
  if (!start(env)) return;
  Cycle wrap_cycle = wrap - env.olt_time(0);
  status().figure(format("registered by cycle %lld, the MPCP clock wraps at cycle %lld", (long long)env.now(),
                         (long long)wrap_cycle));
  require(env.now() + 100 * MICROSECOND < wrap_cycle, "registration ran past the clock wrap");

  int64_t bursts_across = 0;
  env.burst_hook = [&](const UpstreamBurst& burst, Cycle now) {
    int64_t arrival = env.olt_time(now) - PCS_RX_LATENCY_CYCLES;
    if (arrival < wrap && arrival + (burst.laser_end - burst.start) > wrap) bursts_across++;
  };
  env.run_until([&] { return env.now() > wrap_cycle + 300 * MICROSECOND; }, 4000000, "the clock wrap");
  if (env.stopped()) return;
  for (const auto& span : spanning)
    status().figure(format("LLID %d granted a burst from %lld to %lld cycles around the wrap at the receiver",
                           span.llid, (long long)(span.arrival - wrap), (long long)(span.end - wrap)));
  status().figure(format("bursts across the wrap: %zu expected and %lld received at the OLT, %d in ONU time; %d "
                         "GATEs sent before the wrap for a start after it",
                         spanning.size(), (long long)bursts_across, onu_spans, gates_across));
  require(!spanning.empty() && bursts_across > 0, "no granted burst spans the wrap of the MPCP clock at the OLT");
  require(onu_spans > 0, "no grant spans the wrap of its ONU clock");
  require(gates_across > 0, "no GATE was sent before the wrap for a start after it");
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}

// Service-cycle boundaries, in OLT cycles, counted from the clock load: boundary k is floor(5 k period / 256) later
int64_t boundary_after(const Env& env, int64_t olt_cycle) {
  int64_t origin = static_cast<int64_t>(env.config.time_load) * CYCLES_PER_TQ;
  int64_t step = CYCLES_PER_TQ * static_cast<int64_t>(env.config.cycle_period);
  int64_t k = std::max<int64_t>(0, (olt_cycle - origin) * 256 / step);
  while (origin + k * step / 256 <= olt_cycle) k++;
  return origin + k * step / 256;
}

void run_to_olt(Env& env, int64_t olt_cycle) {
  Cycle target = olt_cycle - env.olt_time(0);
  if (target > env.now()) env.run(target - env.now());
}

void live_reconfiguration(Env& env) {
  const int llids = 32;
  default_tables(env.config, llids);
  env.config.sla[0].max_window = 3000;
  env.config.sla[1].max_window = 2400;
  env.config.disc_random_base_tq = 0x4000;
  add_onus(env, llids, 0.25);
  env.model.set_latency_limit(300, false);
  if (!start(env, 3000000)) return;
  env.run(300 * MICROSECOND);
  if (env.stopped()) return;

  // New windows on both classes and a new entry 2, new force-report flags, and a quarter of the LLIDs moved to
  // entry 2
  std::vector<SlaEntry> sla = env.config.sla;
  sla[0].max_window = 2000;
  sla[1].max_window = 1700;
  sla[2] = SlaEntry();
  sla[2].max_window = 2600;
  std::vector<LlidEntry> llid = env.config.llid;
  for (int index = 0; index < llids; index++) {
    llid[index].force_report = index % 2 ? 0x0F : 0x30;
    if (index % 4 == 1) llid[index].sla_index = 2;
  }
  std::string violation = env.config.table_violation(sla, llid, llids);
  require(violation.empty(), "the new tables would be refused: " + violation);

  // Shadow writes just after a boundary, so that the swap command falls in the middle of the next cycle
  int64_t previous = boundary_after(env, env.olt_time(env.now()));
  run_to_olt(env, previous + 100);
  int64_t boundary = boundary_after(env, previous + 15000);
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
  Cycle written = env.now();
  run_to_olt(env, previous + 15000);
  if (env.stopped()) return;

  require(boundary_after(env, env.olt_time(env.now()) + 4) == boundary, "the swap command missed its service cycle");
  env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  Cycle commanded = env.now();
  // A second command while the first is pending must merge with it, so no second swap follows at a later boundary
  env.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  require(MO_FIELD_GET(MO_STATUS_SWAP_PENDING, env.read(MO_REG_STATUS)),
          "STATUS.SWAP_PENDING is clear right after COMMAND.TABLE_SWAP");

  // A write of entry 2 while the swap is pending waits, then lands in the new shadow bank. The data register and
  // TABLE_CTRL writes made while it is busy are ignored.
  SlaEntry late = sla[2];
  late.max_window = 1900;
  uint32_t late_words[MO_TABLE_DATA_WORDS];
  pack_sla(late, late_words);
  for (int word = 0; word < 4; word++) env.write(MO_REG_TABLE_DATA(word), late_words[word]);
  env.write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_WRITE, 1) |
                                   MO_FIELD_SET(MO_TABLE_CTRL_SELECT, MO_TABLE_SLA) |
                                   MO_FIELD_SET(MO_TABLE_CTRL_INDEX, 2));
  Cycle access_start = env.now();
  env.write(MO_REG_TABLE_DATA(0), 0x0000FFFF);
  env.write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_SELECT, MO_TABLE_LLID) |
                                   MO_FIELD_SET(MO_TABLE_CTRL_INDEX, 5));
  Cycle access_done = -1, pending_seen = -1;
  bool pending_after = false;
  // The calendar hand-over ends within three service cycles of the boundary
  Cycle period_cycles = CYCLES_PER_TQ * (static_cast<Cycle>(env.config.cycle_period) >> 8);
  Cycle limit = boundary_cycle + 3 * period_cycles + 20000;
  while (!env.stopped() && env.now() < limit) {
    uint32_t state = env.read(MO_REG_STATUS);
    bool pending = MO_FIELD_GET(MO_STATUS_SWAP_PENDING, state);
    if (pending) pending_seen = env.now();
    if (access_done >= 0) {
      pending_after = pending_after || pending;
      if (env.now() > access_done + 2000) break;
      env.run(100);
      continue;
    }
    if (!MO_FIELD_GET(MO_TABLE_CTRL_GO, env.read(MO_REG_TABLE_CTRL))) access_done = env.now();
    if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state)) fail("the table swap was refused with a configuration error");
    env.run(20);
  }
  if (env.stopped()) return;
  require(access_done >= 0, "the table write made during the swap never finished");
  require(access_done > boundary_cycle,
          format("the table write made during the pending swap finished at cycle %lld, before the boundary at %lld",
                 (long long)access_done, (long long)boundary_cycle));
  require(!pending_after, "STATUS.SWAP_PENDING set again after the waiting table write finished");
  status().figure(format("shadow tables written by cycle %lld, TABLE_SWAP at cycle %lld, boundary at cycle %lld "
                         "(MPCP time 0x%08x)",
                         (long long)written, (long long)commanded, (long long)boundary_cycle,
                         static_cast<uint32_t>(boundary / CYCLES_PER_TQ)));
  status().figure(format("table write issued at cycle %lld during the swap finished by cycle %lld, SWAP_PENDING "
                         "last read set at %lld",
                         (long long)access_start, (long long)access_done, (long long)pending_seen));

  // What the waiting accesses left behind
  uint32_t read_back[MO_TABLE_DATA_WORDS] = {};
  env.table_read(MO_TABLE_SLA, 2, read_back, 4);
  bool same = true;
  for (int word = 0; word < 4; word++) same = same && read_back[word] == late_words[word];
  require(same, format("shadow service level 2 reads %08x %08x %08x %08x, written %08x %08x %08x %08x", read_back[0],
                       read_back[1], read_back[2], read_back[3], late_words[0], late_words[1], late_words[2],
                       late_words[3]));
  pack_llid(llid[5], words);
  env.table_read(MO_TABLE_LLID, 5, read_back, 2);
  require(read_back[0] == words[0] && read_back[1] == words[1],
          format("shadow LLID 5 reads %08x %08x after the refresh, the new active entry is %08x %08x", read_back[0],
                 read_back[1], words[0], words[1]));

  // Two more boundaries: the active entry 2 keeps its swapped-in window, so the second command did merge
  run_to_olt(env, boundary_after(env, boundary_after(env, boundary)) + 20000);
  if (env.stopped()) return;
  pack_sla(sla[2], words);
  env.table_write(MO_TABLE_SLA, 2, words, 4);
  env.config.sla = sla;
  env.config.llid = llid;

  const auto& swaps = env.model.swap_counts();
  status().figure(format("grants sized before the boundary %d, after it %d, in the last %d cycles before it %d "
                         "(%d on the old tables, %d on the new), mismatches 0",
                         swaps.before, swaps.after, 200, swaps.either_old + swaps.either_new, swaps.either_old,
                         swaps.either_new));
  require(swaps.before >= 10 && swaps.after >= 10,
          format("only %d grants before and %d after the boundary", swaps.before, swaps.after));
  env.finish();
  const auto& reports = env.model.report_counts();
  status().figure(format("REPORTs accepted %d: %d granted at once, %d idle, %d pending, of which %d replaced by a "
                         "newer one and %d served; %d left pending",
                         reports.accepted, reports.granted, reports.idle, reports.pended, reports.replaced,
                         reports.served, env.model.pending_requests()));
  require(reports.granted + reports.idle + reports.pended + reports.discarded == reports.accepted &&
              reports.replaced + reports.served + reports.dropped + env.model.pending_requests() == reports.pended,
          "the REPORT accounting does not add up");
  latency_figures(env);
  traffic_figures(env);
}

void restart_poll(Env& env) {
  const int llids = 16;
  default_tables(env.config, llids);
  // Polls only at activation and restart, so that any other poll would show
  for (int index = 0; index < llids; index++) {
    env.config.llid[index].poll_interval = 20000;
    env.config.llid[index].service_interval = 30000;
  }
  // More than one GATE time on the wire per sweep visit, so the polls of a pass are not held up downstream
  env.config.sweep_step_cycles = 32;
  add_onus(env, llids, 0.0);
  if (!start(env)) return;
  uint32_t info = env.read(MO_REG_INFO);
  require(MO_FIELD_GET(MO_INFO_NUM_LLIDS, info) == NUM_LLIDS,
          format("INFO.NUM_LLIDS is %u, the testbench is built for %d", MO_FIELD_GET(MO_INFO_NUM_LLIDS, info),
                 NUM_LLIDS));
  for (int index = 0; index < llids / 2; index++) env.onus[index].start_load(0.2, env.now());
  env.run(300 * MICROSECOND);
  if (env.stopped()) return;

  // Stop where no REPORT is close to the DBA, so that each one is plainly before the stop or after it
  Cycle last_report = 0;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (frame.type.opcode == OPCODE_REPORT) last_report = frame.end_cycle;
  };
  auto next_burst = [&] {
    Cycle next = INT64_MAX;
    for (size_t index = 0; index < env.onus.size(); index++) {
      int64_t arrival = env.model.next_arrival(env.onus[index].llid());
      if (arrival >= 0) next = std::min<Cycle>(next, arrival - env.olt_time(0) + PCS_RX_LATENCY_CYCLES);
    }
    return next;
  };
  env.run_until([&] { return env.now() - last_report > 150 && next_burst() - env.now() > 150; }, 400 * MICROSECOND,
                "a quiet moment on the upstream");
  if (env.stopped()) return;
  int outstanding = 0;
  for (size_t index = 0; index < env.onus.size(); index++)
    if (env.model.in_service(env.onus[index].llid())) outstanding++;
  env.write(MO_REG_CTRL, 0);
  env.model.set_stopped(true);
  Cycle stopped = env.now();
  int reports_before = env.model.report_counts().discarded;

  // Nothing new leaves once what the timeline held has gone
  int late_gates = 0;
  Cycle restarted = INT64_MAX;
  std::vector<Cycle> first_gate(NUM_LLIDS, -1);
  std::vector<bool> first_poll(NUM_LLIDS, false);
  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid >= NUM_LLIDS) return;
    if (frame.sof_cycle < restarted) {
      if (frame.sof_cycle > stopped + 3000) late_gates++;
      return;
    }
    if (first_gate[frame.llid] < 0) {
      first_gate[frame.llid] = frame.sof_cycle;
      first_poll[frame.llid] = message.bitmap == 0;
    }
  };
  env.run(150 * MICROSECOND);
  env.run_until(
      [&] {
        for (size_t index = 0; index < env.onus.size(); index++)
          if (env.model.in_service(env.onus[index].llid())) return false;
        return true;
      },
      1000 * MICROSECOND, "every grant out before the stop to complete");
  if (env.stopped()) return;
  require(!MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, env.read(MO_REG_STATUS)), "STATUS.SCHED_RUNNING set while stopped");
  int discarded = env.model.report_counts().discarded - reports_before;

  // Restart, and every LLID with nothing in service or pending must be polled within one pass
  std::vector<int> expected, held;
  for (size_t index = 0; index < env.onus.size(); index++) {
    int id = env.onus[index].llid();
    (env.model.has_pending(id) ? held : expected).push_back(id);
  }
  restarted = env.now();
  env.write(MO_REG_CTRL, MO_FIELD_SET(MO_CTRL_SCHED_ENABLE, 1));
  env.model.set_stopped(false);
  Cycle pass = static_cast<Cycle>(NUM_LLIDS) * env.config.sweep_step_cycles;
  // The enable checks take up to 1,024 cycles, and a poll GATE follows its visit within the 300-cycle path
  Cycle bound = restarted + 1024 + pass + 300;
  env.run_until(
      [&] {
        for (int id : expected)
          if (first_gate[id] < 0) return false;
        return true;
      },
      bound - env.now() + 20000, "a GATE to every LLID after the restart");
  Cycle worst = 0;
  std::string slow;
  for (int id : expected) {
    if (first_gate[id] < 0) continue;
    worst = std::max(worst, first_gate[id] - restarted);
    if (first_gate[id] > bound || !first_poll[id])
      slow += format(" LLID %d %s after %lld cycles", id, first_poll[id] ? "poll" : "data GATE",
                     (long long)(first_gate[id] - restarted));
  }
  status().figure(format("stopped at cycle %lld with %d grants out, %d REPORTs discarded while stopped, %d GATEs "
                         "sent more than 3,000 cycles into the stop",
                         (long long)stopped, outstanding, discarded, late_gates));
  status().figure(format("restart at cycle %lld: %zu LLIDs idle and %zu holding a request, first GATE at most %lld "
                         "cycles later, bound %lld (1,024 + %d x %d + 300)",
                         (long long)restarted, expected.size(), held.size(), (long long)worst,
                         (long long)(bound - restarted), NUM_LLIDS, env.config.sweep_step_cycles));
  if (env.stopped()) return;
  require(discarded > 0, "no REPORT reached the OLT while the scheduler was stopped");
  require(late_gates == 0, format("%d GATEs sent while the scheduler was stopped", late_gates));
  require(slow.empty(), "LLIDs not polled within one sweep pass of the restart:" + slow);

  // Loaded LLIDs whose REPORTs were discarded get data grants again through their restart polls
  int grants = env.model.grants_from_reports() + env.model.grants_from_pending();
  env.run(300 * MICROSECOND);
  require(env.model.grants_from_reports() + env.model.grants_from_pending() > grants + llids / 2,
          "the loaded LLIDs were not granted after the restart");
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}

void mpcpdu_flood_ds_stall(Env& env) {
  default_tables(env.config, NUM_LLIDS);
  // Short windows keep a round of 256 bursts within the service interval
  env.config.sla[0].max_window = 2000;
  env.config.sla[1].max_window = 1800;
  for (int index = 0; index < NUM_LLIDS; index++) env.config.llid[index].service_interval = 4000;
  env.config.disc_random_base_tq = 0xC000;
  env.config.disc_max_exponent = 0;
  // GATEs wait behind jumbo frames that ready gaps stretch, so they get a lead of 12,000 cycles
  env.config.gate_lead_tq = 2400;
  add_onus(env, NUM_LLIDS, 0.0);
  if (!start(env, 4000000)) return;
  status().figure(format("%d ONUs registered by cycle %lld", NUM_LLIDS, (long long)env.now()));
  // The last discovery window can hold the upstream for 65,535 TQ, and the flood needs it free
  env.run_until([&] { return !env.model.windows_open(); }, 400000, "the last discovery window to close");
  if (env.stopped()) return;

  // Downstream held by back-to-back jumbo frames and long ready gaps, in frames and after each one
  env.ds_source.set_mode(MacDownstreamSource::Mode::JUMBO);
  env.ds_sink.set_gaps(0.15, 300);
  env.model.set_latency_limit(300, true);
  env.model.set_completion_latency(true);
  env.model.set_gate_timeout(30000);
  env.model.data_blocking = [&](Cycle from, Cycle to) {
    int runs = 0;
    Cycle held = env.downstream_held(from, to, &runs);
    // Each hold can also cost a wait for the next phase 0
    return held + CYCLES_PER_TQ * runs;
  };
  for (size_t index = 0; index < env.onus.size(); index++) {
    env.onus[index].set_report_flood(true);
    env.onus[index].start_load(2.0, env.now());
  }

  // Drops counted so far come from the colliding REGISTER_REQs of discovery
  static const uint32_t drops[] = {MO_COUNT_DROP_FCS,     MO_COUNT_DROP_LENGTH, MO_COUNT_DROP_TRUNCATED,
                                   MO_COUNT_DROP_OPCODE,  MO_COUNT_DROP_FIELDS, MO_COUNT_DROP_LLID,
                                   MO_COUNT_UNREGISTERED, MO_COUNT_STALE_MPCPDUS};
  std::vector<uint32_t> drops_before;
  for (uint32_t counter : drops) drops_before.push_back(env.read(MO_REG_COUNT(counter)));

  // Measured once the flood bursts follow each other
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

  // None of the drops the specification counts may come from a flood of good REPORTs
  std::string nonzero;
  for (size_t index = 0; index < drops_before.size(); index++) {
    uint32_t value = env.read(MO_REG_COUNT(drops[index])) - drops_before[index];
    if (value) nonzero += format(" counter %u rose by %u", drops[index], value);
  }
  require(nonzero.empty(), "MPCPDUs dropped during the flood:" + nonzero);
  require(!MO_FIELD_GET(MO_STATUS_STAT_OVERFLOW, env.read(MO_REG_STATUS)), "STATUS.STAT_OVERFLOW set by the flood");

  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_report_flood(false);
  env.ds_sink.set_gaps(0.0, 0);
  env.finish();
  const auto& counts = env.model.report_counts();
  status().figure(format("REPORTs accepted %d: %d granted at once, %d idle, %d pending, of which %d replaced by a "
                         "newer one and %d served; %d left pending",
                         counts.accepted, counts.granted, counts.idle, counts.pended, counts.replaced, counts.served,
                         env.model.pending_requests()));
  require(counts.granted + counts.idle + counts.pended + counts.discarded == counts.accepted &&
              counts.replaced + counts.served + counts.dropped + env.model.pending_requests() == counts.pended,
          "the REPORT accounting does not add up");
  latency_figures(env);
  const auto& samples = env.model.completion_latencies();
  if (!samples.empty())
    status().figure(format("burst-start-to-GATE latency: max %lld cycles over %zu grants from pending requests",
                           (long long)*std::max_element(samples.begin(), samples.end()), samples.size()));
  status().figure(format("largest latency beyond 300 cycles plus the downstream holds: %lld cycles",
                         (long long)env.model.worst_latency_excess()));
  traffic_figures(env);
}

// Three LLIDs of 256 go silent, a few thousand cycles apart, while every LLID floods the upstream with REPORTs back to
// back at the rate the line allows. Each must be deregistered within the watchdog timeout plus the walk's bound under
// that load, counted from its last MPCPDU.
void watchdog_under_load(Env& env) {
  default_tables(env.config, NUM_LLIDS);
  // Long bursts, so that the burst overheads take little of the line. A lap of 256 bursts of 10,000 bytes is about
  // 700,000 cycles, which the timeout of 1.5 million cycles leaves room for.
  env.config.sla[0].max_window = 10000;
  env.config.sla[1].max_window = 10000;
  env.config.watchdog_timeout_tq = 300000;
  env.config.disc_random_base_tq = 0xC000;
  env.config.disc_max_exponent = 0;
  env.model.set_service_check(false);
  add_onus(env, NUM_LLIDS, 0.0);
  // The walk bound is checked here, so the model only follows the deregistration it sees
  env.model.set_timer_walk(40000);
  if (!start(env, 4000000)) return;
  status().figure(format("%d ONUs registered by cycle %lld", NUM_LLIDS, (long long)env.now()));
  env.run_until([&] { return !env.model.windows_open(); }, 400000, "the last discovery window to close");
  if (env.stopped()) return;

  // Last accepted MPCPDU of every LLID, and the gaps between them
  std::vector<Cycle> last_mpcpdu(NUM_LLIDS, -1);
  std::vector<Cycle> longest_gap(NUM_LLIDS, 0);
  std::vector<Cycle> mpcpdus;
  bool measuring = false;
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (!frame.type.mpcpdu || frame.type.drop != Drop::NONE || frame.llid >= NUM_LLIDS) return;
    if (last_mpcpdu[frame.llid] >= 0)
      longest_gap[frame.llid] = std::max(longest_gap[frame.llid], frame.end_cycle - last_mpcpdu[frame.llid]);
    last_mpcpdu[frame.llid] = frame.end_cycle;
    if (measuring) mpcpdus.push_back(frame.end_cycle);
  };

  // A 64-byte MPCPDU with its preamble and gap is 84 bytes, 21 beats of the 32-bit stream, and the next one starts
  // on the following TQ edge, so MPCPDUs back to back are 5 TQ (25 cycles) apart
  const int spacing_tq = (beats_of(REPORT_WIRE_BYTES) + CYCLES_PER_TQ - 1) / CYCLES_PER_TQ;
  for (int index = 0; index < NUM_LLIDS; index++) {
    env.onus[index].set_flood_spacing(spacing_tq);
    env.onus[index].set_report_flood(true);
    env.onus[index].start_load(2.0, env.now());
  }
  // One lap of the flood bursts before the measurement
  env.run(1000000);
  if (env.stopped()) return;

  // irq_o on the deregistration cause alone
  env.config.irq_mask = 1u << MO_IRQ_DEREGISTERED;
  env.write(MO_REG_IRQ_MASK, env.config.irq_mask);
  env.clear_cause(MO_IRQ_DEREGISTERED);
  Cycle rise = -1;
  env.cycle_hook = [&](Cycle now) {
    if (rise < 0 && env.top->irq_o) rise = now;
  };

  measuring = true;
  Cycle measure_from = env.now();
  const int silent_onus[] = {100, 180, 250};
  std::vector<int> silent_llids;
  for (int onu : silent_onus) {
    env.onus[onu].set_silent(true);
    silent_llids.push_back(env.onus[onu].llid());
    env.run(3000);
  }

  // The deregistration event comes three cycles before irq_o. The last-seen time is kept in whole TQ, and the parser
  // passes the frame on five cycles after its last beat, so the bound allows one TQ and those five cycles.
  const Cycle timeout = CYCLES_PER_TQ * static_cast<Cycle>(env.config.watchdog_timeout_tq);
  // The specification's walk bound at 256 LLIDs with one MPCPDU every 16 cycles, the most the parser passes
  const Cycle walk_bound = 1174;
  // The model takes each deregistration from its REGISTER, which follows the event, so the two lists pair in order
  std::vector<int> deregistered;
  env.model.on_deregistration = [&](const Deregistration& event) {
    if (event.cause == DeregCause::WATCHDOG) deregistered.push_back(event.llid);
  };
  std::vector<Cycle> events;
  for (size_t count = 0; count < silent_llids.size(); count++) {
    rise = -1;
    env.run_until([&] { return rise >= 0; }, timeout + 20 * walk_bound, "a watchdog deregistration");
    if (env.stopped()) return;
    events.push_back(rise - 3);
    env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_DEREGISTERED);
    env.run(10);
  }
  Cycle measure_to = env.now();
  env.run_until([&] { return deregistered.size() >= events.size(); }, 20000, "the deregistering REGISTERs");
  // Each deregistration's cause was cleared above as its irq_o rose, before the model counted it from its REGISTER
  env.settle_cause(MO_IRQ_DEREGISTERED, env.cause_events(MO_IRQ_DEREGISTERED), false);
  measuring = false;
  env.cycle_hook = nullptr;
  env.model.on_deregistration = nullptr;
  if (env.stopped()) return;

  // The walk bound with the MPCPDUs actually taken, 4 x NUM_LLIDS + 2 + 2 x A. The walk's last read before the
  // decision is at most 1,176 cycles back at any load the parser passes, so A counts the MPCPDUs that ended in the
  // 1,176 cycles before the decision and the 16 before that, which covers the path from the last beat to registration.
  auto actions_before = [&](Cycle decision) {
    return std::count_if(mpcpdus.begin(), mpcpdus.end(),
                         [&](Cycle end) { return end <= decision && end > decision - 1176 - 16; });
  };
  std::string figures;
  Cycle worst = 0;
  Cycle least_margin = INT64_MAX;
  for (size_t index = 0; index < events.size(); index++) {
    int llid = deregistered[index];
    require(std::find(silent_llids.begin(), silent_llids.end(), llid) != silent_llids.end(),
            format("LLID %d, which kept sending, was deregistered by the watchdog", llid));
    Cycle delay = events[index] - last_mpcpdu[llid];
    Cycle actions = actions_before(events[index] - 1);
    Cycle bound = std::min<Cycle>(walk_bound, 4 * NUM_LLIDS + 2 + 2 * actions);
    Cycle limit = timeout + bound + CYCLES_PER_TQ + US_PASS_LATENCY;
    worst = std::max(worst, delay - timeout);
    least_margin = std::min(least_margin, limit - delay);
    figures += format(" LLID %d %lld (A %lld, bound %lld)", llid, (long long)(delay - timeout), (long long)actions,
                      (long long)bound);
    require(delay <= limit, format("LLID %d deregistered %lld cycles after its last MPCPDU, beyond the timeout of %lld "
                                   "cycles plus the walk bound of %lld (limit %lld)",
                                   llid, (long long)delay, (long long)timeout, (long long)bound, (long long)limit));
  }

  // The bound at the rate reached, T <= 4 x 256 + 4 + 2 x (floor(T / R) + 1), less the 2 cycles before the timeout
  Cycle span = measure_to - measure_from;
  double rate = mpcpdus.empty() ? 0.0 : double(span) / mpcpdus.size();
  Cycle at_rate = 0;
  for (Cycle length = 1; length <= 1176 && rate > 0; length++)
    if (length <= 4 * NUM_LLIDS + 4 + 2 * (static_cast<Cycle>(length / rate) + 1)) at_rate = length;
  Cycle busiest = 0;
  for (int llid = 0; llid < NUM_LLIDS; llid++)
    if (std::find(silent_llids.begin(), silent_llids.end(), llid) == silent_llids.end())
      busiest = std::max(busiest, longest_gap[llid]);
  status().figure(format("%zu MPCPDUs in %lld cycles while the silent LLIDs timed out, one every %.2f cycles against "
                         "the line's one every %d cycles back to back; longest gap between MPCPDUs of a busy LLID "
                         "%lld cycles, timeout %lld cycles",
                         mpcpdus.size(), (long long)span, rate, spacing_tq * CYCLES_PER_TQ, (long long)busiest,
                         (long long)timeout));
  status().figure(format("deregistration event after the last MPCPDU, beyond the timeout (cycles):%s; worst %lld, "
                         "smallest margin %lld; walk bound %lld at one MPCPDU every 16 cycles, %lld at the rate "
                         "reached",
                         figures.c_str(), (long long)worst, (long long)least_margin, (long long)walk_bound,
                         (long long)(at_rate - 2)));
  for (int llid : silent_llids)
    require(!env.model.active(llid), format("LLID %d still active in the model after its watchdog", llid));
  require(busiest < timeout, "a busy LLID went longer than the watchdog timeout between MPCPDUs");
  require(!mpcpdus.empty() && rate <= 1.1 * spacing_tq * CYCLES_PER_TQ,
          format("the flood reached one MPCPDU every %.2f cycles, more than 10%% below the line's rate", rate));

  // Every LLID holds a grant up to a lap ahead, so the flood ends with empty queues and waits for those bursts
  for (int index = 0; index < NUM_LLIDS; index++) {
    env.onus[index].set_report_flood(false);
    env.onus[index].set_load(0);
    env.onus[index].flush_queues();
  }
  env.run_until([&] { return env.model.tail() < env.olt_time(env.now()) + 100000; }, 2000000,
                "the last bursts of the flood");
  if (env.stopped()) return;

  // The quiet tables at the end have a service interval that the swap check holds against this timeout
  env.config.watchdog_timeout_tq = 5000000;
  env.write(MO_REG_WATCHDOG_TIMEOUT, env.config.watchdog_timeout_tq);
  env.finish();
  traffic_figures(env);
}

// One enable attempt; true when the scheduler refused it as the specification says
bool refused(Env& env, const std::string& what) {
  env.write(MO_REG_IRQ_CAUSE, 1u << MO_IRQ_CONFIG_ERROR);
  int frames = env.control_frames();
  env.write(MO_REG_CTRL, MO_FIELD_SET(MO_CTRL_SCHED_ENABLE, 1) | MO_FIELD_SET(MO_CTRL_DISCOVERY_ENABLE, 1));
  // The checks take at most 1,024 cycles, and we wait longer to see that nothing is sent after them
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

void enable_refused(Env& env) {
  default_tables(env.config, 4);
  add_onus(env, 2, 0.2, 10.0);
  env.reset(16);
  if (!env.wait_init()) return;
  env.write_registers();
  env.write_tables();
  if (!env.swap_tables()) return;
  env.load_time();
  if (env.stopped()) return;

  const OltConfig good = env.config;
  struct Case {
    const char* what;
    std::function<void(OltConfig&)> change;
  };
  const Case cases[] = {
      {"the release lead 1 TQ below its minimum",
       [](OltConfig& c) { c.release_lead_tq = static_cast<uint32_t>(c.min_release_lead_tq() - 1); }},
      {"a sweep step of 1 cycle", [](OltConfig& c) { c.sweep_step_cycles = 1; }},
      {"a sweep step of 4,097 cycles", [](OltConfig& c) { c.sweep_step_cycles = 4097; }},
      {"a receiver lead of five guard times", [](OltConfig& c) { c.brx_lead_cycles = 5 * c.guard_tq; }},
      {"an on-time tolerance wider than the early window",
       [](OltConfig& c) { c.on_time_tol_cycles = c.early_window_cycles + 1; }},
      {"early and late windows of five guard times together",
       [](OltConfig& c) {
         c.early_window_cycles = 5 * c.guard_tq / 2;
         c.late_window_cycles = 5 * c.guard_tq - c.early_window_cycles;
       }},
      {"a cycle period just below 4,096 TQ", [](OltConfig& c) { c.cycle_period = (4096u << 8) - 1; }},
      {"a coding multiplier of zero", [](OltConfig& c) { c.coding_mult = 0; }},
      {"a minimum grant above an active window",
       [](OltConfig& c) { c.min_grant_bytes = static_cast<uint16_t>(c.sla[1].max_window + 1); }},
      {"a watchdog timeout of 64 service intervals",
       [](OltConfig& c) { c.watchdog_timeout_tq = 64u * c.llid[0].service_interval; }},
  };
  int refusals = 0;
  for (const Case& item : cases) {
    OltConfig bad = good;
    item.change(bad);
    std::string violation = bad.enable_violation();
    if (violation.empty()) {
      fail(format("testbench case %s breaks no enable rule", item.what));
      return;
    }
    env.config = bad;
    env.write_registers();
    bool ok = refused(env, item.what);
    env.config = good;
    env.write_registers();
    if (!ok || env.stopped()) return;
    refusals++;
  }
  status().figure(format("%d bad configurations refused, each with SCHED_ENABLE cleared, CONFIG_ERROR raised and no "
                         "GATE sent",
                         refusals));

  // The good configuration then starts within the check time
  require(good.enable_violation().empty(), "the good configuration breaks an enable rule");
  env.enable(true);
  Cycle enabled = env.now();
  env.run_until([&] { return MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, env.read(MO_REG_STATUS)) != 0; }, 1100,
                "STATUS.SCHED_RUNNING after a good enable");
  if (env.stopped()) return;
  status().figure(format("good configuration running %lld cycles after its enable", (long long)(env.now() - enabled)));
  require(!MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, env.read(MO_REG_STATUS)), "STATUS.CONFIG_ERROR after a good enable");
  if (!env.register_onus(1500000)) return;
  env.enable(false);
  env.run(200 * MICROSECOND);
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}


// Random mix

enum MixEvent {
  MIX_JOIN,
  MIX_LOAD,
  MIX_JUMBO,
  MIX_MALFORMED,
  MIX_SOFTWARE_DEREGISTRATION,
  MIX_ONU_DEREGISTRATION,
  MIX_SILENT,
  MIX_DRIFT,
  MIX_ROGUE,
  MIX_SWAP,
  MIX_RESTART,
  MIX_IRQ_CLEAR,
  MIX_COUNTER_READ,
  MIX_SWAP_AROUND_STOP,
  MIX_DEREGISTRATION_IN_JUMBO,
  MIX_ACK_TIMEOUT,
  MIX_NACK,
  MIX_REBOOT,
  MIX_GATE_MOVE,
  MIX_EVENTS
};

const char* mix_name(int event) {
  static const char* names[] = {"late joins",
                                "load changes",
                                "jumbo runs",
                                "malformed sets",
                                "software deregistrations",
                                "ONU deregistration requests",
                                "ONUs gone silent",
                                "drifts",
                                "rogue bursts",
                                "table swaps",
                                "stops and restarts",
                                "interrupt clears",
                                "counter reads",
                                "swaps around a stop",
                                "deregistrations behind a jumbo frame",
                                "REGISTER_ACK timeouts",
                                "nacks",
                                "ONU reboots",
                                "GATE moves behind a jumbo frame"};
  return names[event];
}

constexpr double RANDOM_REPORTS = 0.15;
// Longest a phase waits for the state it needs, trying again every few thousand cycles. It covers a silent or
// rebooted ONU's watchdog (45,000 TQ) and a discovery window with the registrations after it.
constexpr Cycle PHASE_WAIT = 3000 * MICROSECOND;

class Mix {
 public:
  explicit Mix(Env& env) : env_(env), last_burst_end_(NUM_LLIDS, 0) {}

  bool setup();
  void play(Cycle span);
  void report_figures();

 private:
  bool attempt(int event);
  bool play_event(int event);
  bool join();
  bool change_load();
  bool jumbo();
  bool malformed();
  bool software_deregistration();
  bool onu_deregistration();
  bool go_silent();
  bool drift();
  bool rogue();
  bool swap();
  bool restart();
  bool irq_clear();
  bool counter_read();
  bool swap_around_stop();
  bool deregistration_in_jumbo();
  bool ack_timeout();
  bool nack();
  bool reboot();
  bool gate_move();
  bool jumbo_ahead(int llid);
  void set_gate_lead(uint16_t lead);
  bool prepare_swap(int64_t* boundary, std::vector<SlaEntry>* sla, std::vector<LlidEntry>* llid);
  bool command_swap(int64_t* boundary, const std::vector<SlaEntry>& sla, const std::vector<LlidEntry>& llid);
  bool finish_swap(int64_t boundary, const std::vector<SlaEntry>& sla, const std::vector<LlidEntry>& llid);
  bool quiet_for_stop();
  bool stop_scheduler();
  bool stop_when_quiet(const std::string& what);
  bool start_scheduler(Cycle stopped, const std::function<void()>& while_stopped = nullptr, bool discovery = true);

  // ONUs by state. An ONU counts as active from its REGISTER_ACK grant, but its LLID only once the ACK is in.
  bool online(int index) {
    Onu& onu = env_.onus[index];
    return onu.state() == Onu::State::ACTIVE && onu.llid() >= 0 && env_.model.active(onu.llid());
  }
  int offline() {
    int count = 0;
    for (size_t index = 0; index < env_.onus.size(); index++)
      if (joined_[index] && !online(static_cast<int>(index))) count++;
    return count;
  }
  // A random online ONU that no test action is working on, or -1
  int pick_online(bool loaded) {
    std::vector<int> candidates;
    for (size_t index = 0; index < env_.onus.size(); index++) {
      int id = static_cast<int>(index);
      if (online(id) && id != silent_onu_ && (!loaded || env_.onus[index].load() > 0)) candidates.push_back(id);
    }
    if (candidates.empty()) return -1;
    return candidates[env_.rng.range(0, static_cast<int64_t>(candidates.size()) - 1)];
  }
  // No burst of the LLID at the port from 300 cycles ago to 400 cycles ahead
  bool llid_quiet(int llid) {
    int64_t arrival = env_.model.next_arrival(llid);
    Cycle next = arrival < 0 ? INT64_MAX : arrival - env_.olt_time(0) + PCS_RX_LATENCY_CYCLES;
    return next - env_.now() > 400 && env_.now() - last_burst_end_[llid] > 300;
  }
  Cycle next_burst() {
    Cycle next = INT64_MAX;
    for (int llid = 0; llid < NUM_LLIDS; llid++) {
      int64_t arrival = env_.model.next_arrival(llid);
      if (arrival >= 0) next = std::min<Cycle>(next, arrival - env_.olt_time(0) + PCS_RX_LATENCY_CYCLES);
    }
    return next;
  }

  Env& env_;
  std::vector<bool> joined_;
  std::vector<Cycle> last_burst_end_;
  Cycle last_report_ = 0;
  Cycle bursts_end_ = 0;
  int silent_onu_ = -1;
  int nack_onu_ = -1;
  int timeout_onu_ = -1;
  int rebooted_llid_ = -1;
  int done_[MIX_EVENTS] = {};
  int waits_[MIX_EVENTS] = {};
  int deregistrations_[6] = {};
  int irq_races_ = 0;
  int counters_checked_ = 0;
};

bool Mix::setup() {
  OltConfig& config = env_.config;
  default_tables(config, 48);
  for (int index = 0; index < config.configured_llids; index++) {
    config.llid[index].poll_interval = 150;
    config.llid[index].service_interval = 600;
  }
  config.sla[2] = SlaEntry();
  config.sla[2].sla_class = MO_CLASS_BEST_EFFORT;
  config.sla[2].max_window = 2400;
  for (int index = 0; index < config.configured_llids; index++)
    config.llid[index].sla_index = static_cast<uint8_t>(index % 3);
  // Above 64 service intervals, and short enough for a silent ONU to expire within the run
  config.watchdog_timeout_tq = 45000;
  // One jumbo frame stretched by ready gaps, and the GATEs queued ahead
  config.gate_lead_tq = 1200;
  // A narrow random range, so that ONUs at one distance collide and the backoff climbs
  config.disc_random_base_tq = 64;

  // Twenty ONUs from 0 to 20 km, two groups of four at one distance each
  const int count = 20;
  for (int index = 0; index < count; index++) {
    OnuSettings settings;
    if (index == 0) settings.distance_km = 0.0;
    else if (index == 1) settings.distance_km = 19.5;
    else if (index % 4 != 2 && index < 10) settings.distance_km = env_.onus[index - 1].distance_km();
    else settings.distance_km = env_.rng.uniform() * 19.5;
    settings.load_bytes_per_cycle = env_.rng.uniform() * 0.15;
    settings.pending_depth = static_cast<int>(env_.rng.range(2, 6));
    settings.random_reports = RANDOM_REPORTS;
    env_.onus.add(settings);
  }

  // Fourteen join first, the other six during the mix
  env_.reset(16);
  if (!env_.bring_up(true)) return false;
  joined_.assign(count, false);
  for (int index = 0; index < count; index++) {
    joined_[index] = index < 14;
    env_.onus[index].set_discovery(joined_[index]);
  }
  // Two ONUs at one distance can collide and back off for up to eight windows
  env_.run_until(
      [&] {
        for (int index = 0; index < 14; index++)
          if (!online(index)) return false;
        return env_.model.active_llids() == 14;
      },
      3000000, "the first 14 ONUs to register");
  if (env_.stopped()) return false;

  // Windows every 50,000 TQ from now on, so the upstream is mostly granted
  config.disc_period_tq = 50000;
  env_.write(MO_REG_DISC_PERIOD, config.disc_period_tq);

  env_.model.on_deregistration = [&](const Deregistration& event) {
    deregistrations_[static_cast<int>(event.cause)]++;
    if (silent_onu_ >= 0 && env_.onus[silent_onu_].llid() == event.llid) {
      env_.onus[silent_onu_].set_silent(false);
      silent_onu_ = -1;
    }
    if (event.cause == DeregCause::ACK_NACK && nack_onu_ >= 0) {
      env_.onus[nack_onu_].set_ack_flag(ACK_FLAG_ACK);
      nack_onu_ = -1;
    }
    if (event.llid == rebooted_llid_) {
      env_.model.allow_missing(rebooted_llid_, false);
      rebooted_llid_ = -1;
    }
  };
  env_.burst_hook = [&](const UpstreamBurst& burst, Cycle) {
    if (burst.llid < NUM_LLIDS) last_burst_end_[burst.llid] = std::max(last_burst_end_[burst.llid], burst.laser_end);
    bursts_end_ = std::max(bursts_end_, burst.laser_end);
  };
  env_.upstream_hook = [&](const UpstreamFrame& frame) {
    if (frame.type.opcode == OPCODE_REPORT) last_report_ = frame.end_cycle;
  };

  env_.ds_source.set_mode(MacDownstreamSource::Mode::RANDOM, 0.003);
  env_.ds_sink.set_gaps(0.1, 3);
  env_.model.set_latency_limit(300, true);
  env_.model.set_gate_timeout(8000);
  env_.model.data_blocking = [&](Cycle from, Cycle to) {
    int runs = 0;
    Cycle held = env_.downstream_held(from, to, &runs);
    // Each hold can also cost a wait for the next phase 0
    return held + CYCLES_PER_TQ * runs;
  };
  return true;
}

// One of every event first in random order, however long their waits take, then more at random until the span is used
void Mix::play(Cycle span) {
  // Four of the six late joiners join plainly, and the nack and the ACK timeout take the other two
  static const int extra[MIX_EVENTS] = {3, 10, 5, 1, 2, 1, 0, 1, 1, 1, 0, 3, 5, 1, 2, 0, 0, 0, 0};
  std::vector<int> first, rest;
  for (int event = 0; event < MIX_EVENTS; event++) {
    first.push_back(event);
    for (int repeat = 0; repeat < extra[event]; repeat++) rest.push_back(event);
  }
  auto shuffle = [&](std::vector<int>& list) {
    for (size_t index = list.size(); index > 1; index--)
      std::swap(list[index - 1], list[env_.rng.range(0, static_cast<int64_t>(index) - 1)]);
  };
  shuffle(first);
  shuffle(rest);
  std::deque<int> plan(first.begin(), first.end());
  plan.insert(plan.end(), rest.begin(), rest.end());

  Cycle end = env_.now() + span;
  size_t firsts = first.size();
  size_t played = 0;
  while ((env_.now() < end || played < firsts) && !env_.stopped()) {
    env_.run(env_.rng.range(4000, 24000));
    if (plan.empty() || env_.stopped()) continue;
    int event = plan.front();
    plan.pop_front();
    played++;
    Cycle started = env_.now();
    bool done = attempt(event);
    fprintf(stderr, "mix: %s %s at cycle %lld, %lld cycles\n", mix_name(event), done ? "done" : "not reached",
            (long long)started, (long long)(env_.now() - started));
    if (!done) {
      if (!env_.stopped())
        fail(format("the mix's phase for its %s did not reach its event within %lld cycles of cycle %lld",
                    mix_name(event), (long long)PHASE_WAIT, (long long)started));
      return;
    }
    done_[event]++;
  }
}

// A phase whose state is not there yet waits for it and tries again, until its bound has passed
bool Mix::attempt(int event) {
  Cycle limit = env_.now() + PHASE_WAIT;
  while (!env_.stopped()) {
    if (play_event(event)) return true;
    if (env_.now() >= limit) return false;
    waits_[event]++;
    env_.run(2000);
  }
  return false;
}

bool Mix::play_event(int event) {
  switch (event) {
    case MIX_JOIN: return join();
    case MIX_LOAD: return change_load();
    case MIX_JUMBO: return jumbo();
    case MIX_MALFORMED: return malformed();
    case MIX_SOFTWARE_DEREGISTRATION: return software_deregistration();
    case MIX_ONU_DEREGISTRATION: return onu_deregistration();
    case MIX_SILENT: return go_silent();
    case MIX_DRIFT: return drift();
    case MIX_ROGUE: return rogue();
    case MIX_SWAP: return swap();
    case MIX_RESTART: return restart();
    case MIX_IRQ_CLEAR: return irq_clear();
    case MIX_COUNTER_READ: return counter_read();
    case MIX_SWAP_AROUND_STOP: return swap_around_stop();
    case MIX_DEREGISTRATION_IN_JUMBO: return deregistration_in_jumbo();
    case MIX_ACK_TIMEOUT: return ack_timeout();
    case MIX_NACK: return nack();
    case MIX_REBOOT: return reboot();
    case MIX_GATE_MOVE: return gate_move();
    default: return false;
  }
}

bool Mix::join() {
  for (size_t index = 0; index < joined_.size(); index++)
    if (!joined_[index]) {
      joined_[index] = true;
      env_.onus[index].set_discovery(true);
      return true;
    }
  return false;
}

// A zero load with empty queues makes the next REPORTs all zero
bool Mix::change_load() {
  int index = static_cast<int>(env_.rng.range(0, static_cast<int64_t>(env_.onus.size()) - 1));
  Onu& onu = env_.onus[index];
  if (env_.rng.chance(0.25)) {
    onu.set_load(0);
    onu.flush_queues();
  } else {
    onu.start_load(env_.rng.uniform() * 0.2, env_.now());
  }
  return true;
}

bool Mix::jumbo() {
  int frames = static_cast<int>(env_.rng.range(1, 3));
  for (int frame = 0; frame < frames; frame++) env_.ds_source.queue_frame(MAX_FRAME_BYTES);
  return true;
}

// The set rides in the ONU's next burst, which the phase waits for, so that its drops are in before the mix ends
bool Mix::malformed() {
  int index = pick_online(true);
  if (index < 0) return false;
  for (const auto& frame : malformed_frames(env_, env_.onus[index])) env_.onus[index].inject(frame);
  return env_.run_until([&] { return !env_.onus[index].holds_injected(); }, PHASE_WAIT,
                        "the burst that carries the malformed set");
}

bool Mix::software_deregistration() {
  if (offline() >= 3) return false;
  int index = pick_online(false);
  if (index < 0 || env_.onus[index].holds_injected()) return false;
  int llid = env_.onus[index].llid();
  // The command must not meet an MPCPDU of the LLID, whose order against it the model cannot know
  Cycle limit = env_.now() + 20000;
  while (!llid_quiet(llid) && env_.now() < limit && !env_.stopped()) env_.step();
  if (!llid_quiet(llid) || !online(index)) return false;
  env_.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(llid));
  env_.model.deregister_software(llid, env_.now());
  return true;
}

bool Mix::onu_deregistration() {
  if (offline() >= 3) return false;
  int index = pick_online(true);
  if (index < 0 || env_.onus[index].holds_injected()) return false;
  env_.onus[index].request_deregistration();
  return true;
}

bool Mix::go_silent() {
  if (offline() >= 3 || silent_onu_ >= 0) return false;
  int index = pick_online(false);
  // An ONU still holding a malformed set must send it first, or the mix loses its drops
  if (index < 0 || env_.onus[index].holds_injected()) return false;
  silent_onu_ = index;
  env_.onus[index].set_silent(true);
  return true;
}

// 13 cycles is 41.6 ns, above the 10-cycle threshold
bool Mix::drift() {
  if (offline() >= 3) return false;
  int index = pick_online(false);
  if (index < 0) return false;
  env_.onus[index].add_upstream_delay(13);
  return true;
}

// A GATE sent from now on places its burst at least 208 TQ (1,040 cycles) out, so a rogue burst that ends well
// before then and misses every window known now stays clear of every window
bool Mix::rogue() {
  const Cycle length = 60 * CYCLES_PER_TQ;
  for (Cycle start = env_.now() + 150; start <= env_.now() + 700; start += 10) {
    if (!env_.model.outside_windows(env_.olt_time(start) - PCS_RX_LATENCY_CYCLES, length)) continue;
    UpstreamBurst burst;
    burst.onu = -1;
    burst.llid = 0x0123;
    burst.start = start;
    burst.laser_end = start + length;
    burst.end = start + length - 10;
    env_.us_source.add_burst(burst, env_.now());
    return true;
  }
  return false;
}

bool Mix::swap() {
  int64_t boundary = 0;
  std::vector<SlaEntry> sla;
  std::vector<LlidEntry> llid;
  if (!prepare_swap(&boundary, &sla, &llid)) return false;
  return finish_swap(boundary, sla, llid);
}

// New tables written to the shadow banks just after a boundary, and the swap command in mid-cycle
bool Mix::prepare_swap(int64_t* boundary, std::vector<SlaEntry>* sla_out, std::vector<LlidEntry>* llid_out) {
  OltConfig& config = env_.config;
  std::vector<SlaEntry>& sla = *sla_out;
  std::vector<LlidEntry>& llid = *llid_out;
  sla = config.sla;
  llid = config.llid;
  for (int index = 0; index < 3; index++) {
    sla[index].max_window = static_cast<uint16_t>(env_.rng.range(config.min_grant_bytes, 6000));
    sla[index].sla_class = env_.rng.chance(0.5) ? MO_CLASS_ASSURED : MO_CLASS_BEST_EFFORT;
  }
  static const uint8_t flags[] = {0x00, 0x81, 0x0F, 0x30, 0xFF};
  for (int index = 0; index < config.configured_llids; index++) {
    llid[index].force_report = flags[env_.rng.range(0, 4)];
    llid[index].sla_index = static_cast<uint8_t>(env_.rng.range(0, 2));
  }
  std::string violation = config.table_violation(sla, llid, config.configured_llids);
  if (!violation.empty()) {
    fail("the mix made tables the swap check would refuse: " + violation);
    return false;
  }
  return command_swap(boundary, sla, llid);
}

bool Mix::command_swap(int64_t* boundary, const std::vector<SlaEntry>& sla, const std::vector<LlidEntry>& llid) {
  const OltConfig& config = env_.config;
  int64_t previous = boundary_after(env_, env_.olt_time(env_.now()));
  run_to_olt(env_, previous + 100);
  *boundary = boundary_after(env_, previous + 15000);
  uint32_t words[MO_TABLE_DATA_WORDS];
  for (int index = 0; index < 3; index++) {
    pack_sla(sla[index], words);
    env_.table_write(MO_TABLE_SLA, static_cast<uint32_t>(index), words, 4);
  }
  for (int index = 0; index < config.configured_llids; index++) {
    pack_llid(llid[index], words);
    env_.table_write(MO_TABLE_LLID, static_cast<uint32_t>(index), words, 2);
  }
  run_to_olt(env_, previous + 15000);
  if (env_.stopped()) return false;
  if (boundary_after(env_, env_.olt_time(env_.now()) + 4) != *boundary) {
    fail("the shadow table writes ran past the service cycle of the swap");
    return false;
  }
  env_.model.swap_tables_at(*boundary, sla, llid);
  env_.write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  return !env_.stopped();
}

bool Mix::finish_swap(int64_t boundary, const std::vector<SlaEntry>& sla, const std::vector<LlidEntry>& llid) {
  Cycle limit = env_.now() + env_.swap_limit();
  while (!env_.stopped()) {
    uint32_t state = env_.read(MO_REG_STATUS);
    if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state)) fail("a table swap in the mix was refused");
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, state)) break;
    if (env_.now() > limit) fail("STATUS.SWAP_PENDING never cleared after a table swap in the mix");
    env_.run(200);
  }
  if (!env_.stopped() && env_.olt_time(env_.now()) < boundary)
    fail("STATUS.SWAP_PENDING cleared before the boundary of its swap");
  env_.config.sla = sla;
  env_.config.llid = llid;
  return !env_.stopped();
}

// Stopped where no REPORT is near the DBA, so that each one is plainly before the stop or after it
bool Mix::quiet_for_stop() {
  if (env_.model.windows_open() || silent_onu_ >= 0 || rebooted_llid_ >= 0) return false;
  for (size_t index = 0; index < env_.onus.size(); index++) {
    Onu::State state = env_.onus[index].state();
    if (state == Onu::State::REQUESTED || state == Onu::State::REGISTERED) return false;
  }
  return true;
}

// A burst already started still carries its REPORT, which could reach the DBA on either side of the stop, so the stop
// waits for a gap between bursts
bool Mix::stop_scheduler() {
  Cycle limit = env_.now() + 100 * MICROSECOND;
  while (!env_.stopped() && env_.now() < limit &&
         !(env_.now() - last_report_ > 150 && env_.now() - bursts_end_ > 150 && next_burst() - env_.now() > 150))
    env_.step();
  if (env_.stopped() || env_.now() >= limit) return false;
  env_.write(MO_REG_CTRL, 0);
  env_.model.set_stopped(true);
  return true;
}

bool Mix::start_scheduler(Cycle stopped, const std::function<void()>& while_stopped, bool discovery) {
  env_.run_until(
      [&] {
        for (int llid = 0; llid < NUM_LLIDS; llid++)
          if (env_.model.in_service(llid)) return false;
        return true;
      },
      1000 * MICROSECOND, "every grant out before the stop to complete");
  // The last bursts are still sending, and a REPORT that reaches the DBA during the enable checks is discarded
  env_.run_until(
      [&] { return env_.now() - last_report_ > 3000 && !env_.us_source.pending() && !env_.us_source.sending(); },
      100 * MICROSECOND, "the last bursts before the restart to end");
  if (env_.stopped()) return false;
  require(!MO_FIELD_GET(MO_STATUS_SCHED_RUNNING, env_.read(MO_REG_STATUS)),
          "STATUS.SCHED_RUNNING set while the scheduler is stopped");
  if (while_stopped) while_stopped();
  env_.enable(discovery);
  env_.model.set_stopped(false);
  status().figure(format("scheduler stopped at cycle %lld for %lld cycles", (long long)stopped,
                         (long long)(env_.now() - stopped)));
  return !env_.stopped();
}

bool Mix::restart() {
  if (!quiet_for_stop() || !stop_scheduler()) return false;
  Cycle stopped = env_.now();
  env_.run(150 * MICROSECOND);
  return start_scheduler(stopped);
}

// A swap whose boundary passes while the scheduler is stopped, or one commanded while it is stopped and still
// pending when the enable checks run
bool Mix::swap_around_stop() {
  if (!quiet_for_stop()) return false;
  int64_t boundary = 0;
  std::vector<SlaEntry> sla;
  std::vector<LlidEntry> llid;
  Cycle stopped = 0;
  if (env_.rng.chance(0.5)) {
    if (!prepare_swap(&boundary, &sla, &llid)) return false;
    if (!stop_scheduler()) {
      // No quiet moment for the stop came in time, so this one is a plain swap
      finish_swap(boundary, sla, llid);
      return false;
    }
    stopped = env_.now();
    env_.run(150 * MICROSECOND);
    if (!start_scheduler(stopped)) return false;
    status().figure("table swap commanded just before a stop, its boundary inside the stop");
  } else {
    if (!stop_scheduler()) return false;
    stopped = env_.now();
    env_.run(150 * MICROSECOND);
    if (!prepare_swap(&boundary, &sla, &llid)) return false;
    if (!start_scheduler(stopped)) return false;
    status().figure(format("table swap commanded in a stop, restart %lld cycles before its boundary",
                           (long long)(boundary - env_.olt_time(env_.now()))));
  }
  return finish_swap(boundary, sla, llid);
}

// A software deregistration written while a 9,600-byte frame holds the downstream, so its REGISTER waits
bool Mix::deregistration_in_jumbo() {
  if (offline() >= 3) return false;
  int index = pick_online(false);
  if (index < 0) return false;
  int llid = env_.onus[index].llid();
  Cycle limit = env_.now() + 20000;
  while (!llid_quiet(llid) && env_.now() < limit && !env_.stopped()) env_.step();
  if (!llid_quiet(llid) || !online(index)) return false;
  env_.ds_source.queue_frame(MAX_FRAME_BYTES);
  env_.run(300);
  if (!llid_quiet(llid) || !online(index)) return false;
  env_.write(MO_REG_DEREG_COMMAND, static_cast<uint32_t>(llid));
  env_.model.deregister_software(llid, env_.now());
  return true;
}

// The farthest ONU not yet joined registers alone with a 3,000 TQ ACK timeout. Its REGISTER_ACK grant lies behind
// the discovery window, more than 3,000 TQ after the REGISTER, so the timeout deregisters it first.
bool Mix::ack_timeout() {
  if (env_.model.windows_open()) return false;
  for (size_t index = 0; index < joined_.size(); index++)
    if (joined_[index] && !online(static_cast<int>(index)) &&
        env_.onus[index].state() != Onu::State::UNREGISTERED)
      return false;
  int target = -1;
  for (size_t candidate = 0; candidate < joined_.size(); candidate++)
    if (!joined_[candidate] && (target < 0 || env_.onus[candidate].distance_km() > env_.onus[target].distance_km()))
      target = static_cast<int>(candidate);
  if (target < 0) return false;

  // Every other ONU stays out of discovery meanwhile, because the short timeout would take its LLID down too
  for (size_t index = 0; index < joined_.size(); index++)
    if (static_cast<int>(index) != target) env_.onus[index].set_discovery(false);
  int before = deregistrations_[static_cast<int>(DeregCause::ACK_TIMEOUT)];
  uint32_t saved = env_.config.ack_timeout_tq;
  env_.config.ack_timeout_tq = 3000;
  env_.write(MO_REG_ACK_TIMEOUT, env_.config.ack_timeout_tq);
  joined_[target] = true;
  timeout_onu_ = target;
  env_.onus[target].set_discovery(true);
  env_.run_until([&] { return deregistrations_[static_cast<int>(DeregCause::ACK_TIMEOUT)] > before; },
                 1500 * MICROSECOND, "the REGISTER_ACK timeout in the mix");
  env_.config.ack_timeout_tq = saved;
  env_.write(MO_REG_ACK_TIMEOUT, env_.config.ack_timeout_tq);
  timeout_onu_ = -1;
  for (size_t index = 0; index < joined_.size(); index++) env_.onus[index].set_discovery(joined_[index]);
  return !env_.stopped();
}

// The next ONU to join answers its REGISTER with a nack once, and an ACK when it registers again
bool Mix::nack() {
  if (nack_onu_ >= 0) return false;
  for (size_t index = 0; index < joined_.size(); index++)
    if (!joined_[index]) {
      nack_onu_ = static_cast<int>(index);
      env_.onus[index].set_ack_flag(ACK_FLAG_NACK);
      joined_[index] = true;
      env_.onus[index].set_discovery(true);
      return true;
    }
  return false;
}

// An ONU that reboots drops the grants it holds, so their bursts go missing until the watchdog takes its old LLID
// down, and it registers again under a new one
bool Mix::reboot() {
  if (offline() >= 3 || rebooted_llid_ >= 0 || silent_onu_ >= 0) return false;
  int index = pick_online(true);
  if (index < 0 || env_.onus[index].holds_injected()) return false;
  int llid = env_.onus[index].llid();
  if (env_.model.outstanding(llid) == 0) return false;
  rebooted_llid_ = llid;
  env_.model.allow_missing(llid, true);
  env_.onus[index].reset();
  return true;
}

// A short GATE lead for a while, and a 9,600-byte frame started just ahead of a burst whose completion sizes the next
// grant, so that the GATE for that grant cannot leave in time and is moved. GATE_LEAD is locked while the scheduler
// runs, so the phase sits between two stops. Meanwhile the other ONUs report empty queues and the MAC sends nothing
// else. The farthest ONU is the one loaded, because its grants land beyond the tail and every other grant placed
// behind them has a later deadline.
bool Mix::gate_move() {
  if (!quiet_for_stop()) return false;
  int target = -1;
  for (size_t index = 0; index < env_.onus.size(); index++) {
    int id = static_cast<int>(index);
    if (online(id) && (target < 0 || env_.onus[index].rtt_cycles() > env_.onus[target].rtt_cycles())) target = id;
  }
  if (target < 0) return false;

  // Idle LLIDs polled every 32,000 TQ (160,000 cycles) for the phase. At the mix's interval an idle LLID as far as
  // the target is always in service, its poll placed beside the target's grant cycle after cycle, and no grant of
  // such an LLID may be sized around the frame. The restart poll pass polls every LLID at once, so the others are
  // then free from their first bursts to their next polls, which holds the target's second burst or a later one.
  // The watchdog timeout and the service interval are raised to match, and the timeout goes back down in the
  // second stop, because it can only be lowered while the scheduler is stopped.
  std::vector<LlidEntry> saved_llid = env_.config.llid;
  std::vector<LlidEntry> sparse = saved_llid;
  for (int index = 0; index < env_.config.configured_llids; index++) {
    sparse[index].poll_interval = 500;
    sparse[index].service_interval = 1200;
  }
  uint32_t saved_watchdog = env_.config.watchdog_timeout_tq;
  env_.config.watchdog_timeout_tq = 80000;
  env_.write(MO_REG_WATCHDOG_TIMEOUT, env_.config.watchdog_timeout_tq);
  std::string violation = env_.config.table_violation(env_.config.sla, sparse, env_.config.configured_llids);
  if (!violation.empty()) {
    fail("the GATE move phase made tables the swap check would refuse: " + violation);
    return false;
  }
  int64_t boundary = 0;
  if (!command_swap(&boundary, env_.config.sla, sparse) || !finish_swap(boundary, env_.config.sla, sparse))
    return false;
  if (!stop_when_quiet("to start the GATE move phase")) return false;
  Cycle stopped = env_.now();

  // Quiet traffic and a lead of 100 TQ, which a 9,600-byte frame outlasts and a move does not
  std::vector<double> loads;
  for (size_t index = 0; index < env_.onus.size(); index++) {
    Onu& onu = env_.onus[index];
    loads.push_back(onu.load());
    onu.set_random_reports(0);
    if (static_cast<int>(index) == target) continue;
    onu.set_load(0);
    onu.flush_queues();
  }
  env_.onus[target].start_load(0.3, env_.now());
  env_.ds_source.set_mode(MacDownstreamSource::Mode::OFF);
  env_.ds_sink.set_gaps(0, 0);
  uint16_t saved_lead = env_.config.gate_lead_tq;
  if (!start_scheduler(stopped, [&] { set_gate_lead(100); }, false)) return false;

  // The model judges the move from the frame and the placement
  uint64_t before = env_.model.counts().global[MO_COUNT_GATE_MOVES];
  Cycle limit = env_.now() + 2000 * MICROSECOND;
  int tries = 0;
  while (!env_.stopped() && env_.now() < limit && env_.model.counts().global[MO_COUNT_GATE_MOVES] == before) {
    if (online(target) && jumbo_ahead(env_.onus[target].llid())) {
      tries++;
      env_.run(20000);
    }
    env_.step();
  }
  bool moved = env_.model.counts().global[MO_COUNT_GATE_MOVES] > before;
  status().figure(format("GATE move phase from cycle %lld: %d frames placed, %s", (long long)stopped, tries,
                         moved ? "a GATE moved" : "no GATE moved"));
  if (env_.stopped()) return false;

  // The mix's tables again while running, so that every idle LLID is polled before the second stop
  if (!command_swap(&boundary, env_.config.sla, saved_llid) || !finish_swap(boundary, env_.config.sla, saved_llid))
    return false;
  env_.run(2000);

  // Back to the mix settings, in a second stop
  if (!stop_when_quiet("to end the GATE move phase")) return false;
  stopped = env_.now();
  for (size_t index = 0; index < env_.onus.size(); index++) {
    env_.onus[index].set_random_reports(RANDOM_REPORTS);
    env_.onus[index].start_load(loads[index], env_.now());
  }
  env_.ds_source.set_mode(MacDownstreamSource::Mode::RANDOM, 0.003);
  env_.ds_sink.set_gaps(0.1, 3);
  auto restore = [&] {
    set_gate_lead(saved_lead);
    env_.config.watchdog_timeout_tq = saved_watchdog;
    env_.write(MO_REG_WATCHDOG_TIMEOUT, env_.config.watchdog_timeout_tq);
  };
  if (!start_scheduler(stopped, restore)) return false;
  return moved;
}

// A stop inside a phase that has changed the mix's settings, which waits for its quiet moment rather than end the
// phase
bool Mix::stop_when_quiet(const std::string& what) {
  env_.run_until([&] { return quiet_for_stop(); }, 1000 * MICROSECOND, "a quiet moment " + what);
  Cycle limit = env_.now() + 1000 * MICROSECOND;
  while (!env_.stopped() && !stop_scheduler())
    if (env_.now() > limit) fail("no gap between bursts " + what);
  return !env_.stopped();
}

// The frame goes out 60 cycles before the LLID's next burst, so it holds ds_out when the completion or the REPORT of
// that burst sizes the next grant. No other grant may be sized around the frame, except one that lands behind the
// target's and so leaves in time.
bool Mix::jumbo_ahead(int llid) {
  int64_t arrival = env_.model.next_arrival(llid);
  if (arrival < 0) return false;
  Cycle now = env_.now();
  Cycle burst = arrival - env_.olt_time(0) + PCS_RX_LATENCY_CYCLES;
  if (burst - now != 60 || env_.ds_source.busy() || env_.ds_sink.in_frame()) return false;
  for (int other = 0; other < NUM_LLIDS; other++)
    if (other != llid && now - last_burst_end_[other] < 300) return false;
  int64_t rtt = env_.model.rtt(llid);
  if (env_.model.tail() > env_.olt_time(burst) + rtt + CYCLES_PER_TQ * env_.config.lead_tq() - 1000) return false;
  if (!env_.model.quiet_except(llid, now, burst + 300, 0)) return false;
  if (!env_.model.quiet_except(llid, now, now + MAX_FRAME_CYCLES + 1000, rtt - 4000)) return false;
  env_.ds_source.queue_frame(MAX_FRAME_BYTES);
  return true;
}

void Mix::set_gate_lead(uint16_t lead) {
  env_.config.gate_lead_tq = lead;
  env_.write(MO_REG_GATE_LEAD, lead);
}

// A clear can meet an event on either side of it, so a cause with events close to the clear may read either way
// until a later event sets it for sure
bool Mix::irq_clear() {
  static const uint32_t causes[] = {MO_IRQ_ROGUE_BURST, MO_IRQ_DRIFT,      MO_IRQ_MISSING_BURST, MO_IRQ_EARLY_LATE,
                                    MO_IRQ_DEREGISTERED, MO_IRQ_REGISTERED, MO_IRQ_COLLISION,     MO_IRQ_MALFORMED,
                                    MO_IRQ_GATE_LATE,   MO_IRQ_STALE_BURST};
  uint32_t bit = causes[env_.rng.range(0, 9)];
  uint64_t before = env_.cause_events(bit);
  env_.run(5000);
  env_.write(MO_REG_IRQ_CAUSE, 1u << bit);
  env_.run(5000);
  uint64_t after = env_.cause_events(bit);
  env_.settle_cause(bit, after, after != before);
  if (after != before) irq_races_++;
  return true;
}

// The counter read in traffic lies between the model's counts well before and well after it
bool Mix::counter_read() {
  int index = pick_online(false);
  if (index < 0) return false;
  int llid = env_.onus[index].llid();
  static const uint32_t counters[] = {MO_STAT_RX_FRAMES, MO_STAT_RX_BYTES,  MO_STAT_RX_MPCPDUS, MO_STAT_TX_GATES,
                                      MO_STAT_BURSTS_OK, MO_STAT_BURSTS_BAD, MO_STAT_ERRORS};
  uint32_t counter = counters[env_.rng.range(0, 6)];
  uint32_t global = static_cast<uint32_t>(env_.rng.range(0, MO_NUM_GLOBAL_COUNTERS - 1));
  const ModelCounts& counts = env_.model.counts();
  uint64_t llid_before = counts.llid[llid][counter];
  uint64_t global_before = counts.global[global];
  env_.run(8000);
  uint32_t llid_value = env_.counter_read(static_cast<uint32_t>(llid), counter);
  uint32_t global_value = env_.read(MO_REG_COUNT(global));
  env_.run(8000);
  uint64_t llid_after = counts.llid[llid][counter] + counts.llid_optional[llid][counter];
  uint64_t global_after = counts.global[global];
  require(llid_value >= llid_before && llid_value <= llid_after,
          format("LLID %d counter %u read %u in traffic, the model counted %llu before and %llu after", llid, counter,
                 llid_value, (unsigned long long)llid_before, (unsigned long long)llid_after));
  require(global_value >= global_before && global_value <= global_after,
          format("global counter %u read %u in traffic, the model counted %llu before and %llu after", global,
                 global_value, (unsigned long long)global_before, (unsigned long long)global_after));
  counters_checked_ += 2;
  return true;
}

void Mix::report_figures() {
  std::string events, skipped;
  for (int event = 0; event < MIX_EVENTS; event++) {
    events += format("%s%s %d", event ? ", " : "", mix_name(event), done_[event]);
    if (waits_[event]) skipped += format(" %s %d", mix_name(event), waits_[event]);
  }
  status().figure("events: " + events);
  if (!skipped.empty()) status().figure("tries that waited for their state and came again:" + skipped);
  static const char* causes[] = {"ONU request", "software", "watchdog", "drift", "ACK timeout", "nack"};
  std::string deregistrations;
  for (int cause = 0; cause < 6; cause++)
    deregistrations += format("%s%s %d", cause ? ", " : "", causes[cause], deregistrations_[cause]);
  status().figure("deregistrations by cause: " + deregistrations);
  const ModelCounts& counts = env_.model.counts();
  std::string drops;
  for (int reason = 0; reason < NUM_DROP_REASONS; reason++)
    drops += format(" %s %llu", drop_name(static_cast<Drop>(reason)), (unsigned long long)counts.global[reason]);
  status().figure("MPCPDUs dropped by reason:" + drops);
  status().figure(format("registrations %llu, rogue bursts %llu, stale bursts %llu, missing bursts %llu, early or late "
                         "%d, stale MPCPDUs %llu, unregistered %llu",
                         (unsigned long long)counts.global[MO_COUNT_REGISTRATIONS],
                         (unsigned long long)counts.global[MO_COUNT_ROGUE_BURSTS],
                         (unsigned long long)counts.global[MO_COUNT_STALE_BURSTS],
                         (unsigned long long)counts.global[MO_COUNT_MISSING_BURSTS], env_.model.early_late(),
                         (unsigned long long)counts.global[MO_COUNT_STALE_MPCPDUS],
                         (unsigned long long)counts.global[MO_COUNT_UNREGISTERED]));
  status().figure(format("counters read in traffic %d, interrupt clears that met an event %d", counters_checked_,
                         irq_races_));
  for (int event = 0; event < MIX_EVENTS; event++)
    require(done_[event] > 0, format("the mix reached none of its %s", mix_name(event)));

  // Outcomes the mix must reach, from the model's counts and the deregistrations it saw
  status().figure(format("GATE moves %llu, missing bursts %llu, REGISTER_ACK timeouts %d, nacks %d",
                         (unsigned long long)counts.global[MO_COUNT_GATE_MOVES],
                         (unsigned long long)counts.global[MO_COUNT_MISSING_BURSTS],
                         deregistrations_[static_cast<int>(DeregCause::ACK_TIMEOUT)],
                         deregistrations_[static_cast<int>(DeregCause::ACK_NACK)]));
  require(counts.global[MO_COUNT_GATE_MOVES] > 0, "the mix reached no GATE move");
  require(counts.global[MO_COUNT_MISSING_BURSTS] > 0, "the mix reached no missing burst");
  require(deregistrations_[static_cast<int>(DeregCause::ACK_TIMEOUT)] > 0, "the mix reached no REGISTER_ACK timeout");
  require(deregistrations_[static_cast<int>(DeregCause::ACK_NACK)] > 0, "the mix reached no nack");
}

void random_mix(Env& env) {
  Mix mix(env);
  if (!mix.setup()) return;
  Cycle begin = env.now();
  mix.play(5000 * MICROSECOND);
  if (env.stopped()) return;
  status().figure(format("mix from cycle %lld to %lld (%.2f ms)", (long long)begin, (long long)env.now(),
                         (env.now() - begin) / 312500.0));

  // The quiet tables at the end poll so rarely that only the long watchdog can live with them
  for (size_t index = 0; index < env.onus.size(); index++) env.onus[index].set_silent(false);
  env.config.watchdog_timeout_tq = 5000000;
  env.write(MO_REG_WATCHDOG_TIMEOUT, env.config.watchdog_timeout_tq);
  env.finish();
  mix.report_figures();
  for (int reason = 0; reason < NUM_DROP_REASONS; reason++)
    require(env.model.counts().global[reason] > 0,
            format("the mix produced no %s drop", drop_name(static_cast<Drop>(reason))));
  require(env.model.counts().global[MO_COUNT_COLLISIONS] > 0, "no discovery window of the mix had a collision");
  latency_figures(env);
  traffic_figures(env);
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"one_onu_end_to_end", 3000000, one_onu_end_to_end},
      {"fast_grant_idle", 4000000, fast_grant_idle},
      {"fast_grant_loaded", 4000000, fast_grant_loaded},
      {"jumbo_move", 3000000, jumbo_move},
      {"report_all_bits_zero", 3000000, report_all_bits_zero},
      {"malformed_mpcpdus", 3000000, malformed_mpcpdus},
      {"reset_mid_traffic", 6000000, reset_mid_traffic},
      {"random_initial_state", 3000000, random_initial_state},
      {"ds_backpressure", 4000000, ds_backpressure},
      {"two_reports_one_burst", 3000000, two_reports_one_burst},
      {"fast_grant_256", 8000000, fast_grant_256},
      {"saturated_upstream", 6000000, saturated_upstream},
      {"registration_20km", 8000000, registration_20km},
      {"drift_alarm", 8000000, drift_alarm},
      {"rogue_burst", 3000000, rogue_burst},
      {"deregistration_outstanding", 8000000, deregistration_outstanding},
      {"timestamp_wrap_grant", 6000000, timestamp_wrap_grant},
      {"live_reconfiguration", 6000000, live_reconfiguration},
      {"restart_poll", 4000000, restart_poll},
      {"mpcpdu_flood_ds_stall", 8000000, mpcpdu_flood_ds_stall},
      {"watchdog_under_load", 8000000, watchdog_under_load},
      {"enable_refused", 3000000, enable_refused},
      {"random_mix", 8000000, random_mix},
      {"random_mix_2", 8000000, random_mix},
      {"random_mix_3", 8000000, random_mix},
      {"random_mix_4", 8000000, random_mix},
      {"low_rate_tokens", 9000000, low_rate_tokens},
      {"token_conformance", 9000000, token_conformance},
      {"excess_redistribution", 6000000, excess_redistribution},
  };
  static const std::vector<TestCase> all = [] {
    std::vector<TestCase> list = cases;
    list.insert(list.end(), calendar_test_cases().begin(), calendar_test_cases().end());
    list.insert(list.end(), release_calendar_test_cases().begin(), release_calendar_test_cases().end());
    list.insert(list.end(), release_test_cases().begin(), release_test_cases().end());
    return list;
  }();
  return all;
}

}  // namespace tb
