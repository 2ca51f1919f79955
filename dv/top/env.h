// Testbench environment: the model of mo_top, its stimulus models and the software steps
#pragma once

#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "Vmo_top.h"
#include "axi_driver.h"
#include "irq_monitor.h"
#include "mac_ds_source.h"
#include "mac_us_sink.h"
#include "olt_config.h"
#include "onu_model.h"
#include "pcs_ds_sink.h"
#include "pcs_us_source.h"
#include "sched_model.h"
#include "verilated.h"

namespace tb {

class Env {
 public:
  Env(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles);
  ~Env();

  // Clock
  void step();
  void run(Cycle cycles);
  bool run_until(const std::function<bool()>& done, Cycle timeout, const std::string& what);
  bool stopped() const { return status().failed(); }
  Cycle now() const { return now_; }
  VerilatedContext* context() const { return context_; }

  // Reset, with an optional hook that runs before the first cycle out of reset
  void reset(int cycles, const std::function<void()>& first_cycle = nullptr);

  // Software access, blocking
  uint32_t read(uint32_t address, int expect_response = AXI_OKAY);
  void write(uint32_t address, uint32_t data, int expect_response = AXI_OKAY);
  void table_write(uint32_t select, uint32_t index, const uint32_t* words, int count);
  void table_read(uint32_t select, uint32_t index, uint32_t* words, int count);
  uint32_t counter_read(uint32_t llid, uint32_t counter);

  // Bring-up steps as software does them
  bool wait_init();
  void write_registers();
  void write_tables();
  bool swap_tables();
  // Cycles from now within which a swap commanded now must have cleared SWAP_PENDING
  Cycle swap_limit() const;
  void load_time();
  void enable(bool discovery);
  bool bring_up(bool discovery = true);
  bool register_onus(Cycle timeout);
  bool quiesce();
  void check_counters();
  void check_interrupts();
  // Clear one interrupt cause, so that only later events are expected to set it again
  void clear_cause(uint32_t bit);
  // Model events behind one interrupt cause so far
  uint64_t cause_events(uint32_t bit) const;
  // After a clear in traffic: events beyond base set the cause, and with either the cause may also be set by the
  // events up to base, whose order against the clear is not known
  void settle_cause(uint32_t bit, uint64_t base, bool either);
  void finish();

  OltConfig config;
  Rng rng;
  std::unique_ptr<Vmo_top> top;
  PcsDownstreamSink ds_sink;
  MacDownstreamSource ds_source;
  PcsUpstreamSource us_source;
  MacUpstreamSink us_sink;
  AxiDriver axi;
  IrqMonitor irq;
  OnuPopulation onus;
  SchedulerModel model;

  // Test hooks, called after the models have seen the frame
  std::function<void(const UpstreamFrame&)> upstream_hook;
  std::function<void(const DownstreamFrame&, const DownstreamMpcp&)> downstream_hook;
  std::function<void(const UpstreamBurst&, Cycle)> burst_hook;

  int64_t olt_time(Cycle cycle) const { return cycle + offset_; }
  int control_frames() const { return control_frames_; }
  // Cycles in [from, to) in which the PCS held the downstream (ready low or a data frame on ds_out), and the
  // number of separate runs they form
  Cycle downstream_held(Cycle from, Cycle to, int* runs) const;
  int data_frames() const { return data_frames_; }

 private:
  void on_downstream_frame(const DownstreamFrame& frame);
  int64_t reference_tq() const;
  Cycle data_blocking(Cycle from, Cycle to) const;

  VerilatedContext* context_;
  Cycle now_ = 0;
  Cycle watchdog_;
  bool in_reset_ = false;
  bool anchored_ = false;
  int64_t offset_ = 0;
  int64_t estimate_offset_ = 0;
  bool estimate_valid_ = false;
  int control_frames_ = 0;
  int data_frames_ = 0;
  uint64_t cause_base_[MO_NUM_IRQ_CAUSES] = {};
  bool cause_either_[MO_NUM_IRQ_CAUSES] = {};
  std::deque<std::pair<Cycle, Cycle>> data_spans_;
};

void pack_llid(const LlidEntry& entry, uint32_t words[MO_TABLE_DATA_WORDS]);
void pack_sla(const SlaEntry& entry, uint32_t words[MO_TABLE_DATA_WORDS]);

}  // namespace tb
