// Testbench environment of the OFDMA build: the model of mo_top, the OFDMA ONUs and receiver, and software steps
#pragma once

#include <functional>
#include <vector>

#include "env_base.h"
#include "ofdma_config.h"
#include "ofdma_model.h"
#include "ofdma_onu.h"

namespace tb {

class OfdmaEnv : public EnvBase {
 public:
  OfdmaEnv(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles);

  // Bring-up as software does it, after a check that the model is the OFDMA build. The extra step writes more
  // shadow tables, such as the calendar, before the bring-up swap.
  bool check_build();
  bool bring_up(bool discovery = true, const std::function<void()>& extra_tables = nullptr);
  bool register_onus(Cycle timeout);
  Cycle swap_limit() const override;
  // Stops the load, discovery and polls and waits until nothing is in flight
  bool quiesce();
  void finish();

  // Counters the design may count where the model cannot tell, such as GATE moves in a test that provokes them
  void free_global_counter(int counter) { free_globals_.push_back(counter); }
  void free_llid_counter(int counter) { free_llid_counters_.push_back(counter); }

  // Cycle by which the clock load had been written, from the last bring-up
  Cycle loaded_at() const { return loaded_at_; }

  OfdmaConfig config;
  OfdmaUpstream upstream;
  OfdmaOnuPopulation onus;
  OfdmaModel model;

 protected:
  void tick_models() override;
  void reset_models() override;
  void on_control_frame(const DownstreamFrame& frame, const DownstreamMpcp& message) override;
  void on_anchor(int64_t offset) override { model.set_time_offset(offset); }

 private:
  void trace_gate(const DownstreamFrame& frame, const DownstreamMpcp& message);
  void check_counters();
  void check_interrupts();

  bool trace_ = false;
  Cycle loaded_at_ = 0;
  std::vector<int> free_globals_;
  std::vector<int> free_llid_counters_;
};

}  // namespace tb
