// MPCP house dialect frames in the byte layout of mo_mpcp_pkg
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_common.h"

namespace tb {

// Wire layout
constexpr uint16_t ETHERTYPE_MAC_CONTROL = 0x8808;
constexpr uint64_t MAC_CONTROL_DA = 0x0180C2000001ull;

constexpr uint16_t OPCODE_GATE = 0x0002;
constexpr uint16_t OPCODE_REPORT = 0x0003;
constexpr uint16_t OPCODE_REGISTER_REQ = 0x0004;
constexpr uint16_t OPCODE_REGISTER = 0x0005;
constexpr uint16_t OPCODE_REGISTER_ACK = 0x0006;

constexpr int OFS_DA = 0;
constexpr int OFS_SA = 6;
constexpr int OFS_ETHERTYPE = 12;
constexpr int OFS_OPCODE = 14;
constexpr int OFS_TIMESTAMP = 16;
constexpr int OFS_FCS = 60;

constexpr int GATE_OFS_GRANT_COUNT = 20;
constexpr int GATE_OFS_BITMAP = 21;
constexpr int GATE_OFS_FORCE_REPORT = 22;
constexpr int GATE_OFS_FLAGS = 23;
constexpr int GATE_OFS_START = 24;
constexpr int GATE_OFS_LENGTH = 28;
constexpr int GATE_OFS_EPOCH = 30;
constexpr int GATE_OFS_QUEUE_LENGTH = 32;
constexpr uint8_t GATE_FLAG_DISCOVERY = 0x01;
constexpr int DISC_OFS_RANDOM_RANGE = 32;
constexpr int DISC_OFS_SYNC_TIME = 34;

constexpr int REPORT_OFS_QUEUE_COUNT = 20;
constexpr int REPORT_OFS_BITMAP = 21;
constexpr int REPORT_OFS_EPOCH = 22;
constexpr int REPORT_OFS_QUEUE_LENGTH = 24;

constexpr int REQ_OFS_FLAGS = 20;
constexpr int REQ_OFS_PENDING_GRANTS = 21;
constexpr int REQ_OFS_EPOCH = 22;
constexpr uint8_t REQ_FLAG_REGISTER = 0x01;
constexpr uint8_t REQ_FLAG_DEREGISTER = 0x03;

constexpr int REG_OFS_LLID = 20;
constexpr int REG_OFS_FLAG = 22;
constexpr int REG_OFS_PENDING_GRANTS = 23;
constexpr int REG_OFS_SYNC_TIME = 24;
constexpr int REG_OFS_EPOCH = 26;
constexpr uint8_t REG_FLAG_DEREGISTER = 0x02;
constexpr uint8_t REG_FLAG_ACCEPT = 0x03;
constexpr uint8_t REG_FLAG_REFUSE = 0x04;

constexpr int ACK_OFS_FLAG = 20;
constexpr int ACK_OFS_EPOCH = 21;
constexpr int ACK_OFS_LLID = 22;
constexpr int ACK_OFS_SYNC_TIME = 24;
constexpr uint8_t ACK_FLAG_NACK = 0x00;
constexpr uint8_t ACK_FLAG_ACK = 0x01;

// Parser drop reasons, numbered as drop_reason_e and the COUNT_DROP_* counters
enum class Drop : int { NONE = -1, FCS = 0, LENGTH = 1, TRUNCATED = 2, OPCODE = 3, FIELDS = 4, LLID = 5 };
constexpr int NUM_DROP_REASONS = 6;
const char* drop_name(Drop reason);

// Field access, network byte order
uint16_t get16(const std::vector<uint8_t>& frame, int offset);
uint32_t get32(const std::vector<uint8_t>& frame, int offset);
uint64_t get48(const std::vector<uint8_t>& frame, int offset);
void put16(std::vector<uint8_t>& frame, int offset, uint16_t value);
void put32(std::vector<uint8_t>& frame, int offset, uint32_t value);
void put48(std::vector<uint8_t>& frame, int offset, uint64_t value);

// 60 bytes of header and pad, no FCS yet
std::vector<uint8_t> mpcp_header(uint64_t destination, uint64_t source, uint16_t opcode, uint32_t timestamp);

struct ReportFields {
  uint8_t count = 0;
  uint8_t bitmap = 0;
  uint8_t epoch = 0;
  uint16_t lengths[NUM_QUEUES] = {};
};

std::vector<uint8_t> encode_report(uint64_t source, uint32_t timestamp, const ReportFields& report);
std::vector<uint8_t> encode_register_req(uint64_t source, uint32_t timestamp, uint8_t flags, uint8_t pending_grants,
                                         uint8_t epoch = 0);
std::vector<uint8_t> encode_register_ack(uint64_t source, uint32_t timestamp, uint8_t flag, uint8_t epoch,
                                         uint16_t echo_llid, uint16_t echo_sync);

// A downstream control frame as the OLT sends it
struct DownstreamMpcp {
  uint16_t opcode = 0;
  uint64_t destination = 0;
  uint64_t source = 0;
  uint32_t timestamp = 0;
  // GATE
  uint8_t count = 0;
  uint8_t bitmap = 0;
  uint8_t force_report = 0;
  uint8_t flags = 0;
  uint32_t start = 0;
  uint16_t length_tq = 0;
  uint8_t epoch = 0;
  uint16_t lengths[NUM_QUEUES] = {};
  uint16_t random_range = 0;
  uint16_t sync_time = 0;
  // REGISTER
  uint16_t llid = 0;
  uint8_t register_flag = 0;
  uint8_t pending_grants = 0;
  bool discovery() const { return opcode == OPCODE_GATE && (flags & GATE_FLAG_DISCOVERY); }
};

DownstreamMpcp decode_downstream(const std::vector<uint8_t>& frame);
bool is_mac_control(const std::vector<uint8_t>& frame);

// Upstream classification by the parser rules
struct UpstreamClass {
  bool mpcpdu = false;
  uint16_t opcode = 0;
  bool fcs_good = false;
  Drop drop = Drop::NONE;
  bool good = false;  // FCS correct, not truncated, and for an MPCPDU not dropped
};

UpstreamClass classify_upstream(const std::vector<uint8_t>& frame, bool truncated, uint16_t llid_sideband);

// Beats of a frame on the 32-bit stream, first byte in bits 7:0
struct Beat {
  uint32_t data = 0;
  uint8_t keep = 0;
};
std::vector<Beat> to_beats(const std::vector<uint8_t>& frame);
int beats_of(int bytes);

// Payload frame with its own FCS
std::vector<uint8_t> make_payload(Rng& rng, int length, uint64_t destination, uint64_t source, uint16_t ethertype);

}  // namespace tb
