// Top-level testbench entry: +test=<name> +seed=<n>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "crc32.h"
#include "env.h"
#include "tests.h"
#include "tests_ofdma.h"
#include "verilated.h"

namespace tb {

Status& status() {
  static Status instance;
  return instance;
}

}  // namespace tb

double sc_time_stamp() { return 0; }

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int index = 1; index < argc; index++) {
    if (!strncmp(argv[index], "+test=", 6)) name = argv[index] + 6;
    if (!strncmp(argv[index], "+seed=", 6)) seed = strtoull(argv[index] + 6, nullptr, 0);
  }

  const tb::TestCase* test = nullptr;
  for (const auto& candidate : tb::test_cases())
    if (candidate.name == name) test = &candidate;
  const tb::OfdmaTestCase* ofdma_test = test ? nullptr : tb::find_ofdma_test(name);
  if (!test && !ofdma_test) ofdma_test = tb::find_ofdma_twin_test(name);
  if (!test && !ofdma_test) ofdma_test = tb::find_ofdma_calendar_release_test(name);
  if (!test && !ofdma_test) ofdma_test = tb::find_ofdma_release_test(name);
  if (!test && !ofdma_test) {
    printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }
  if (!tb::crc32_self_test()) {
    printf("FAIL %s: testbench CRC-32 self-test\n", name.c_str());
    return 1;
  }

  // Random initial state, seeded per test, with assertions reported rather than fatal
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->randReset(2);
  context->randSeed(static_cast<int>(seed & 0x7FFFFFFF));

  if (ofdma_test) {
    tb::run_ofdma_test(*ofdma_test, context.get(), seed);
  } else {
    tb::Env env(context.get(), seed, test->watchdog);
    test->run(env);
    fprintf(stderr, "%s: %lld cycles, %d data and %d control frames downstream, %d payload frames upstream\n",
            name.c_str(), (long long)env.now(), env.data_frames(), env.control_frames(),
            env.us_sink.payload_checked());
  }

  for (const auto& line : tb::status().figures()) printf("%s: %s\n", name.c_str(), line.c_str());
  if (tb::status().failed()) {
    printf("FAIL %s: %s\n", name.c_str(), tb::status().message().c_str());
    return 1;
  }
  printf("PASS %s\n", name.c_str());
  return 0;
}
