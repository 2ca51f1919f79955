// Interrupt line monitor
#pragma once

#include "Vmo_top.h"
#include "tb_common.h"

namespace tb {

class IrqMonitor {
 public:
  void sample(Vmo_top* top) {
    bool level = top->irq_o;
    if (level && !level_) rises_++;
    level_ = level;
  }
  bool level() const { return level_; }
  int rises() const { return rises_; }
  void clear() {
    level_ = false;
    rises_ = 0;
  }

 private:
  bool level_ = false;
  int rises_ = 0;
};

}  // namespace tb
