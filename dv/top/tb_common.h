// Shared constants, time helpers and test status for the top-level testbench
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

using Cycle = int64_t;

namespace tb {

// Constants from mo_pkg
constexpr int CYCLES_PER_TQ = 5;
constexpr int PCS_TX_LATENCY_TQ = 8;
constexpr int PCS_RX_LATENCY_CYCLES = 37;
constexpr int US_PASS_LATENCY = 5;
constexpr int NUM_LLIDS = 256;
constexpr int NUM_QUEUES = 8;
constexpr int REPORT_WIRE_BYTES = 84;
constexpr int MAX_FRAME_BYTES = 9600;
constexpr int MAX_FRAME_CYCLES = MAX_FRAME_BYTES / 4;
constexpr int MPCPDU_BYTES = 64;
constexpr int MPCPDU_BEATS = 16;
constexpr int FRAME_GAP_BYTES = 20;  // preamble and inter-frame gap
constexpr uint16_t LLID_BROADCAST = 0x7FFF;

inline std::string format(const char* fmt, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof(buffer), fmt, args);
  va_end(args);
  return buffer;
}

// A 32-bit TQ value placed next to a reference, so that it continues the
// reference's count across a wrap
inline int64_t unwrap_tq(uint32_t value, int64_t reference_tq) {
  int32_t difference = static_cast<int32_t>(value - static_cast<uint32_t>(reference_tq));
  return reference_tq + difference;
}

inline int64_t ceil_div(int64_t value, int64_t divisor) {
  return value >= 0 ? (value + divisor - 1) / divisor : -((-value) / divisor);
}

inline int popcount8(uint8_t value) { return __builtin_popcount(value); }

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t seed) { engine_.seed(seed); }
  uint64_t next() { return engine_(); }
  // Inclusive range
  int64_t range(int64_t low, int64_t high) {
    if (high <= low) return low;
    return low + static_cast<int64_t>(engine_() % static_cast<uint64_t>(high - low + 1));
  }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }
  bool chance(double probability) { return uniform() < probability; }
  double exponential(double mean) { return std::exponential_distribution<double>(1.0 / mean)(engine_); }

 private:
  std::mt19937_64 engine_;
};

// First failure wins; later ones go to stderr so the log keeps the story
class Status {
 public:
  void fail(const std::string& message) {
    if (!failed_) {
      failed_ = true;
      message_ = message;
    }
    fprintf(stderr, "error: %s\n", message.c_str());
  }
  bool failed() const { return failed_; }
  const std::string& message() const { return message_; }
  void figure(const std::string& line) { figures_.push_back(line); }
  const std::vector<std::string>& figures() const { return figures_; }

 private:
  bool failed_ = false;
  std::string message_;
  std::vector<std::string> figures_;
};

Status& status();

inline void fail(const std::string& message) { status().fail(message); }

}  // namespace tb
