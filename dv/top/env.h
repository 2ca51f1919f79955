// Testbench environment: the model of mo_top, its stimulus models and the software steps
#pragma once

#include "env_base.h"
#include "onu_model.h"
#include "sched_model.h"

namespace tb {

class Env : public EnvBase {
 public:
  Env(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles);

  // Bring-up steps as software does them
  void write_registers();
  void write_tables() { write_table_entries(config); }
  // Cycles from now within which a swap commanded now must have cleared SWAP_PENDING
  Cycle swap_limit() const override;
  void load_time() { load_clock(config.time_load); }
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
  // Counters the design may count where the model cannot tell, such as late drops in a test that provokes them. A
  // test that frees a counter checks it by other means.
  void free_global_counter(int counter) { free_globals_.push_back(counter); }
  void free_llid_counter(int counter) { free_llid_counters_.push_back(counter); }

  OltConfig config;
  OnuPopulation onus;
  SchedulerModel model;

 protected:
  void tick_models() override;
  void reset_models() override;
  void on_control_frame(const DownstreamFrame& frame, const DownstreamMpcp& message) override;
  void on_anchor(int64_t offset) override { model.set_time_offset(offset); }

 private:
  std::vector<int> free_globals_;
  std::vector<int> free_llid_counters_;
  uint64_t cause_base_[MO_NUM_IRQ_CAUSES] = {};
  bool cause_either_[MO_NUM_IRQ_CAUSES] = {};
};

}  // namespace tb
