#include "env.h"

#include <algorithm>

#include "crc32.h"

namespace tb {

void pack_llid(const LlidEntry& entry, uint32_t words[MO_TABLE_DATA_WORDS]) {
  for (unsigned word = 0; word < MO_TABLE_DATA_WORDS; word++) words[word] = 0;
  mo_entry_set(words, MO_LLID_SLA_INDEX_LSB, MO_LLID_SLA_INDEX_WIDTH, entry.sla_index);
  mo_entry_set(words, MO_LLID_FORCE_REPORT_LSB, MO_LLID_FORCE_REPORT_WIDTH, entry.force_report);
  mo_entry_set(words, MO_LLID_POLL_INTERVAL_LSB, MO_LLID_POLL_INTERVAL_WIDTH, entry.poll_interval);
  mo_entry_set(words, MO_LLID_SERVICE_INTERVAL_LSB, MO_LLID_SERVICE_INTERVAL_WIDTH, entry.service_interval);
  mo_entry_set(words, MO_LLID_ENABLE_LSB, MO_LLID_ENABLE_WIDTH, entry.enable);
}

void pack_sla(const SlaEntry& entry, uint32_t words[MO_TABLE_DATA_WORDS]) {
  for (unsigned word = 0; word < MO_TABLE_DATA_WORDS; word++) words[word] = 0;
  mo_entry_set(words, MO_SLA_MAX_WINDOW_LSB, MO_SLA_MAX_WINDOW_WIDTH, entry.max_window);
  mo_entry_set(words, MO_SLA_CIR_RATE_LSB, MO_SLA_CIR_RATE_WIDTH, entry.cir_rate);
  mo_entry_set(words, MO_SLA_PIR_RATE_LSB, MO_SLA_PIR_RATE_WIDTH, entry.pir_rate);
  mo_entry_set(words, MO_SLA_CIR_DEPTH_LSB, MO_SLA_CIR_DEPTH_WIDTH, entry.cir_depth);
  mo_entry_set(words, MO_SLA_PIR_DEPTH_LSB, MO_SLA_PIR_DEPTH_WIDTH, entry.pir_depth);
  mo_entry_set(words, MO_SLA_EXCESS_CAP_LSB, MO_SLA_EXCESS_CAP_WIDTH, entry.excess_cap);
  mo_entry_set(words, MO_SLA_CLASS_LSB, MO_SLA_CLASS_WIDTH, entry.sla_class);
}

namespace {

uint32_t burst_overhead(const OltConfig& config) {
  return MO_FIELD_SET(MO_BURST_OVERHEAD_LASER_ON, config.laser_on_tq) |
         MO_FIELD_SET(MO_BURST_OVERHEAD_LASER_OFF, config.laser_off_tq) |
         MO_FIELD_SET(MO_BURST_OVERHEAD_SYNC, config.sync_tq) | MO_FIELD_SET(MO_BURST_OVERHEAD_GUARD, config.guard_tq);
}

uint32_t control(bool discovery) {
  return MO_FIELD_SET(MO_CTRL_SCHED_ENABLE, 1) | MO_FIELD_SET(MO_CTRL_DISCOVERY_ENABLE, discovery ? 1 : 0);
}

}  // namespace

Env::Env(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles)
    : rng(seed),
      top(new Vmo_top(context)),
      ds_sink(rng),
      ds_source(rng),
      us_source(rng),
      axi(rng),
      onus(config, rng, us_source),
      model(config),
      context_(context),
      watchdog_(watchdog_cycles) {
  ds_sink.on_frame([this](const DownstreamFrame& frame) { on_downstream_frame(frame); });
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

  // Power-on: reset asserted by a falling edge, as the asynchronous flops expect
  top->clk_i = 0;
  top->rst_ni = 1;
  top->ds_in_valid_i = 0;
  top->us_in_valid_i = 0;
  top->us_burst_start_i = 0;
  top->us_burst_end_i = 0;
  top->ds_out_ready_i = 0;
  top->eval();
  top->rst_ni = 0;
  top->eval();
  if (context_->gotError()) fail("RTL assertion or $error at power-on");
}

Env::~Env() { top->final(); }

// Clock

void Env::step() {
  if (stopped()) return;
  top->rst_ni = !in_reset_;

  ds_sink.drive(top.get());
  ds_source.drive(top.get());
  us_source.drive(top.get(), now_);
  axi.drive(top.get());

  top->clk_i = 0;
  top->eval();

  // In the first cycle of power-on a flop that started at its reset value never saw a reset edge, so
  // its state is only defined from the first clock edge on
  bool settling = now_ == 0;
  if (in_reset_) {
    bool ready = top->ds_in_ready_o || top->s_axil_awready_o || top->s_axil_wready_o || top->s_axil_arready_o;
    if (!settling && ready)
      fail(format("ready high in reset at cycle %lld (ds_in %d, awready %d, wready %d, arready %d)", (long long)now_,
                  top->ds_in_ready_o, top->s_axil_awready_o, top->s_axil_wready_o, top->s_axil_arready_o));
  } else {
    ds_source.sample(top.get(), now_);
    ds_sink.sample(top.get(), now_);
    us_sink.sample(top.get(), now_);
    us_source.sample(top.get(), now_);
    axi.sample(top.get(), now_);
    irq.sample(top.get());
  }

  top->clk_i = 1;
  top->eval();
  if (settling && context_->gotError()) {
    context_->gotError(false);
    context_->gotFinish(false);
    context_->errorCount(0);
  }
  if (context_->gotError()) fail(format("RTL assertion or $error at cycle %lld", (long long)now_));
  now_++;

  if (!in_reset_) {
    onus.tick(now_);
    if (anchored_) model.tick(now_);
  }
  if (now_ > watchdog_) fail(format("watchdog: test still running at cycle %lld", (long long)now_));
}

void Env::run(Cycle cycles) {
  Cycle end = now_ + cycles;
  while (now_ < end && !stopped()) step();
}

bool Env::run_until(const std::function<bool()>& done, Cycle timeout, const std::string& what) {
  Cycle end = now_ + timeout;
  while (!stopped()) {
    if (done()) return true;
    if (now_ >= end) {
      fail(format("timed out after %lld cycles waiting for %s", (long long)timeout, what.c_str()));
      return false;
    }
    step();
  }
  return false;
}

void Env::reset(int cycles, const std::function<void()>& first_cycle) {
  model.finish(now_);
  in_reset_ = true;
  ds_sink.clear();
  ds_source.clear();
  us_source.clear();
  us_sink.clear();
  axi.clear();
  irq.clear();
  onus.reset();
  model.reset();
  anchored_ = false;
  estimate_valid_ = false;
  data_spans_.clear();
  for (auto& base : cause_base_) base = 0;
  for (auto& either : cause_either_) either = false;
  for (int cycle = 0; cycle < cycles && !stopped(); cycle++) step();
  in_reset_ = false;
  if (first_cycle) first_cycle();
}

// Software access

uint32_t Env::read(uint32_t address, int expect_response) {
  auto transfer = axi.read(address, now_);
  run_until([&] { return transfer->done; }, 2000, format("AXI read of 0x%03x", address));
  if (transfer->done && transfer->response != expect_response)
    fail(format("AXI read of 0x%03x answered %d, expected %d", address, transfer->response, expect_response));
  return transfer->read_data;
}

void Env::write(uint32_t address, uint32_t data, int expect_response) {
  auto transfer = axi.write(address, data, now_);
  run_until([&] { return transfer->done; }, 2000, format("AXI write of 0x%03x", address));
  if (transfer->done && transfer->response != expect_response)
    fail(format("AXI write of 0x%03x answered %d, expected %d", address, transfer->response, expect_response));
}

void Env::table_write(uint32_t select, uint32_t index, const uint32_t* words, int count) {
  for (int word = 0; word < count; word++) write(MO_REG_TABLE_DATA(word), words[word]);
  write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_WRITE, 1) |
                               MO_FIELD_SET(MO_TABLE_CTRL_SELECT, select) | MO_FIELD_SET(MO_TABLE_CTRL_INDEX, index));
  for (int poll = 0; poll < 200000 && !stopped(); poll++)
    if (!MO_FIELD_GET(MO_TABLE_CTRL_GO, read(MO_REG_TABLE_CTRL))) return;
  fail(format("table write to select %u index %u never finished", select, index));
}

void Env::table_read(uint32_t select, uint32_t index, uint32_t* words, int count) {
  write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_SELECT, select) |
                               MO_FIELD_SET(MO_TABLE_CTRL_INDEX, index));
  bool done = false;
  for (int poll = 0; poll < 200000 && !stopped() && !done; poll++)
    done = !MO_FIELD_GET(MO_TABLE_CTRL_GO, read(MO_REG_TABLE_CTRL));
  if (!done) fail(format("table read of select %u index %u never finished", select, index));
  for (int word = 0; word < count; word++) words[word] = read(MO_REG_TABLE_DATA(word));
}

uint32_t Env::counter_read(uint32_t llid, uint32_t counter) {
  write(MO_REG_STAT_CTRL, MO_FIELD_SET(MO_STAT_CTRL_GO, 1) | MO_FIELD_SET(MO_STAT_CTRL_COUNTER, counter) |
                              MO_FIELD_SET(MO_STAT_CTRL_LLID, llid));
  for (int poll = 0; poll < 1000 && !stopped(); poll++)
    if (!MO_FIELD_GET(MO_STAT_CTRL_GO, read(MO_REG_STAT_CTRL))) return read(MO_REG_STAT_DATA);
  fail(format("counter read of LLID %u counter %u never finished", llid, counter));
  return 0;
}

// Bring-up

bool Env::wait_init() {
  for (int poll = 0; poll < 400 && !stopped(); poll++) {
    if (read(MO_REG_STATUS) & MO_FIELD_MASK(MO_STATUS_INIT_DONE)) return true;
    run(20);
  }
  fail("STATUS.INIT_DONE never set after reset");
  return false;
}

void Env::write_registers() {
  write(MO_REG_CYCLE_PERIOD, config.cycle_period);
  write(MO_REG_BURST_OVERHEAD, burst_overhead(config));
  write(MO_REG_PROC_MARGIN, config.proc_margin_tq);
  write(MO_REG_GATE_LEAD, config.gate_lead_tq);
  write(MO_REG_CODING_MULT, config.coding_mult);
  write(MO_REG_RELEASE_LEAD, config.release_lead_tq);
  write(MO_REG_MIN_GRANT, config.min_grant_bytes);
  write(MO_REG_BRX_LEAD, config.brx_lead_cycles);
  write(MO_REG_ON_TIME_TOL, config.on_time_tol_cycles);
  write(MO_REG_EARLY_WINDOW, config.early_window_cycles);
  write(MO_REG_LATE_WINDOW, config.late_window_cycles);
  write(MO_REG_DRIFT_THRESHOLD, config.drift_threshold_cycles);
  write(MO_REG_DISC_PERIOD, config.disc_period_tq);
  write(MO_REG_DISC_RTT_RANGE, config.disc_rtt_range_tq);
  write(MO_REG_DISC_RANDOM, MO_FIELD_SET(MO_DISC_RANDOM_BASE, config.disc_random_base_tq) |
                                      MO_FIELD_SET(MO_DISC_RANDOM_MAX_EXPONENT, config.disc_max_exponent));
  write(MO_REG_DISC_REQ_LENGTH, config.disc_req_length_tq);
  write(MO_REG_WATCHDOG_TIMEOUT, config.watchdog_timeout_tq);
  write(MO_REG_ACK_TIMEOUT, config.ack_timeout_tq);
  write(MO_REG_OLT_MAC_LOW, static_cast<uint32_t>(config.olt_mac));
  write(MO_REG_OLT_MAC_HIGH, static_cast<uint32_t>(config.olt_mac >> 32));
  write(MO_REG_SWEEP_STEP, config.sweep_step_cycles);
  write(MO_REG_IRQ_MASK, config.irq_mask);

  // Read back what the timeline and the monitor depend on
  struct Check {
    uint32_t address;
    uint32_t value;
  } checks[] = {
      {MO_REG_BURST_OVERHEAD, burst_overhead(config)},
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

void Env::write_tables() {
  for (size_t index = 0; index < config.sla.size(); index++) {
    uint32_t words[MO_TABLE_DATA_WORDS];
    pack_sla(config.sla[index], words);
    table_write(MO_TABLE_SLA, static_cast<uint32_t>(index), words, 4);
  }
  for (int index = 0; index < config.configured_llids; index++) {
    uint32_t words[MO_TABLE_DATA_WORDS];
    pack_llid(config.llid[index], words);
    table_write(MO_TABLE_LLID, static_cast<uint32_t>(index), words, 2);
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

bool Env::swap_tables() {
  write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  Cycle end = now_ + swap_limit();
  while (!stopped() && now_ < end) {
    uint32_t state = read(MO_REG_STATUS);
    if (MO_FIELD_GET(MO_STATUS_CONFIG_ERROR, state)) {
      fail("the table swap was refused with a configuration error");
      return false;
    }
    if (!MO_FIELD_GET(MO_STATUS_SWAP_PENDING, state)) return true;
    run(200);
  }
  fail("STATUS.SWAP_PENDING never cleared after a table swap");
  return false;
}

void Env::load_time() {
  write(MO_REG_TIME_LOAD, config.time_load);
  write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TIME_LOAD, 1));
  estimate_offset_ = static_cast<int64_t>(config.time_load) * CYCLES_PER_TQ - now_;
  estimate_valid_ = true;
}

void Env::enable(bool discovery) {
  write(MO_REG_CTRL, control(discovery));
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
  if (read(MO_REG_CTRL) != control(discovery))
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
      "DAMAGED_FIXED", "STALE_MPCPDUS"};
  static const char* llid_names[] = {"RX_FRAMES",   "RX_BYTES",  "RX_MPCPDUS",  "TX_GATES",
                                     "GRANT_BYTES", "BURSTS_OK", "BURSTS_BAD", "ERRORS"};
  const ModelCounts& counts = model.counts();
  std::string mismatches;
  int wrong = 0;
  for (uint32_t index = 0; index < MO_NUM_GLOBAL_COUNTERS && !stopped(); index++) {
    uint32_t value = read(MO_REG_COUNT(index));
    uint32_t expected = static_cast<uint32_t>(counts.global[index]);
    if (value != expected) {
      if (wrong++ < 4) mismatches += format(" %s=%u (model %u)", global_names[index], value, expected);
    }
  }
  for (int llid = 0; llid < config.configured_llids && !stopped(); llid++) {
    for (uint32_t counter = 0; counter < 8; counter++) {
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

int64_t Env::reference_tq() const {
  if (anchored_) return (now_ + offset_) / CYCLES_PER_TQ;
  return (now_ + estimate_offset_) / CYCLES_PER_TQ;
}

void Env::on_downstream_frame(const DownstreamFrame& frame) {
  bool control = is_mac_control(frame.bytes);
  uint16_t opcode = control ? get16(frame.bytes, OFS_OPCODE) : 0;
  if (!control || opcode < OPCODE_GATE || opcode > OPCODE_REGISTER_ACK) {
    data_frames_++;
    data_spans_.push_back({frame.sof_cycle, frame.eof_cycle});
    while (data_spans_.size() > 64) data_spans_.pop_front();
    ds_source.check(frame);
    return;
  }

  control_frames_++;
  bool full = frame.bytes.size() == MPCPDU_BYTES && frame.keeps.size() == MPCPDU_BEATS;
  for (uint8_t keep : frame.keeps) full = full && keep == 0xF;
  if (!full) {
    fail(format("control frame at cycle %lld is %zu bytes in %zu beats", (long long)frame.sof_cycle,
                frame.bytes.size(), frame.keeps.size()));
    return;
  }
  if (!fcs_ok(frame.bytes)) fail(format("control frame at cycle %lld has a bad FCS", (long long)frame.sof_cycle));

  DownstreamMpcp message = decode_downstream(frame.bytes);

  // Time reference: the first timestamp fixes our copy of the OLT clock, every later one must agree
  if (!anchored_) {
    if (!estimate_valid_) {
      fail(format("control frame at cycle %lld before the MPCP clock was loaded", (long long)frame.sof_cycle));
      return;
    }
    int64_t estimate_tq = (frame.sof_cycle + estimate_offset_) / CYCLES_PER_TQ;
    int64_t stamp = unwrap_tq(message.timestamp, estimate_tq);
    offset_ = (stamp - PCS_TX_LATENCY_TQ) * CYCLES_PER_TQ - frame.sof_cycle;
    if (std::abs(offset_ - estimate_offset_) > 40)
      fail(format("first timestamp puts the MPCP clock %lld cycles away from the loaded time",
                  (long long)(offset_ - estimate_offset_)));
    anchored_ = true;
    model.set_time_offset(offset_);
  } else {
    int64_t olt_now = frame.sof_cycle + offset_;
    uint32_t expected = static_cast<uint32_t>(olt_now / CYCLES_PER_TQ + PCS_TX_LATENCY_TQ);
    if (olt_now % CYCLES_PER_TQ != 0)
      fail(format("control frame accepted at cycle %lld, phase %lld", (long long)frame.sof_cycle,
                  (long long)(olt_now % CYCLES_PER_TQ)));
    else if (message.timestamp != expected)
      fail(format("control frame at cycle %lld carries timestamp %08x, expected %08x", (long long)frame.sof_cycle,
                  message.timestamp, expected));
  }

  model.on_downstream(frame, message, now_);
  onus.deliver(frame, message, reference_tq());
  if (downstream_hook) downstream_hook(frame, message);
}

Cycle Env::downstream_held(Cycle from, Cycle to, int* runs) const {
  std::vector<std::pair<Cycle, Cycle>> spans;
  for (const auto& span : data_spans_)
    if (span.second + 1 > from && span.first < to)
      spans.push_back({std::max(span.first, from), std::min(span.second + 1, to)});
  for (const auto& span : ds_sink.ready_low())
    if (span.second > from && span.first < to) spans.push_back({std::max(span.first, from), std::min(span.second, to)});
  std::sort(spans.begin(), spans.end());
  Cycle held = 0, end = from;
  int count = 0;
  for (const auto& span : spans) {
    if (span.first > end || count == 0) count++;
    Cycle begin = std::max(span.first, end);
    if (span.second > begin) held += span.second - begin;
    end = std::max(end, span.second);
  }
  if (runs) *runs = count;
  return held;
}

Cycle Env::data_blocking(Cycle from, Cycle to) const {
  Cycle blocking = 0;
  for (auto span = data_spans_.rbegin(); span != data_spans_.rend(); ++span) {
    if (span->first >= to) continue;
    Cycle begin = std::max(span->first, from);
    Cycle end = std::min(span->second + 1, to);
    blocking = std::max<Cycle>(0, end - begin);
    break;
  }
  return blocking;
}

}  // namespace tb
