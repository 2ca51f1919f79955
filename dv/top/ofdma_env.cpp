#include "ofdma_env.h"

#include <algorithm>

#include "crc32.h"
#include "env.h"

namespace tb {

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

OfdmaEnv::OfdmaEnv(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles)
    : rng(seed),
      top(new Vmo_top(context)),
      ds_sink(rng),
      ds_source(rng),
      us_source(rng),
      upstream(config, us_source),
      axi(rng),
      onus(config, rng, upstream),
      model(config),
      context_(context),
      watchdog_(watchdog_cycles) {
  ds_sink.on_frame([this](const DownstreamFrame& frame) { on_downstream_frame(frame); });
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

OfdmaEnv::~OfdmaEnv() { top->final(); }

void OfdmaEnv::step() {
  if (stopped()) return;
  top->rst_ni = !in_reset_;
  ds_sink.drive(top.get());
  ds_source.drive(top.get());
  us_source.drive(top.get(), now_);
  axi.drive(top.get());
  top->clk_i = 0;
  top->eval();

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
    if (cycle_hook) cycle_hook(now_);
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
    upstream.tick(now_);
    if (anchored_) model.tick(now_);
  }
  if (now_ > watchdog_) fail(format("watchdog: test still running at cycle %lld", (long long)now_));
}

void OfdmaEnv::run(Cycle cycles) {
  Cycle end = now_ + cycles;
  while (now_ < end && !stopped()) step();
}

bool OfdmaEnv::run_until(const std::function<bool()>& done, Cycle timeout, const std::string& what) {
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

void OfdmaEnv::reset(int cycles, const std::function<void()>& first_cycle) {
  in_reset_ = true;
  ds_sink.clear();
  ds_source.clear();
  us_source.clear();
  upstream.clear();
  us_sink.clear();
  axi.clear();
  irq.clear();
  onus.reset();
  model.reset();
  anchored_ = false;
  estimate_valid_ = false;
  data_spans_.clear();
  for (int cycle = 0; cycle < cycles && !stopped(); cycle++) step();
  in_reset_ = false;
  if (first_cycle) first_cycle();
}

// Software access

uint32_t OfdmaEnv::read(uint32_t address, int expect_response) {
  auto transfer = axi.read(address, now_);
  run_until([&] { return transfer->done; }, 2000, format("AXI read of 0x%03x", address));
  if (transfer->done && transfer->response != expect_response)
    fail(format("AXI read of 0x%03x answered %d, expected %d", address, transfer->response, expect_response));
  return transfer->read_data;
}

void OfdmaEnv::write(uint32_t address, uint32_t data, int expect_response) {
  auto transfer = axi.write(address, data, now_);
  run_until([&] { return transfer->done; }, 2000, format("AXI write of 0x%03x", address));
  if (transfer->done && transfer->response != expect_response)
    fail(format("AXI write of 0x%03x answered %d, expected %d", address, transfer->response, expect_response));
}

void OfdmaEnv::table_write(uint32_t select, uint32_t index, const uint32_t* words, int count) {
  for (int word = 0; word < count; word++) write(MO_REG_TABLE_DATA(word), words[word]);
  write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_WRITE, 1) |
                               MO_FIELD_SET(MO_TABLE_CTRL_SELECT, select) | MO_FIELD_SET(MO_TABLE_CTRL_INDEX, index));
  for (int poll = 0; poll < 200000 && !stopped(); poll++)
    if (!MO_FIELD_GET(MO_TABLE_CTRL_GO, read(MO_REG_TABLE_CTRL))) return;
  fail(format("table write to select %u index %u never finished", select, index));
}

void OfdmaEnv::table_read(uint32_t select, uint32_t index, uint32_t* words, int count) {
  write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_SELECT, select) |
                               MO_FIELD_SET(MO_TABLE_CTRL_INDEX, index));
  for (int poll = 0; poll < 200000 && !stopped(); poll++)
    if (!MO_FIELD_GET(MO_TABLE_CTRL_GO, read(MO_REG_TABLE_CTRL))) {
      for (int word = 0; word < count; word++) words[word] = read(MO_REG_TABLE_DATA(word));
      return;
    }
  fail(format("table read of select %u index %u never finished", select, index));
}

uint32_t OfdmaEnv::counter_read(uint32_t llid, uint32_t counter) {
  write(MO_REG_STAT_CTRL, MO_FIELD_SET(MO_STAT_CTRL_GO, 1) | MO_FIELD_SET(MO_STAT_CTRL_COUNTER, counter) |
                              MO_FIELD_SET(MO_STAT_CTRL_LLID, llid));
  for (int poll = 0; poll < 1000 && !stopped(); poll++)
    if (!MO_FIELD_GET(MO_STAT_CTRL_GO, read(MO_REG_STAT_CTRL))) return read(MO_REG_STAT_DATA);
  fail(format("counter read of LLID %u counter %u never finished", llid, counter));
  return 0;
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

bool OfdmaEnv::swap_tables() {
  write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TABLE_SWAP, 1));
  Cycle end = now_ + CYCLES_PER_TQ * (static_cast<Cycle>(config.cycle_period) >> 8) * 3 + 20000;

  // A tail beyond now + release lead delays the calendar hand-over by its distance
  if (anchored_ && model.tail() != INT64_MIN) {
    int64_t lead = CYCLES_PER_TQ * static_cast<int64_t>(config.release_lead_tq);
    end += std::max<int64_t>(0, model.tail() - (now_ + offset_ + lead));
  }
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

void OfdmaEnv::enable(bool discovery) { write(MO_REG_CTRL, control(discovery)); }

bool OfdmaEnv::wait_init() {
  bool ready = false;
  for (int poll = 0; poll < 400 && !stopped() && !ready; poll++) {
    ready = read(MO_REG_STATUS) & MO_FIELD_MASK(MO_STATUS_INIT_DONE);
    if (!ready) run(20);
  }
  if (!ready) fail("STATUS.INIT_DONE never set after reset");
  return ready;
}

bool OfdmaEnv::bring_up(bool discovery, const std::function<void()>& extra_tables) {
  std::string violation = config.ofdma_violation();
  if (!violation.empty()) {
    fail("the test configuration would be refused at enable: " + violation);
    return false;
  }
  if (!wait_init()) return false;
  if (!check_build()) return false;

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
  if (extra_tables) extra_tables();
  if (!swap_tables()) return false;

  write(MO_REG_TIME_LOAD, config.time_load);
  write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TIME_LOAD, 1));
  loaded_at_ = now_;
  estimate_offset_ = static_cast<int64_t>(config.time_load) * CYCLES_PER_TQ - now_;
  estimate_valid_ = true;
  enable(discovery);
  if (read(MO_REG_STATUS) & MO_FIELD_MASK(MO_STATUS_CONFIG_ERROR))
    fail("STATUS.CONFIG_ERROR set after enabling the scheduler");
  if (read(MO_REG_CTRL) != control(discovery)) fail("CTRL does not read back as written, the scheduler refused to start");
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

void OfdmaEnv::on_downstream_frame(const DownstreamFrame& frame) {
  bool control_frame = is_mac_control(frame.bytes);
  uint16_t opcode = control_frame ? get16(frame.bytes, OFS_OPCODE) : 0;
  if (!control_frame || opcode < OPCODE_GATE || opcode > OPCODE_REGISTER_ACK) {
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
    fail(format("control frame at cycle %lld is %zu bytes in %zu beats", (long long)frame.sof_cycle, frame.bytes.size(),
                frame.keeps.size()));
    return;
  }
  if (!fcs_ok(frame.bytes)) fail(format("control frame at cycle %lld has a bad FCS", (long long)frame.sof_cycle));
  DownstreamMpcp message = decode_downstream(frame.bytes);

  // The first timestamp fixes our copy of the OLT clock, and every later one must agree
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

  if (trace_) trace_gate(frame, message);
  model.on_downstream(frame, message, now_);
  int64_t reference = (now_ + offset_) / CYCLES_PER_TQ;
  onus.deliver(frame, message, reference);
  if (downstream_hook) downstream_hook(frame, message);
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

Cycle OfdmaEnv::data_blocking(Cycle from, Cycle to) const {
  for (auto span = data_spans_.rbegin(); span != data_spans_.rend(); ++span) {
    if (span->first >= to) continue;
    Cycle begin = std::max(span->first, from);
    Cycle end = std::min(span->second + 1, to);
    return std::max<Cycle>(0, end - begin);
  }
  return 0;
}

}  // namespace tb
