#include "env_base.h"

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

uint32_t burst_overhead_word(const OltConfig& config) {
  return MO_FIELD_SET(MO_BURST_OVERHEAD_LASER_ON, config.laser_on_tq) |
         MO_FIELD_SET(MO_BURST_OVERHEAD_LASER_OFF, config.laser_off_tq) |
         MO_FIELD_SET(MO_BURST_OVERHEAD_SYNC, config.sync_tq) | MO_FIELD_SET(MO_BURST_OVERHEAD_GUARD, config.guard_tq);
}

uint32_t control_word(bool discovery) {
  return MO_FIELD_SET(MO_CTRL_SCHED_ENABLE, 1) | MO_FIELD_SET(MO_CTRL_DISCOVERY_ENABLE, discovery ? 1 : 0);
}

EnvBase::EnvBase(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles)
    : rng(seed),
      top(new Vmo_top(context)),
      ds_sink(rng),
      ds_source(rng),
      us_source(rng),
      axi(rng),
      context_(context),
      watchdog_(watchdog_cycles) {
  ds_sink.on_frame([this](const DownstreamFrame& frame) { on_downstream_frame(frame); });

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

EnvBase::~EnvBase() { top->final(); }

// Clock

void EnvBase::step() {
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

  if (!in_reset_) tick_models();
  if (now_ > watchdog_) fail(format("watchdog: test still running at cycle %lld", (long long)now_));
}

void EnvBase::run(Cycle cycles) {
  Cycle end = now_ + cycles;
  while (now_ < end && !stopped()) step();
}

bool EnvBase::run_until(const std::function<bool()>& done, Cycle timeout, const std::string& what) {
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

void EnvBase::reset(int cycles, const std::function<void()>& first_cycle) {
  in_reset_ = true;
  ds_sink.clear();
  ds_source.clear();
  us_source.clear();
  us_sink.clear();
  axi.clear();
  irq.clear();
  reset_models();
  anchored_ = false;
  estimate_valid_ = false;
  data_spans_.clear();
  for (int cycle = 0; cycle < cycles && !stopped(); cycle++) step();
  in_reset_ = false;
  if (first_cycle) first_cycle();
}

bool EnvBase::reset_with_first_cycle_access(int cycles) {
  AxiDriver::Handle read_id, write_mask;
  Cycle released = 0;
  axi.set_max_delay(0);
  reset(cycles, [&] {
    released = now_;
    read_id = axi.read(MO_REG_ID, now_);
    write_mask = axi.write(MO_REG_IRQ_MASK, 0x5A5, now_);
  });
  run_until([&] { return read_id->done && write_mask->done; }, 64, "the AXI accesses made as reset ended");
  if (stopped()) return false;
  // The internal reset ends on the second clock edge after rst_ni rises, and the access is taken in the next cycle
  status().figure(format("AXI read and write presented as rst_ni rose were taken %lld and %lld cycles later",
                         (long long)(read_id->address_cycle - released),
                         (long long)(write_mask->address_cycle - released)));
  if (read_id->address_cycle - released != 2 || write_mask->address_cycle - released != 2)
    fail("the AXI access was not taken in the first cycle after reset");
  if (read_id->response != AXI_OKAY || read_id->read_data != MO_ID_RESET)
    fail(format("ID read in the first cycle after reset returned 0x%08x (response %d)", read_id->read_data,
                read_id->response));
  if (write_mask->response != AXI_OKAY) fail("IRQ_MASK write in the first cycle after reset was not OKAY");
  axi.set_max_delay(2);
  uint32_t mask = read(MO_REG_IRQ_MASK);
  if (mask != 0x5A5) fail(format("IRQ_MASK reads 0x%03x after the first-cycle write of 0x5a5", mask));
  return !stopped();
}

// Software access

uint32_t EnvBase::read(uint32_t address, int expect_response) {
  auto transfer = axi.read(address, now_);
  run_until([&] { return transfer->done; }, 2000, format("AXI read of 0x%03x", address));
  if (transfer->done && transfer->response != expect_response)
    fail(format("AXI read of 0x%03x answered %d, expected %d", address, transfer->response, expect_response));
  return transfer->read_data;
}

void EnvBase::write(uint32_t address, uint32_t data, int expect_response) {
  auto transfer = axi.write(address, data, now_);
  run_until([&] { return transfer->done; }, 2000, format("AXI write of 0x%03x", address));
  if (transfer->done && transfer->response != expect_response)
    fail(format("AXI write of 0x%03x answered %d, expected %d", address, transfer->response, expect_response));
}

void EnvBase::table_write(uint32_t select, uint32_t index, const uint32_t* words, int count) {
  for (int word = 0; word < count; word++) write(MO_REG_TABLE_DATA(word), words[word]);
  write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_WRITE, 1) |
                               MO_FIELD_SET(MO_TABLE_CTRL_SELECT, select) | MO_FIELD_SET(MO_TABLE_CTRL_INDEX, index));
  for (int poll = 0; poll < 200000 && !stopped(); poll++)
    if (!MO_FIELD_GET(MO_TABLE_CTRL_GO, read(MO_REG_TABLE_CTRL))) return;
  fail(format("table write to select %u index %u never finished", select, index));
}

void EnvBase::table_read(uint32_t select, uint32_t index, uint32_t* words, int count) {
  write(MO_REG_TABLE_CTRL, MO_FIELD_SET(MO_TABLE_CTRL_GO, 1) | MO_FIELD_SET(MO_TABLE_CTRL_SELECT, select) |
                               MO_FIELD_SET(MO_TABLE_CTRL_INDEX, index));
  bool done = false;
  for (int poll = 0; poll < 200000 && !stopped() && !done; poll++)
    done = !MO_FIELD_GET(MO_TABLE_CTRL_GO, read(MO_REG_TABLE_CTRL));
  if (!done) fail(format("table read of select %u index %u never finished", select, index));
  for (int word = 0; word < count; word++) words[word] = read(MO_REG_TABLE_DATA(word));
}

uint32_t EnvBase::counter_read(uint32_t llid, uint32_t counter) {
  write(MO_REG_STAT_CTRL, MO_FIELD_SET(MO_STAT_CTRL_GO, 1) | MO_FIELD_SET(MO_STAT_CTRL_COUNTER, counter) |
                              MO_FIELD_SET(MO_STAT_CTRL_LLID, llid));
  for (int poll = 0; poll < 1000 && !stopped(); poll++)
    if (!MO_FIELD_GET(MO_STAT_CTRL_GO, read(MO_REG_STAT_CTRL))) return read(MO_REG_STAT_DATA);
  fail(format("counter read of LLID %u counter %u never finished", llid, counter));
  return 0;
}

bool EnvBase::wait_init() {
  for (int poll = 0; poll < 400 && !stopped(); poll++) {
    if (read(MO_REG_STATUS) & MO_FIELD_MASK(MO_STATUS_INIT_DONE)) return true;
    run(20);
  }
  fail("STATUS.INIT_DONE never set after reset");
  return false;
}

void EnvBase::enable(bool discovery) { write(MO_REG_CTRL, control_word(discovery)); }

bool EnvBase::swap_tables() {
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

// Bring-up steps

void EnvBase::write_common_registers(const OltConfig& config) {
  write(MO_REG_CYCLE_PERIOD, config.cycle_period);
  write(MO_REG_BURST_OVERHEAD, burst_overhead_word(config));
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
}

void EnvBase::write_table_entries(const OltConfig& config) {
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

void EnvBase::load_clock(uint32_t time_load) {
  write(MO_REG_TIME_LOAD, time_load);
  write(MO_REG_COMMAND, MO_FIELD_SET(MO_COMMAND_TIME_LOAD, 1));
  estimate_offset_ = static_cast<int64_t>(time_load) * CYCLES_PER_TQ - now_;
  estimate_valid_ = true;
}

// Downstream frames: data frames are counted, and control frames checked and their timestamps followed

void EnvBase::on_downstream_frame(const DownstreamFrame& frame) {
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
    on_anchor(offset_);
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

  on_control_frame(frame, message);
  if (downstream_hook) downstream_hook(frame, message);
}

Cycle EnvBase::downstream_held(Cycle from, Cycle to, int* runs) const {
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
Cycle EnvBase::data_blocking(Cycle from, Cycle to) const {
  for (auto span = data_spans_.rbegin(); span != data_spans_.rend(); ++span) {
    if (span->first >= to) continue;
    Cycle begin = std::max(span->first, from);
    Cycle end = std::min(span->second + 1, to);
    return std::max<Cycle>(0, end - begin);
  }
  return 0;
}

}  // namespace tb
