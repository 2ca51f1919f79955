// AXI4-Lite master with random handshake delays, one read and one write in flight
#pragma once

#include <deque>
#include <memory>

#include "Vmo_top.h"
#include "tb_common.h"

namespace tb {

constexpr int AXI_OKAY = 0;
constexpr int AXI_SLVERR = 2;

class AxiDriver {
 public:
  struct Transfer {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint32_t read_data = 0;
    int response = -1;
    bool done = false;
    Cycle issue_cycle = 0;
    Cycle address_cycle = -1;
    Cycle data_cycle = -1;
    Cycle done_cycle = -1;
    // Handshake state
    bool address_sent = false;
    bool data_sent = false;
    int address_delay = 0;
    int data_delay = 0;
    int response_delay = 0;
  };
  using Handle = std::shared_ptr<Transfer>;

  explicit AxiDriver(Rng& rng) : rng_(rng) {}

  Handle write(uint32_t address, uint32_t data, Cycle now);
  Handle read(uint32_t address, Cycle now);
  void set_max_delay(int cycles) { max_delay_ = cycles; }

  void drive(Vmo_top* top);
  void sample(Vmo_top* top, Cycle now);
  void clear();

 private:
  void start_next(Cycle now);
  int delay() { return static_cast<int>(rng_.range(0, max_delay_)); }

  Rng& rng_;
  int max_delay_ = 2;
  std::deque<Handle> writes_;
  std::deque<Handle> reads_;
  Handle write_active_;
  Handle read_active_;
};

}  // namespace tb
