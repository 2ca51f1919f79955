// Top-level tests of the GATE builder under long PCS stalls and of moved GATEs behind a data frame
#include "tests_release.h"

#include <algorithm>
#include <deque>

#include "test_steps.h"
#include "tests.h"

namespace tb {

SweepResult sweep_frame_ends(EnvBase& env, const SweepSettings& settings,
                             const std::function<void(bool moved)>& on_gate) {
  SweepResult result;
  std::deque<Cycle> reports;
  Cycle burst_at = -1;
  Cycle report_offset = -1;
  Cycle egress_offset = INT64_MAX;
  int calibrations = 0;
  Cycle queue_at = -1, queued_at = -1;
  Cycle pipe = 2;
  bool pipe_known = false;
  int offset = settings.first_offset;
  bool sweeping = true;

  // REPORTs that ask for data, and where the REPORT sits in its burst
  env.upstream_hook = [&](const UpstreamFrame& frame) {
    if (!frame.type.good || frame.type.opcode != OPCODE_REPORT || frame.llid != settings.llid) return;
    if (burst_at >= 0) report_offset = frame.end_cycle - burst_at;
    burst_at = -1;
    bool data = false;
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      data = data || get16(frame.bytes, REPORT_OFS_QUEUE_LENGTH + 2 * queue) != 0;
    if (data) reports.push_back(frame.end_cycle);
  };

  env.downstream_hook = [&](const DownstreamFrame& frame, const DownstreamMpcp& message) {
    if (message.opcode != OPCODE_GATE || message.discovery() || frame.llid != settings.llid) return;
    GateTiming gate = settings.timing(message);
    Cycle base = env.olt_time(0);
    bool moved = false;
    if (message.bitmap != 0 && !reports.empty()) {
      Cycle report = reports.front();
      reports.pop_front();

      // The data frame on ds_out at the REPORT's last beat, and any data frame before the GATE
      Cycle remainder = 0;
      bool ahead = false;
      for (const auto& span : env.data_spans()) {
        if (span.first <= report && span.second >= report) remainder = span.second - report;
        if (span.second >= report && span.first < frame.sof_cycle) ahead = true;
      }
      Cycle latency = frame.sof_cycle - report;
      Cycle bound = 300 + remainder;
      moved = gate.arrival - env.olt_time(report) > settings.moved_after;
      result.reports++;
      if (moved) result.moved++;
      if (latency > result.worst_latency) {
        result.worst_latency = latency;
        result.worst_bound = bound;
      }
      if (latency - bound > result.worst_excess) {
        result.worst_excess = latency - bound;
        result.excess_latency = latency;
        result.excess_bound = bound;
      }
      if (latency > bound && result.over++ == 0)
        result.first_over = format("the %sGATE for the REPORT ending at cycle %lld reached the PCS %lld cycles after "
                                   "it, bound 300 + %lld cycles left of the data frame in flight",
                                   moved ? "moved " : "", (long long)report, (long long)latency, (long long)remainder);

      if (!ahead) {
        egress_offset = std::min(egress_offset, gate.latest_egress - base - report);
        calibrations++;
      } else if (remainder > 0 && egress_offset != INT64_MAX) {
        result.low_offset = std::min(result.low_offset, remainder - egress_offset);
        result.high_offset = std::max(result.high_offset, remainder - egress_offset);
      }
      if (ahead && queued_at >= 0 && !pipe_known) {
        for (const auto& span : env.data_spans())
          if (span.first >= queued_at && !pipe_known) {
            pipe = span.first - queued_at;
            pipe_known = true;
          }
      }
    }
    on_gate(moved);

    // The next burst, and the frames that end around the latest egress of its REPORT's GATE
    burst_at = gate.arrival - base + PCS_RX_LATENCY_CYCLES;
    if (!sweeping || calibrations < 2 || report_offset < 0) return;
    if (offset > settings.last_offset) {
      sweeping = false;
      return;
    }
    Cycle frame_end = burst_at + report_offset + egress_offset + offset;
    Cycle at = frame_end - (MAX_FRAME_CYCLES - 1) - pipe;
    if (at <= env.now() + 1) return;
    queue_at = at;
    offset += settings.step;
    result.rounds++;
  };

  env.cycle_hook = [&](Cycle now) {
    if (now != queue_at) return;
    env.ds_source.queue_frame(MAX_FRAME_BYTES);
    env.ds_source.queue_frame(MAX_FRAME_BYTES);
    queued_at = now;
  };

  int rounds = (settings.last_offset - settings.first_offset) / settings.step + 1;
  env.run_until([&] { return !sweeping; }, 30000 * static_cast<Cycle>(rounds + 8), "the frame sweep to end");
  env.run(30000);
  env.upstream_hook = nullptr;
  env.downstream_hook = nullptr;
  env.cycle_hook = nullptr;
  return result;
}

namespace {

constexpr Cycle MICROSECOND = 312;  // 312.5 cycles

void require(bool condition, const std::string& message) {
  if (!condition) fail(message);
}

void sweep_figure(const SweepResult& result, uint16_t gate_lead, uint32_t moves) {
  status().figure(format("GATE_LEAD %u TQ: %d REPORTs, %d with two frames placed, frame ends from %lld to %lld cycles "
                         "after the latest egress",
                         gate_lead, result.reports, result.rounds, (long long)result.low_offset,
                         (long long)result.high_offset));
  status().figure(format("GATE_LEAD %u TQ: max latency %lld cycles (bound %lld there), largest excess %lld cycles "
                         "(latency %lld, bound %lld), %d REPORTs over the bound, %d moved grants seen, "
                         "COUNT_GATE_MOVES %u",
                         gate_lead, (long long)result.worst_latency, (long long)result.worst_bound,
                         (long long)result.worst_excess, (long long)result.excess_latency,
                         (long long)result.excess_bound, result.over, result.moved, moves));
}

// One ONU with a load that keeps every REPORT asking for data, and no other downstream traffic than the sweep's
bool moved_gate_phase(Env& env, uint16_t gate_lead, SweepResult* result) {
  env.config.gate_lead_tq = gate_lead;
  if (!start(env)) return false;
  int llid = env.onus[0].llid();
  env.onus[0].start_load(0.5, env.now());
  env.run(20000);

  SweepSettings settings;
  settings.llid = llid;
  int64_t rtt = env.onus[0].rtt_cycles();
  settings.moved_after = rtt + CYCLES_PER_TQ * env.config.lead_tq() + MAX_FRAME_CYCLES / 2;
  settings.timing = [&env, llid](const DownstreamMpcp& message) {
    int64_t timestamp = unwrap_tq(message.timestamp, env.olt_time(env.now()) / CYCLES_PER_TQ);
    int64_t start_tq = unwrap_tq(message.start, timestamp);
    return GateTiming{start_tq * CYCLES_PER_TQ + env.model.rtt(llid),
                      CYCLES_PER_TQ * (start_tq - env.config.proc_margin_tq - PCS_TX_LATENCY_TQ)};
  };

  // The model judges only moves it can prove from the frames, so the others seen here are added
  uint64_t judged = env.model.counts().global[MO_COUNT_GATE_MOVES];
  *result = sweep_frame_ends(env, settings, [&](bool moved) {
    uint64_t now_judged = env.model.counts().global[MO_COUNT_GATE_MOVES];
    if (moved && now_judged == judged) env.model.count(MO_COUNT_GATE_MOVES);
    judged = env.model.counts().global[MO_COUNT_GATE_MOVES];
  });
  if (env.stopped()) return false;

  uint32_t moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  sweep_figure(*result, gate_lead, moves);
  require(result->rounds > 0, format("GATE_LEAD %u TQ: no frame could be placed around a REPORT", gate_lead));
  require(result->moved > 0 && moves > 0,
          format("GATE_LEAD %u TQ: no GATE was moved (%d seen, COUNT_GATE_MOVES %u), so the sweep never made one "
                 "late",
                 gate_lead, result->moved, moves));
  env.model.set_expected_moves(result->moved);
  env.finish();
  return !env.stopped();
}

void moved_gate_one_frame(Env& env) {
  default_tables(env.config, 2);
  env.config.proc_margin_tq = 600;
  OnuSettings onu;
  // 1.291 km gives an RTT of 3,954 cycles
  onu.distance_km = 1.291;
  onu.load_bytes_per_cycle = 0.0;
  env.onus.add(onu);
  // Our own bound is the one that counts, and a moved GATE behind two frames may wait about 3,000 cycles
  env.model.set_latency_limit(1 << 30, false);
  env.model.set_gate_timeout(8000);
  if (env.onus[0].rtt_cycles() != 3954) {
    fail(format("test error: the ONU has an RTT of %lld cycles, not 3,954", (long long)env.onus[0].rtt_cycles()));
    return;
  }

  // The shortest lead first, then the reset value
  const uint16_t leads[] = {64, MO_GATE_LEAD_RESET};
  SweepResult results[2];
  for (int phase = 0; phase < 2; phase++)
    if (!moved_gate_phase(env, leads[phase], &results[phase])) return;
  for (int phase = 0; phase < 2; phase++)
    if (results[phase].over > 0) {
      fail(format("GATE_LEAD %u TQ: %s, %d REPORTs over the bound", leads[phase], results[phase].first_over.c_str(),
                  results[phase].over));
      return;
    }
  traffic_figures(env);
}

// Twelve PCS stalls of 20,000 to 40,000 cycles on 20 ONUs polled every 256 TQ. GATEs held off by a stall are moved
// or dropped and counted, none leaves late, and once the stalls end every LLID is served again within the drain bound.
void ds_stall_long(Env& env) {
  OltConfig& config = env.config;
  default_tables(config, 20);
  config.sla[0].max_window = 3000;
  for (int index = 0; index < 20; index++) {
    config.llid[index].sla_index = 0;
    config.llid[index].poll_interval = 4;
  }
  config.disc_rtt_range_tq = 800;
  config.proc_margin_tq = 2000;
  config.gate_lead_tq = 64;
  config.release_lead_tq = static_cast<uint32_t>(config.min_release_lead_tq() + 64);
  // Within the 800 TQ range, 1.3 km of fiber each way
  add_onus(env, 20, 0.1, 1.3);
  if (!start(env)) return;
  env.run(200 * MICROSECOND);
  if (env.stopped()) return;

  // Drops are counted by the design only, so the model retires a grant whose GATE never comes, and the test checks
  // the drop counters against the per-LLID results itself
  env.model.allow_drops(true);
  env.model.set_service_check(false);
  env.model.set_latency_limit(1 << 30, true);
  env.model.set_gate_timeout(60000);
  // A poll sized just ahead of a REPORT can leave a whole stall later, so the race window counts the stalls
  env.model.data_blocking = [&](Cycle from, Cycle to) {
    int runs = 0;
    Cycle held = env.downstream_held(from, to, &runs);
    return held + CYCLES_PER_TQ * runs;
  };
  env.free_global_counter(MO_COUNT_GATE_MOVES);
  env.free_global_counter(MO_COUNT_LATE_GATE_DROPS);
  env.free_global_counter(MO_COUNT_MISSING_BURSTS);
  env.free_llid_counter(MO_STAT_BURSTS_BAD);
  env.free_llid_counter(MO_STAT_GRANT_BYTES);
  // A GATE held inside its frame past its start time reaches its ONU too late, and is decoded here after the strobe of
  // its burst
  for (int llid = 0; llid < NUM_LLIDS; llid++) env.model.allow_missing(llid, true);
  env.us_source.allow_stray_strobes(true);

  int llids = static_cast<int>(env.onus.size());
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

  // The stalls, with the GATEs that left between them
  Cycle stalled = 0, shortest = INT64_MAX, longest = 0;
  std::vector<int> gates_after;
  int inside = 0;
  for (int stall = 0; stall < 12 && !env.stopped(); stall++) {
    int length = static_cast<int>(env.rng.range(20000, 40000));
    int ready = static_cast<int>(env.rng.range(3000, 10000));
    shortest = std::min<Cycle>(shortest, length);
    longest = std::max<Cycle>(longest, length);
    stalled += length;
    int before = gates;
    // Each stall starts inside the first control frame after the ready time, if one comes
    for (Cycle waited = 0; waited < 20000 && !env.ds_sink.in_frame() && !env.stopped(); waited++) env.step();
    if (env.ds_sink.in_frame()) inside++;
    env.ds_sink.hold(length);
    env.run(length + ready);
    gates_after.push_back(gates - before);
  }
  if (env.stopped()) return;
  stalls_end = env.now();
  std::string pattern;
  for (int count : gates_after) pattern += format(" %d", count);
  status().figure(format("12 stalls of %lld to %lld cycles, %lld cycles in all, %d inside a control frame, GATEs from "
                         "each stall's start to the next:%s",
                         (long long)shortest, (long long)longest, (long long)stalled, inside, pattern.c_str()));

  // A grant placed just before the stall ended may lie behind the largest RTT, the lead, the move lead and two bursts
  // of every LLID on the tail, because a moved grant leaves its first place behind. Its entry resolves there, and the
  // LLID's next poll comes one poll interval later.
  int64_t tail_tq = 2 * static_cast<int64_t>(llids) * (config.burst_tq(config.sla[0].max_window) + config.guard_tq);
  int64_t drain_tq = config.disc_rtt_range_tq + config.lead_tq() + MAX_FRAME_CYCLES / CYCLES_PER_TQ + tail_tq;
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
                         "%d of %d LLIDs served, COUNT_GATE_MOVES %u, COUNT_LATE_GATE_DROPS %u",
                         gates - gates_at_end, data_gates - data_at_end, (long long)bound, served, llids,
                         env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES)),
                         env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS))));
  if (served < llids) {
    Cycle last = *std::max_element(last_gate.begin(), last_gate.end());
    fail(format("%d of %d LLIDs got no GATE within %lld cycles of the last stall (LLIDs%s), %d GATEs after it, "
                "the last GATE at cycle %lld",
                llids - served, llids, (long long)bound, missing.c_str(), gates - gates_at_end, (long long)last));
    return;
  }

  // REPORT-driven GATEs flow again within the plain REPORT-to-GATE bound
  env.model.set_latency_limit(300, false);
  env.model.set_service_check(true);
  size_t samples = env.model.latencies().size();
  data_at_end = data_gates;
  env.run(300 * MICROSECOND);
  if (env.stopped()) return;
  require(data_gates - data_at_end >= llids,
          format("only %d REPORT-driven GATEs in 300 us after the drain", data_gates - data_at_end));
  status().figure(format("after the drain: %d REPORT-driven GATEs in 300 us, %zu REPORT-to-GATE samples at most 300 "
                         "cycles, slowest first GATE of an LLID %lld cycles after the stalls",
                         data_gates - data_at_end, env.model.latencies().size() - samples, (long long)slowest));

  // Every GATE a stall made late was moved or dropped, and every drop shows in the LLID's results
  uint32_t moves = env.read(MO_REG_COUNT(MO_COUNT_GATE_MOVES));
  uint32_t cause = env.read(MO_REG_IRQ_CAUSE);
  require(moves > 0, "no GATE was moved although the stalls held GATEs past their latest egress");
  require(cause >> MO_IRQ_GATE_LATE & 1, "IRQ_CAUSE.GATE_LATE is clear after the stalls");
  env.clear_cause(MO_IRQ_GATE_LATE);
  env.model.set_expected_moves(static_cast<int>(moves));
  uint64_t missing_model = env.model.counts().global[MO_COUNT_MISSING_BURSTS];
  uint32_t missing_seen = env.read(MO_REG_COUNT(MO_COUNT_MISSING_BURSTS));
  if (missing_seen != missing_model) env.clear_cause(MO_IRQ_MISSING_BURST);
  env.finish();
  if (env.stopped()) return;

  uint32_t drops = env.read(MO_REG_COUNT(MO_COUNT_LATE_GATE_DROPS));
  missing_seen = env.read(MO_REG_COUNT(MO_COUNT_MISSING_BURSTS));
  int64_t bad_beyond = 0;
  std::string negative;
  for (int llid = 0; llid < llids; llid++) {
    int64_t beyond = static_cast<int64_t>(env.counter_read(static_cast<uint32_t>(llid), MO_STAT_BURSTS_BAD)) -
                     static_cast<int64_t>(env.model.counts().llid[llid][MO_STAT_BURSTS_BAD]);
    if (beyond < 0) negative += format(" LLID %d (%lld)", llid, (long long)beyond);
    bad_beyond += beyond;
  }
  int64_t expected_bad = static_cast<int64_t>(drops) + missing_seen - static_cast<int64_t>(missing_model);
  status().figure(format("COUNT_GATE_MOVES %u, COUNT_LATE_GATE_DROPS %u, STAT_BURSTS_BAD beyond the model %lld, "
                         "COUNT_MISSING_BURSTS %u (model %llu), grants the model retired as dropped %d",
                         moves, drops, (long long)bad_beyond, missing_seen, (unsigned long long)missing_model,
                         env.model.dropped_grants()));
  require(negative.empty(), "STAT_BURSTS_BAD below the model for" + negative);
  require(bad_beyond == expected_bad,
          format("STAT_BURSTS_BAD exceeds the model by %lld over all LLIDs, but COUNT_LATE_GATE_DROPS and the extra "
                 "missing bursts give %lld",
                 (long long)bad_beyond, (long long)expected_bad));
  require(moves >= drops, format("COUNT_LATE_GATE_DROPS %u above COUNT_GATE_MOVES %u with discovery off, although "
                                 "every dropped grant was moved first",
                                 drops, moves));
  traffic_figures(env);
}

// Sixteen idle assured LLIDs at RTTs of 0 to 3,906 cycles polled every 1,024 TQ, with a GATE lead of 64 TQ, while
// the MAC sends data frames back to back, four in five of them 9,600 bytes. Behind such a frame the polls that come
// due fill the small queue and turn late, and each late poll must be moved, also when its move finds the timeline's
// input busy for a cycle. No late GATE is dropped, no entry ends dropped or missing, and every LLID gets its next
// GATE within its poll interval and the waits a moved poll may see.
void jumbo_late_polls(Env& env) {
  OltConfig& config = env.config;
  const int llids = 16;
  default_tables(config, llids);
  for (int index = 0; index < llids; index++) {
    config.llid[index].sla_index = 0;
    config.llid[index].poll_interval = 16;
  }
  config.proc_margin_tq = 128;
  config.gate_lead_tq = 64;
  config.disc_rtt_range_tq = 800;
  config.release_lead_tq = 1596;
  config.cycle_period = 4096u << 8;
  // Within the 800 TQ range: 1.25 km of fiber each way is an RTT of 3,906 cycles
  add_onus(env, llids, 0.0, 1.25);
  if (!start(env)) return;
  Cycle low_rtt = INT64_MAX, high_rtt = 0;
  for (size_t index = 0; index < env.onus.size(); index++) {
    low_rtt = std::min(low_rtt, env.onus[index].rtt_cycles());
    high_rtt = std::max(high_rtt, env.onus[index].rtt_cycles());
  }

  // Polls placed ahead of a REPORT-driven grant may leave after its GATE, and a moved grant leaves its first place
  // behind on the tail. The model sees neither, so it judges neither moves nor the placement, and the test counts
  // the moves itself. With drops allowed the model would retire a grant whose GATE never comes, so the test requires
  // that it retired none. A REPORT-driven GATE still leaves within 300 cycles plus the data frame in flight, and the
  // per-LLID STAT_BURSTS_BAD, which counts dropped and missing entries, must match the model at the end.
  env.model.data_spanning = nullptr;
  env.model.allow_drops(true);
  env.free_global_counter(MO_COUNT_GATE_MOVES);
  env.model.set_latency_limit(300, true);

  // An LLID's next poll is due one poll interval after its last grant, which was sized before its GATE left, or when
  // that grant completes at the start of its burst, if later. From there the sweep reaches the LLID within one pass
  // of 256 visits of 8 cycles, and pauses at most while one data frame holds the small queue full. The poll then
  // waits up to 300 cycles on the path and behind control frames, the data frame in flight, and its move, which is
  // back in its queue 10 cycles later and starts at the next phase 0. A dropped poll instead leaves the LLID without
  // a GATE until a whole poll interval after that poll was sized.
  const Cycle interval = 64 * CYCLES_PER_TQ * static_cast<Cycle>(config.llid[0].poll_interval);
  const Cycle allowance = 256 * 8 + MAX_FRAME_CYCLES + 300 + MAX_FRAME_CYCLES + 10 + CYCLES_PER_TQ;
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
  env.burst_hook = [&](const UpstreamBurst& burst, Cycle now) {
    if (burst.discovery || burst.onu < 0 || burst.llid >= NUM_LLIDS) return;
    due[burst.llid] = std::max(last_gate[burst.llid] + interval, now);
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
    if (message.bitmap == 0 && message.force_report == 0xFF && message.length_tq == config.burst_tq(0)) polls[llid]++;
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
    Onu& onu = env.onus[static_cast<size_t>(env.rng.range(0, llids - 1))];
    // Whole words with their gap, so that a grant of the reported bytes carries every frame and the LLID turns idle
    onu.add_frames(static_cast<int>(env.rng.range(0, NUM_QUEUES - 1)), 4 * static_cast<int>(env.rng.range(16, 379)),
                   static_cast<int>(env.rng.range(1, 4)));
    reported++;
    next_data = now + env.rng.range(500, 3000);
  };
  // Late polls were dropped on the old rule from about 100 us into the traffic, a few times per 2 ms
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
  status().figure(format("%d ONUs at RTTs of %lld to %lld cycles, traffic from cycle %lld to %lld: %d data frames of "
                         "9,600 bytes and %d shorter, %d upstream frame batches, %d 9,600-byte frames followed by 4 "
                         "or more GATEs",
                         llids, (long long)low_rtt, (long long)high_rtt, (long long)begin, (long long)env.now(),
                         jumbos, others, reported, held_frames));
  status().figure(format("COUNT_GATE_MOVES %u, COUNT_LATE_GATE_DROPS %u, %d GATEs, %d polls (at least %d per LLID), "
                         "longest wait from a due poll to the LLID's GATE %lld cycles (LLID %d), allowed %lld",
                         moves, drops, gates, sent, least, (long long)worst_wait, worst_llid, (long long)allowance));
  require(drops == 0, format("COUNT_LATE_GATE_DROPS is %u with discovery off: late GATEs were dropped instead of "
                             "moved (%u moves)",
                             drops, moves));
  require(late == 0, format("%s, %d waits over", first_late.c_str(), late));
  require(env.model.dropped_grants() == 0,
          format("the model retired %d REPORT-driven grants whose GATE never came", env.model.dropped_grants()));
  require(moves > 0, "no GATE was moved, so no data frame held a poll past its latest egress");
  require(held_frames > 0, "no 9,600-byte frame was followed by 4 GATEs, so none held the small queue full");
  if (env.stopped()) return;

  // The model takes the moves counted, so that IRQ_CAUSE.GATE_LATE is expected set
  for (uint32_t move = 0; move < moves; move++) env.model.count(MO_COUNT_GATE_MOVES);
  env.finish();
  latency_figures(env);
  traffic_figures(env);
}

}  // namespace

const std::vector<TestCase>& release_test_cases() {
  static const std::vector<TestCase> cases = {
      {"ds_stall_long", 4000000, ds_stall_long},
      {"moved_gate_one_frame", 4000000, moved_gate_one_frame},
      {"jumbo_late_polls", 8000000, jumbo_late_polls},
      {"jumbo_late_polls_near", 8000000, jumbo_late_polls},
  };
  return cases;
}

}  // namespace tb
