#include "env.h"

#include <algorithm>

#include "crc32.h"

namespace tb {

Env::Env(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles)
    : EnvBase(context, seed, watchdog_cycles), onus(config, rng, us_source), model(config) {
  us_sink.on_frame([this](const UpstreamFrame& frame) {
    model.on_upstream_frame(frame, now_);
    if (upstream_hook) upstream_hook(frame);
  });
  us_sink.on_burst([this](const ReceiverBurst& burst) { model.on_receiver_burst(burst); });
  us_source.on_burst_start([this](const UpstreamBurst& burst, Cycle now) {
    model.on_burst_start(burst, now);
    if (burst_hook) burst_hook(burst, now);
  });
  model.rtt_of_mac = [this](uint64_t mac) -> int64_t {
    Onu* onu = onus.by_mac(mac);
    return onu ? onu->rtt_cycles() : 0;
  };
  model.data_blocking = [this](Cycle from, Cycle to) { return data_blocking(from, to); };
  model.expect_strobe = [this](Cycle cycle) { us_source.expect_strobe(cycle); };
  model.data_spanning = [this](Cycle from, Cycle to) {
    for (const auto& span : data_spans_)
      if (span.first < from && span.second >= to) return true;
    return false;
  };
}

void Env::tick_models() {
  onus.tick(now_);
  if (anchored_) model.tick(now_);
}

void Env::reset_models() {
  model.finish(now_);
  onus.reset();
  model.reset();
  for (auto& base : cause_base_) base = 0;
  for (auto& either : cause_either_) either = false;
}

void Env::write_registers() {
  write_common_registers(config);
  write(MO_REG_IRQ_MASK, config.irq_mask);

  // Read back what the timeline and the monitor depend on
  struct Check {
    uint32_t address;
    uint32_t value;
  } checks[] = {
      {MO_REG_BURST_OVERHEAD, burst_overhead_word(config)},
      {MO_REG_PROC_MARGIN, config.proc_margin_tq},
      {MO_REG_GATE_LEAD, config.gate_lead_tq},
      {MO_REG_CODING_MULT, config.coding_mult},
      {MO_REG_BRX_LEAD, config.brx_lead_cycles},
      {MO_REG_IRQ_MASK, config.irq_mask},
  };
  for (const auto& check : checks) {
    uint32_t value = read(check.address);
    if (value != check.value)
      fail(format("register 0x%03x reads 0x%08x after writing 0x%08x", check.address, value, check.value));
  }
}

// Up to one service cycle to the boundary and two more for the release walker
// to reach the first period the placement walker had not started, plus the
// tail's distance beyond now + release lead, one more service cycle for the
// tail to grow before the boundary, and the refresh
Cycle Env::swap_limit() const {
  Cycle period = CYCLES_PER_TQ * (static_cast<Cycle>(config.cycle_period) >> 8);
  int64_t horizon = olt_time(now_) + CYCLES_PER_TQ * static_cast<int64_t>(config.release_lead_tq);
  int64_t beyond = std::max<int64_t>(model.tail() - horizon, 0);
  return 4 * period + beyond + 20000;
}

bool Env::bring_up(bool discovery) {
  std::string violation = config.enable_violation();
  if (!violation.empty()) {
    fail("the test configuration would be refused at enable: " + violation);
    return false;
  }
  if (!wait_init()) return false;
  write_registers();
  write_tables();
  if (!swap_tables()) return false;

  // The new shadow bank is refreshed from the active one
  uint32_t words[MO_TABLE_DATA_WORDS] = {};
  uint32_t written[MO_TABLE_DATA_WORDS];
  int probe = std::max(0, config.configured_llids - 1);
  pack_llid(config.llid[probe], written);
  table_read(MO_TABLE_LLID, static_cast<uint32_t>(probe), words, 2);
  if (words[0] != written[0] || words[1] != written[1])
    fail(format("LLID table entry %d reads %08x %08x after the swap, written %08x %08x", probe, words[0], words[1],
                written[0], written[1]));

  load_time();
  enable(discovery);
  uint32_t state = read(MO_REG_STATUS);
  if (state & MO_FIELD_MASK(MO_STATUS_CONFIG_ERROR)) fail("STATUS.CONFIG_ERROR set after enabling the scheduler");
  if (read(MO_REG_CTRL) != control_word(discovery))
    fail("CTRL does not read back as written, the scheduler refused to start");
  return !stopped();
}

bool Env::register_onus(Cycle timeout) {
  for (size_t index = 0; index < onus.size(); index++) onus[index].set_discovery(true);
  bool done = run_until([&] { return onus.all_active() && model.active_llids() == static_cast<int>(onus.size()); },
                        timeout, format("%zu ONUs to register", onus.size()));
  return done;
}

bool Env::quiesce() {
  model.set_service_check(false);
  for (size_t index = 0; index < onus.size(); index++) {
    onus[index].set_load(0);
    onus[index].flush_queues();
    onus[index].set_discovery(false);
  }
  ds_source.set_mode(MacDownstreamSource::Mode::OFF);
  enable(false);

  // Idle LLIDs are then polled so rarely that nothing moves while counters are read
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
        if (control_frames_ != last_gates || !model.quiet(now_) || us_source.pending() || ds_source.busy()) {
          last_gates = control_frames_;
          quiet_since = now_;
        }
        return now_ - quiet_since > 6000;
      },
      400000, "the OLT to go quiet");
}

void Env::check_counters() {
  static const char* global_names[] = {
      "DROP_FCS",     "DROP_LENGTH",      "DROP_TRUNCATED", "DROP_OPCODE",   "DROP_FIELDS",        "DROP_LLID",
      "UNREGISTERED", "REQ_OUTSIDE_WINDOW", "REGISTER_REFUSALS", "COLLISIONS", "ROGUE_BURSTS",       "STALE_BURSTS",
      "GATE_MOVES",   "FIXED_GATE_DROPS", "DRIFT_ALARMS",   "DEREGISTRATIONS", "REGISTRATIONS",    "MISSING_BURSTS",
      "DAMAGED_FIXED", "STALE_MPCPDUS",    "LATE_GATE_DROPS", "STALE_CANCELS"};
  static const char* llid_names[] = {"RX_FRAMES",   "RX_BYTES",  "RX_MPCPDUS",  "TX_GATES",
                                     "GRANT_BYTES", "BURSTS_OK", "BURSTS_BAD", "ERRORS"};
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
    uint32_t expected = static_cast<uint32_t>(counts.global[index]);
    if (value != expected && !free_global(static_cast<int>(index))) {
      if (wrong++ < 4) mismatches += format(" %s=%u (model %u)", global_names[index], value, expected);
    }
  }
  for (int llid = 0; llid < config.configured_llids && !stopped(); llid++) {
    for (uint32_t counter = 0; counter < 8; counter++) {
      if (free_llid(static_cast<int>(counter))) continue;
      uint32_t value = counter_read(static_cast<uint32_t>(llid), counter);
      uint32_t expected = static_cast<uint32_t>(counts.llid[llid][counter]);
      uint32_t optional = static_cast<uint32_t>(counts.llid_optional[llid][counter]);
      if (value != expected && (optional == 0 || value != expected + optional)) {
        if (wrong++ < 4) mismatches += format(" LLID %d %s=%u (model %u)", llid, llid_names[counter], value, expected);
      }
    }
  }
  if (wrong) fail(format("%d counters differ from the model:%s", wrong, mismatches.c_str()));
}

uint64_t Env::cause_events(uint32_t bit) const {
  const ModelCounts& counts = model.counts();
  uint64_t drops = 0;
  for (int reason = 0; reason < NUM_DROP_REASONS; reason++) drops += counts.global[reason];
  switch (bit) {
    case MO_IRQ_ROGUE_BURST: return counts.global[MO_COUNT_ROGUE_BURSTS];
    case MO_IRQ_DRIFT: return counts.global[MO_COUNT_DRIFT_ALARMS];
    case MO_IRQ_MISSING_BURST: return counts.global[MO_COUNT_MISSING_BURSTS];
    case MO_IRQ_EARLY_LATE: return static_cast<uint64_t>(model.early_late());
    case MO_IRQ_DEREGISTERED: return counts.global[MO_COUNT_DEREGISTRATIONS];
    case MO_IRQ_REGISTERED: return counts.global[MO_COUNT_REGISTRATIONS];
    case MO_IRQ_COLLISION: return counts.global[MO_COUNT_COLLISIONS];
    case MO_IRQ_MALFORMED: return drops;
    case MO_IRQ_GATE_LATE: return counts.global[MO_COUNT_GATE_MOVES] + counts.global[MO_COUNT_FIXED_GATE_DROPS];
    case MO_IRQ_STALE_BURST: return counts.global[MO_COUNT_STALE_BURSTS];
    default: return 0;
  }
}

void Env::clear_cause(uint32_t bit) {
  write(MO_REG_IRQ_CAUSE, 1u << bit);
  cause_base_[bit] = cause_events(bit);
  cause_either_[bit] = false;
}

void Env::settle_cause(uint32_t bit, uint64_t base, bool either) {
  cause_base_[bit] = base;
  cause_either_[bit] = either;
}

void Env::check_interrupts() {
  static const uint32_t checked[] = {MO_IRQ_ROGUE_BURST, MO_IRQ_DRIFT,     MO_IRQ_MISSING_BURST, MO_IRQ_EARLY_LATE,
                                     MO_IRQ_DEREGISTERED, MO_IRQ_REGISTERED, MO_IRQ_CONFIG_ERROR, MO_IRQ_COLLISION,
                                     MO_IRQ_MALFORMED,   MO_IRQ_GATE_LATE,  MO_IRQ_STALE_BURST};
  struct Cause {
    uint32_t bit;
    bool expected;
  };
  std::vector<Cause> causes;
  for (uint32_t bit : checked) causes.push_back({bit, cause_events(bit) > cause_base_[bit]});
  uint32_t cause = read(MO_REG_IRQ_CAUSE);
  for (const auto& item : causes) {
    bool set = cause >> item.bit & 1;
    if (cause_either_[item.bit] && cause_events(item.bit) == cause_base_[item.bit]) continue;
    if (set != item.expected)
      fail(format("IRQ_CAUSE bit %u is %d, the model expects %d (cause 0x%03x)", item.bit, set, item.expected, cause));
  }
  run(4);
  bool line = (cause & config.irq_mask) != 0;
  if (irq.level() != line) fail(format("irq_o is %d with cause 0x%03x and mask 0x%03x", irq.level(), cause, config.irq_mask));

  write(MO_REG_IRQ_CAUSE, cause);
  uint32_t after = read(MO_REG_IRQ_CAUSE);
  if (after != 0) fail(format("IRQ_CAUSE reads 0x%03x after clearing 0x%03x on a quiet OLT", after, cause));
  run(4);
  if (irq.level()) fail("irq_o still high after every cause was cleared");
}

void Env::finish() {
  if (stopped()) return;
  if (!quiesce()) return;
  if (ds_source.outstanding())
    fail(format("%zu data frames the MAC sent never reached ds_out", ds_source.outstanding()));
  model.finish(now_);
  check_counters();
  check_interrupts();
}

// Downstream control frames

void Env::on_control_frame(const DownstreamFrame& frame, const DownstreamMpcp& message) {
  model.on_downstream(frame, message, now_);
  onus.deliver(frame, message, (now_ + offset_) / CYCLES_PER_TQ);
}

}  // namespace tb
