// What the TDMA and OFDMA testbench environments share: the model of mo_top, its port models, the clock, software
// access and the time reference taken from the downstream timestamps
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
#include "mpcp_codec.h"
#include "olt_config.h"
#include "pcs_ds_sink.h"
#include "pcs_us_source.h"
#include "verilated.h"

namespace tb {

void pack_llid(const LlidEntry& entry, uint32_t words[MO_TABLE_DATA_WORDS]);
void pack_sla(const SlaEntry& entry, uint32_t words[MO_TABLE_DATA_WORDS]);
uint32_t burst_overhead_word(const OltConfig& config);
uint32_t control_word(bool discovery);

class EnvBase {
 public:
  EnvBase(VerilatedContext* context, uint64_t seed, Cycle watchdog_cycles);
  virtual ~EnvBase();

  // Clock
  void step();
  void run(Cycle cycles);
  bool run_until(const std::function<bool()>& done, Cycle timeout, const std::string& what);
  bool stopped() const { return status().failed(); }
  Cycle now() const { return now_; }
  VerilatedContext* context() const { return context_; }

  // Reset, with an optional hook that runs before the first cycle out of reset
  void reset(int cycles, const std::function<void()>& first_cycle = nullptr);
  // Reset with a read of ID and a write of IRQ_MASK offered as it ends, each
  // checked to be taken in the first cycle out of reset and to see reset values
  bool reset_with_first_cycle_access(int cycles);

  // Software access, blocking
  uint32_t read(uint32_t address, int expect_response = AXI_OKAY);
  void write(uint32_t address, uint32_t data, int expect_response = AXI_OKAY);
  void table_write(uint32_t select, uint32_t index, const uint32_t* words, int count);
  void table_read(uint32_t select, uint32_t index, uint32_t* words, int count);
  uint32_t counter_read(uint32_t llid, uint32_t counter);
  bool wait_init();
  void enable(bool discovery);
  bool swap_tables();
  // Cycles from now within which a swap commanded now must have cleared SWAP_PENDING
  virtual Cycle swap_limit() const = 0;

  int64_t olt_time(Cycle cycle) const { return cycle + offset_; }
  bool anchored() const { return anchored_; }
  int control_frames() const { return control_frames_; }
  // Cycles in [from, to) in which the PCS held the downstream (ready low or a data frame on ds_out), and the
  // number of separate runs they form
  Cycle downstream_held(Cycle from, Cycle to, int* runs) const;
  int data_frames() const { return data_frames_; }
  // The last data frames the PCS took, as the cycles of their first and last beats
  const std::deque<std::pair<Cycle, Cycle>>& data_spans() const { return data_spans_; }

  Rng rng;
  std::unique_ptr<Vmo_top> top;
  PcsDownstreamSink ds_sink;
  MacDownstreamSource ds_source;
  PcsUpstreamSource us_source;
  MacUpstreamSink us_sink;
  AxiDriver axi;
  IrqMonitor irq;

  // Test hooks, called after the models have seen the frame
  std::function<void(const UpstreamFrame&)> upstream_hook;
  std::function<void(const DownstreamFrame&, const DownstreamMpcp&)> downstream_hook;
  std::function<void(const UpstreamBurst&, Cycle)> burst_hook;
  // Runs every cycle out of reset with the outputs of that cycle
  std::function<void(Cycle)> cycle_hook;

 protected:
  // The ONUs and the model after each clock edge out of reset
  virtual void tick_models() = 0;
  // Clears the ONUs and the model as a reset starts
  virtual void reset_models() = 0;
  // A whole control frame with a good timestamp, and the offset of the OLT clock once it is known
  virtual void on_control_frame(const DownstreamFrame& frame, const DownstreamMpcp& message) = 0;
  virtual void on_anchor(int64_t offset) = 0;

  // The registers both builds program, in the order software writes them
  void write_common_registers(const OltConfig& config);
  void write_table_entries(const OltConfig& config);
  void load_clock(uint32_t time_load);
  // Cycles of [from, to) that the last data frame before to held the downstream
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
  std::deque<std::pair<Cycle, Cycle>> data_spans_;

 private:
  void on_downstream_frame(const DownstreamFrame& frame);
};

}  // namespace tb
