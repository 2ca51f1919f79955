#include "ofdma_env.h"

#include <algorithm>

namespace tb {

OfdmaEnv::OfdmaEnv(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles)
    : EnvBase(context, seed, watchdog_cycles),
      upstream(config, us_source),
      onus(config, rng, upstream),
      model(config) {
  // +trace prints every GATE, member and burst start on stderr, in OLT cycles
  trace_ = context->commandArgsPlusMatch("trace")[0] != 0;

  us_sink.on_frame([this](const UpstreamFrame& frame) {
    if (trace_ && frame.type.mpcpdu && frame.bytes.size() > OFS_TIMESTAMP + 3)
      fprintf(stderr, "%lld MPCPDU opcode %04x LLID %d at us_in %lld, timestamp %08x\n", (long long)(now_ + offset_),
              frame.type.opcode, frame.llid, (long long)(frame.sof_cycle + offset_), get32(frame.bytes, OFS_TIMESTAMP));
    model.on_upstream_frame(frame, now_);
    if (upstream_hook) upstream_hook(frame);
  });
  us_sink.on_burst([this](const ReceiverBurst& burst) { model.on_receiver_burst(burst); });
  us_source.on_burst_start([this](const UpstreamBurst& burst, Cycle now) {
    if (trace_)
      fprintf(stderr, "%lld burst start ONU %d, arrival %lld\n", (long long)(now + offset_), burst.onu,
              (long long)(now + offset_ - PCS_RX_LATENCY_CYCLES));
    if (burst.onu == FRAME_BURST) model.on_frame_start(now);
    if (burst_hook) burst_hook(burst, now);
  });
  upstream.on_frame = [this](const ReceivedFrame& frame) {
    if (trace_)
      for (const auto& member : frame.members)
        fprintf(stderr, "%lld member ONU %d LLID %d, S %lld, arrival %lld, blocks %d to %d, %zu frames\n",
                (long long)(now_ + offset_), member.onu, member.llid, (long long)member.start_tq,
                (long long)(member.arrival + offset_), member.block_first, member.block_last, member.frames.size());
    model.on_received_frame(frame);
  };
  model.rtt_of_mac = [this](uint64_t mac) -> int64_t {
    OfdmaOnu* onu = onus.by_mac(mac);
    return onu ? onu->rtt_cycles() : 0;
  };
  model.data_blocking = [this](Cycle from, Cycle to) { return data_blocking(from, to); };
  model.expect_strobe = [this](Cycle cycle) { us_source.expect_strobe(cycle); };
}

void OfdmaEnv::tick_models() {
  onus.tick(now_);
  upstream.tick(now_);
  if (anchored_) model.tick(now_);
}

void OfdmaEnv::reset_models() {
  upstream.clear();
  onus.reset();
  model.reset();
}

// Bring-up

bool OfdmaEnv::check_build() {
  uint32_t info = read(MO_REG_INFO);
  if (MO_FIELD_GET(MO_INFO_VARIANT, info) != 1 || MO_FIELD_GET(MO_INFO_NUM_LLIDS, info) != NUM_LLIDS) {
    fail(format("INFO reads 0x%08x, so the model is not the OFDMA build with %d LLIDs", info, NUM_LLIDS));
    return false;
  }
  return true;
}

// Three service cycles and the refresh, and a tail beyond now + release lead delays the calendar hand-over by its
// distance
Cycle OfdmaEnv::swap_limit() const {
  Cycle limit = CYCLES_PER_TQ * (static_cast<Cycle>(config.cycle_period) >> 8) * 3 + 20000;
  if (anchored_ && model.tail() != INT64_MIN) {
    int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(config.release_lead_tq);
    limit += std::max<int64_t>(0, model.tail() - (now_ + offset_ + lead));
  }
  return limit;
}

bool OfdmaEnv::bring_up(bool discovery, const std::function<void()>& extra_tables) {
  std::string violation = config.ofdma_violation();
  if (!violation.empty()) {
    fail("the test configuration would be refused at enable: " + violation);
    return false;
  }
  if (!wait_init()) return false;
  if (!check_build()) return false;

  write_common_registers(config);
  write(MO_REG_OFDMA_SYMBOL, config.symbol_tq);
  write(MO_REG_OFDMA_BLOCK_RECIP, config.block_recip);
  write(MO_REG_EQ_MARGIN, config.eq_margin_tq);
  write(MO_REG_OFDMA_FRAME, config.frame_symbols);
  write(MO_REG_IRQ_MASK, config.irq_mask);
  struct Check {
    uint32_t address;
    uint32_t value;
  } checks[] = {{MO_REG_PROC_MARGIN, config.proc_margin_tq}, {MO_REG_GATE_LEAD, config.gate_lead_tq},
                {MO_REG_OFDMA_SYMBOL, config.symbol_tq},     {MO_REG_OFDMA_BLOCK_RECIP, config.block_recip},
                {MO_REG_EQ_MARGIN, config.eq_margin_tq},     {MO_REG_OFDMA_FRAME, config.frame_symbols}};
  for (const auto& check : checks) {
    uint32_t value = read(check.address);
    if (value != check.value)
      fail(format("register 0x%03x reads 0x%08x after writing 0x%08x", check.address, value, check.value));
  }

  write_table_entries(config);
  if (extra_tables) extra_tables();
  if (!swap_tables()) return false;

  load_clock(config.time_load);
  loaded_at_ = now_;
  enable(discovery);
  if (read(MO_REG_STATUS) & MO_FIELD_MASK(MO_STATUS_CONFIG_ERROR))
    fail("STATUS.CONFIG_ERROR set after enabling the scheduler");
  if (read(MO_REG_CTRL) != control_word(discovery)) fail("CTRL does not read back as written, the scheduler refused to start");
  return !stopped();
}

bool OfdmaEnv::register_onus(Cycle timeout) {
  for (size_t index = 0; index < onus.size(); index++) onus[index].set_discovery(true);
  return run_until([&] { return onus.all_active() && model.active_llids() == static_cast<int>(onus.size()); },
                   timeout, format("%zu ONUs to register", onus.size()));
}

// Wind-down and the end checks

bool OfdmaEnv::quiesce() {
  model.set_service_check(false);
  for (size_t index = 0; index < onus.size(); index++) {
    onus[index].set_load(0, now_);
    onus[index].flush_queues();
    onus[index].set_discovery(false);
  }
  ds_source.set_mode(MacDownstreamSource::Mode::OFF);
  enable(false);
  for (int index = 0; index < config.configured_llids; index++) {
    LlidEntry entry = config.llid[index];
    entry.poll_interval = 0xFFFE;
    entry.service_interval = 0xFFFF;
    uint32_t words[MO_TABLE_DATA_WORDS];
    pack_llid(entry, words);
    table_write(MO_TABLE_LLID, static_cast<uint32_t>(index), words, 2);
  }
  if (!swap_tables()) return false;

  Cycle quiet_since = now_;
  int last_gates = control_frames_;
  return run_until(
      [&] {
        if (control_frames_ != last_gates || !model.quiet() || us_source.pending() || upstream.pending() ||
            ds_source.busy()) {
          last_gates = control_frames_;
          quiet_since = now_;
        }
        return now_ - quiet_since > 6000;
      },
      400000, "the OLT to go quiet");
}

void OfdmaEnv::check_counters() {
  const ModelCounts& counts = model.counts();
  std::string mismatches;
  int wrong = 0;
  auto free_global = [&](int counter) {
    return std::find(free_globals_.begin(), free_globals_.end(), counter) != free_globals_.end();
  };
  auto free_llid = [&](int counter) {
    return std::find(free_llid_counters_.begin(), free_llid_counters_.end(), counter) != free_llid_counters_.end();
  };
  for (uint32_t index = 0; index < MO_NUM_GLOBAL_COUNTERS && !stopped(); index++) {
    uint32_t value = read(MO_REG_COUNT(index));
    if (free_global(static_cast<int>(index))) {
      status().figure(format("global counter %u reads %u, not predicted by the model", index, value));
      continue;
    }
    if (value != static_cast<uint32_t>(counts.global[index]) && wrong++ < 4)
      mismatches += format(" COUNT%u=%u (model %llu)", index, value, (unsigned long long)counts.global[index]);
  }
  for (int llid = 0; llid < config.configured_llids && !stopped(); llid++) {
    if (model.waits(llid).count == 0 && counts.llid[llid][MO_STAT_RX_MPCPDUS] == 0) continue;
    for (uint32_t counter = 0; counter < 8; counter++) {
      if (free_llid(static_cast<int>(counter))) continue;
      uint32_t value = counter_read(static_cast<uint32_t>(llid), counter);
      uint32_t expected = static_cast<uint32_t>(counts.llid[llid][counter]);
      if (value != expected && wrong++ < 4)
        mismatches += format(" LLID %d counter %u=%u (model %u)", llid, counter, value, expected);
    }
  }
  if (wrong) fail(format("%d counters differ from the model:%s", wrong, mismatches.c_str()));
}

void OfdmaEnv::check_interrupts() {
  const ModelCounts& counts = model.counts();
  uint32_t expected = 0;
  if (counts.global[MO_COUNT_REGISTRATIONS]) expected |= 1u << MO_IRQ_REGISTERED;
  if (counts.global[MO_COUNT_COLLISIONS]) expected |= 1u << MO_IRQ_COLLISION;
  if (counts.global[MO_COUNT_MISSING_BURSTS]) expected |= 1u << MO_IRQ_MISSING_BURST;
  if (model.early_late()) expected |= 1u << MO_IRQ_EARLY_LATE;
  for (int reason = 0; reason < NUM_DROP_REASONS; reason++)
    if (counts.global[reason]) expected |= 1u << MO_IRQ_MALFORMED;
  const struct {
    int counter, cause;
  } causes[] = {{MO_COUNT_ROGUE_BURSTS, MO_IRQ_ROGUE_BURST},     {MO_COUNT_STALE_BURSTS, MO_IRQ_STALE_BURST},
                {MO_COUNT_DEREGISTRATIONS, MO_IRQ_DEREGISTERED}, {MO_COUNT_DRIFT_ALARMS, MO_IRQ_DRIFT},
                {MO_COUNT_GATE_MOVES, MO_IRQ_GATE_LATE},         {MO_COUNT_LATE_GATE_DROPS, MO_IRQ_GATE_LATE},
                {MO_COUNT_FIXED_GATE_DROPS, MO_IRQ_GATE_LATE}};
  for (const auto& item : causes)
    if (counts.global[item.counter]) expected |= 1u << item.cause;
  uint32_t loose = 1u << MO_IRQ_POOL_EMPTY;
  for (int counter : free_globals_)
    if (counter == MO_COUNT_GATE_MOVES || counter == MO_COUNT_LATE_GATE_DROPS) loose |= 1u << MO_IRQ_GATE_LATE;
  for (int counter : free_globals_)
    if (counter == MO_COUNT_MISSING_BURSTS) loose |= 1u << MO_IRQ_MISSING_BURST;
  uint32_t cause = read(MO_REG_IRQ_CAUSE);
  if ((cause & ~loose) != (expected & ~loose))
    fail(format("IRQ_CAUSE reads 0x%03x, the model expects 0x%03x (bits 0x%03x either way)", cause, expected, loose));
  run(4);
  bool line = (cause & config.irq_mask) != 0;
  if (irq.level() != line) fail(format("irq_o is %d with cause 0x%03x and mask 0x%03x", irq.level(), cause, config.irq_mask));
  write(MO_REG_IRQ_CAUSE, cause);
  run(4);
  if (irq.level()) fail("irq_o still high after every cause was cleared");
}

void OfdmaEnv::finish() {
  if (stopped()) return;
  if (!quiesce()) return;
  if (ds_source.outstanding())
    fail(format("%zu data frames the MAC sent never reached ds_out", ds_source.outstanding()));
  model.finish(now_);
  check_counters();
  check_interrupts();
}

// Downstream control frames

void OfdmaEnv::on_control_frame(const DownstreamFrame& frame, const DownstreamMpcp& message) {
  if (trace_) trace_gate(frame, message);
  model.on_downstream(frame, message, now_);
  onus.deliver(frame, message, (now_ + offset_) / CYCLES_PER_TQ);
}

void OfdmaEnv::trace_gate(const DownstreamFrame& frame, const DownstreamMpcp& message) {
  int64_t egress = frame.sof_cycle + offset_;
  if (message.opcode != OPCODE_GATE || message.discovery()) {
    fprintf(stderr, "%lld control opcode %04x LLID %04x, timestamp %08x, start %08x\n", (long long)egress,
            message.opcode, frame.llid, message.timestamp, message.start);
    return;
  }
  int32_t wait = static_cast<int32_t>(message.start);
  fprintf(stderr, "%lld GATE LLID %d epoch %d, SC-INI %d SC-FIN %d, grant %d TQ, timestamp %08x, wait %d, target %08x\n",
          (long long)egress, frame.llid, message.epoch, frame.bytes[48], frame.bytes[49], message.length_tq,
          message.timestamp, wait, message.timestamp + static_cast<uint32_t>(wait));
}

}  // namespace tb
