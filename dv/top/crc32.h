// Ethernet CRC-32 for the testbench's own frame codec
#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace tb {

// Reflected CRC-32 (polynomial 0x04C11DB7), initial value and final XOR all ones
uint32_t crc32(const uint8_t* data, size_t length);

// Appends the FCS in wire order, least significant byte first
void append_fcs(std::vector<uint8_t>& frame);

// True when the last four bytes are the FCS of the bytes before them
bool fcs_ok(const std::vector<uint8_t>& frame);

bool crc32_self_test();

}  // namespace tb
