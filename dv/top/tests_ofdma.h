// Top-level tests of the OFDMA build
#pragma once

#include <string>

#include "ofdma_env.h"
#include "verilated.h"

namespace tb {

struct OfdmaTestCase {
  std::string name;
  Cycle watchdog;
  void (*run)(OfdmaEnv& env);
};

const OfdmaTestCase* find_ofdma_test(const std::string& name);
// The OFDMA counterparts of TDMA tests, kept in a file of their own
const OfdmaTestCase* find_ofdma_twin_test(const std::string& name);
const OfdmaTestCase* find_ofdma_release_test(const std::string& name);
void run_ofdma_test(const OfdmaTestCase& test, VerilatedContext* context, uint64_t seed);

}  // namespace tb
