// Named top-level tests
#pragma once

#include <string>
#include <vector>

#include "env.h"

namespace tb {

struct TestCase {
  std::string name;
  Cycle watchdog;
  void (*run)(Env& env);
};

const std::vector<TestCase>& test_cases();
const std::vector<TestCase>& calendar_test_cases();
// Settings that meet the calendar swap, and requests longer than the service cycle
const std::vector<TestCase>& release_calendar_test_cases();
// GATEs after long PCS stalls, and moved GATEs behind a data frame
const std::vector<TestCase>& release_test_cases();

}  // namespace tb
