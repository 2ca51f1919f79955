#include "crc32.h"

#include <array>
#include <cstring>

namespace tb {

namespace {

std::array<uint32_t, 256> make_table() {
  std::array<uint32_t, 256> table{};
  for (uint32_t index = 0; index < 256; index++) {
    uint32_t value = index;
    for (int bit = 0; bit < 8; bit++) value = (value & 1) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
    table[index] = value;
  }
  return table;
}

const std::array<uint32_t, 256> table = make_table();

}  // namespace

uint32_t crc32(const uint8_t* data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t index = 0; index < length; index++) crc = table[(crc ^ data[index]) & 0xFF] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

void append_fcs(std::vector<uint8_t>& frame) {
  uint32_t fcs = crc32(frame.data(), frame.size());
  for (int lane = 0; lane < 4; lane++) frame.push_back(static_cast<uint8_t>(fcs >> (8 * lane)));
}

bool fcs_ok(const std::vector<uint8_t>& frame) {
  if (frame.size() < 5) return false;
  size_t body = frame.size() - 4;
  uint32_t fcs = crc32(frame.data(), body);
  for (int lane = 0; lane < 4; lane++)
    if (frame[body + lane] != static_cast<uint8_t>(fcs >> (8 * lane))) return false;
  return true;
}

bool crc32_self_test() {
  const char* check = "123456789";
  if (crc32(reinterpret_cast<const uint8_t*>(check), strlen(check)) != 0xCBF43926u) return false;
  std::vector<uint8_t> frame(60, 0x5A);
  append_fcs(frame);
  if (!fcs_ok(frame)) return false;
  frame[10] ^= 1;
  return !fcs_ok(frame);
}

}  // namespace tb
