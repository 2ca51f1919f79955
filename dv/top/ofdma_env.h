// Testbench environment of the OFDMA build: the model of mo_top, the OFDMA ONUs and receiver, and software steps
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
#include "ofdma_config.h"
#include "ofdma_model.h"
#include "ofdma_onu.h"
#include "pcs_ds_sink.h"
#include "pcs_us_source.h"
#include "verilated.h"

namespace tb {

class OfdmaEnv {
 public:
  OfdmaEnv(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles);
  ~OfdmaEnv();

  void step();
  void run(Cycle cycles);
  bool run_until(const std::function<bool()>& done, Cycle timeout, const std::string& what);
  bool stopped() const { return status().failed(); }
  Cycle now() const { return now_; }
  // Reset, with an optional hook that runs before the first cycle out of reset
  void reset(int cycles, const std::function<void()>& first_cycle = nullptr);

  uint32_t read(uint32_t address, int expect_response = AXI_OKAY);
  void write(uint32_t address, uint32_t data, int expect_response = AXI_OKAY);
  void table_write(uint32_t select, uint32_t index, const uint32_t* words, int count);
  uint32_t counter_read(uint32_t llid, uint32_t counter);

  // Bring-up as software does it, after a check that the model is the OFDMA build
  bool check_build();
  // The extra step writes more shadow tables, such as the calendar, before the bring-up swap
  bool bring_up(bool discovery = true, const std::function<void()>& extra_tables = nullptr);
  bool wait_init();
  bool register_onus(Cycle timeout);
  void enable(bool discovery);
  bool swap_tables();
  void finish();

  // Counters the design may count where the model cannot tell, such as GATE moves in a test that provokes them
  void free_global_counter(int counter) { free_globals_.push_back(counter); }
  void free_llid_counter(int counter) { free_llid_counters_.push_back(counter); }

  int64_t olt_time(Cycle cycle) const { return cycle + offset_; }
  bool anchored() const { return anchored_; }
  // Cycle by which the clock load had been written, from the last bring-up
  Cycle loaded_at() const { return loaded_at_; }
  void table_read(uint32_t select, uint32_t index, uint32_t* words, int count);
  int control_frames() const { return control_frames_; }
  int data_frames() const { return data_frames_; }

  OfdmaConfig config;
  Rng rng;
  std::unique_ptr<Vmo_top> top;
  PcsDownstreamSink ds_sink;
  MacDownstreamSource ds_source;
  PcsUpstreamSource us_source;
  OfdmaUpstream upstream;
  MacUpstreamSink us_sink;
  AxiDriver axi;
  IrqMonitor irq;
  OfdmaOnuPopulation onus;
  OfdmaModel model;

  std::function<void(const UpstreamFrame&)> upstream_hook;
  std::function<void(const DownstreamFrame&, const DownstreamMpcp&)> downstream_hook;
  std::function<void(const UpstreamBurst&, Cycle)> burst_hook;
  // Runs every cycle out of reset with the outputs of that cycle
  std::function<void(Cycle)> cycle_hook;

 private:
  void on_downstream_frame(const DownstreamFrame& frame);
  void trace_gate(const DownstreamFrame& frame, const DownstreamMpcp& message);
  bool quiesce();
  void check_counters();
  void check_interrupts();
  Cycle data_blocking(Cycle from, Cycle to) const;

  VerilatedContext* context_;
  Cycle now_ = 0;
  Cycle watchdog_;
  bool in_reset_ = false;
  bool anchored_ = false;
  bool trace_ = false;
  int64_t offset_ = 0;
  int64_t estimate_offset_ = 0;
  Cycle loaded_at_ = 0;
  bool estimate_valid_ = false;
  int control_frames_ = 0;
  int data_frames_ = 0;
  std::deque<std::pair<Cycle, Cycle>> data_spans_;
  std::vector<int> free_globals_;
  std::vector<int> free_llid_counters_;
};

}  // namespace tb
