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
// Settings that meet the calendar swap, and frames longer than the service cycle
const OfdmaTestCase* find_ofdma_calendar_release_test(const std::string& name);
// Moved member GATEs behind a data frame
const OfdmaTestCase* find_ofdma_release_test(const std::string& name);
void run_ofdma_test(const OfdmaTestCase& test, VerilatedContext* context, uint64_t seed);

}  // namespace tb
