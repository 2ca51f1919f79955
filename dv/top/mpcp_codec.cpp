#include "mpcp_codec.h"

#include "crc32.h"

namespace tb {

const char* drop_name(Drop reason) {
  switch (reason) {
    case Drop::FCS: return "FCS";
    case Drop::LENGTH: return "LENGTH";
    case Drop::TRUNCATED: return "TRUNCATED";
    case Drop::OPCODE: return "OPCODE";
    case Drop::FIELDS: return "FIELDS";
    case Drop::LLID: return "LLID";
    default: return "none";
  }
}

uint16_t get16(const std::vector<uint8_t>& frame, int offset) {
  return static_cast<uint16_t>(frame[offset] << 8 | frame[offset + 1]);
}

uint32_t get32(const std::vector<uint8_t>& frame, int offset) {
  return static_cast<uint32_t>(get16(frame, offset)) << 16 | get16(frame, offset + 2);
}

uint64_t get48(const std::vector<uint8_t>& frame, int offset) {
  return static_cast<uint64_t>(get16(frame, offset)) << 32 | get32(frame, offset + 2);
}

void put16(std::vector<uint8_t>& frame, int offset, uint16_t value) {
  frame[offset] = static_cast<uint8_t>(value >> 8);
  frame[offset + 1] = static_cast<uint8_t>(value);
}

void put32(std::vector<uint8_t>& frame, int offset, uint32_t value) {
  put16(frame, offset, static_cast<uint16_t>(value >> 16));
  put16(frame, offset + 2, static_cast<uint16_t>(value));
}

void put48(std::vector<uint8_t>& frame, int offset, uint64_t value) {
  put16(frame, offset, static_cast<uint16_t>(value >> 32));
  put32(frame, offset + 2, static_cast<uint32_t>(value));
}

std::vector<uint8_t> mpcp_header(uint64_t destination, uint64_t source, uint16_t opcode, uint32_t timestamp) {
  std::vector<uint8_t> frame(OFS_FCS, 0);
  put48(frame, OFS_DA, destination);
  put48(frame, OFS_SA, source);
  put16(frame, OFS_ETHERTYPE, ETHERTYPE_MAC_CONTROL);
  put16(frame, OFS_OPCODE, opcode);
  put32(frame, OFS_TIMESTAMP, timestamp);
  return frame;
}

std::vector<uint8_t> encode_report(uint64_t source, uint32_t timestamp, const ReportFields& report) {
  std::vector<uint8_t> frame = mpcp_header(MAC_CONTROL_DA, source, OPCODE_REPORT, timestamp);
  frame[REPORT_OFS_QUEUE_COUNT] = report.count;
  frame[REPORT_OFS_BITMAP] = report.bitmap;
  frame[REPORT_OFS_EPOCH] = report.epoch;
  for (int queue = 0; queue < NUM_QUEUES; queue++)
    put16(frame, REPORT_OFS_QUEUE_LENGTH + 2 * queue, report.lengths[queue]);
  append_fcs(frame);
  return frame;
}

std::vector<uint8_t> encode_register_req(uint64_t source, uint32_t timestamp, uint8_t flags, uint8_t pending_grants,
                                         uint8_t epoch) {
  std::vector<uint8_t> frame = mpcp_header(MAC_CONTROL_DA, source, OPCODE_REGISTER_REQ, timestamp);
  frame[REQ_OFS_FLAGS] = flags;
  frame[REQ_OFS_PENDING_GRANTS] = pending_grants;
  frame[REQ_OFS_EPOCH] = epoch;
  append_fcs(frame);
  return frame;
}

std::vector<uint8_t> encode_register_ack(uint64_t source, uint32_t timestamp, uint8_t flag, uint8_t epoch,
                                         uint16_t echo_llid, uint16_t echo_sync) {
  std::vector<uint8_t> frame = mpcp_header(MAC_CONTROL_DA, source, OPCODE_REGISTER_ACK, timestamp);
  frame[ACK_OFS_FLAG] = flag;
  frame[ACK_OFS_EPOCH] = epoch;
  put16(frame, ACK_OFS_LLID, echo_llid);
  put16(frame, ACK_OFS_SYNC_TIME, echo_sync);
  append_fcs(frame);
  return frame;
}

bool is_mac_control(const std::vector<uint8_t>& frame) {
  return frame.size() >= 16 && get16(frame, OFS_ETHERTYPE) == ETHERTYPE_MAC_CONTROL;
}

DownstreamMpcp decode_downstream(const std::vector<uint8_t>& frame) {
  DownstreamMpcp message;
  if (frame.size() < OFS_FCS) return message;
  message.destination = get48(frame, OFS_DA);
  message.source = get48(frame, OFS_SA);
  message.opcode = get16(frame, OFS_OPCODE);
  message.timestamp = get32(frame, OFS_TIMESTAMP);
  if (message.opcode == OPCODE_GATE) {
    message.count = frame[GATE_OFS_GRANT_COUNT];
    message.bitmap = frame[GATE_OFS_BITMAP];
    message.force_report = frame[GATE_OFS_FORCE_REPORT];
    message.flags = frame[GATE_OFS_FLAGS];
    message.start = get32(frame, GATE_OFS_START);
    message.length_tq = get16(frame, GATE_OFS_LENGTH);
    message.epoch = frame[GATE_OFS_EPOCH];
    for (int queue = 0; queue < NUM_QUEUES; queue++)
      message.lengths[queue] = get16(frame, GATE_OFS_QUEUE_LENGTH + 2 * queue);
    message.random_range = get16(frame, DISC_OFS_RANDOM_RANGE);
    message.sync_time = get16(frame, DISC_OFS_SYNC_TIME);
  } else if (message.opcode == OPCODE_REGISTER) {
    message.llid = get16(frame, REG_OFS_LLID);
    message.register_flag = frame[REG_OFS_FLAG];
    message.pending_grants = frame[REG_OFS_PENDING_GRANTS];
    message.sync_time = get16(frame, REG_OFS_SYNC_TIME);
    message.epoch = frame[REG_OFS_EPOCH];
  }
  return message;
}

UpstreamClass classify_upstream(const std::vector<uint8_t>& frame, bool truncated, uint16_t llid_sideband) {
  UpstreamClass result;
  result.fcs_good = !truncated && fcs_ok(frame);
  if (frame.size() >= 16 && get16(frame, OFS_ETHERTYPE) == ETHERTYPE_MAC_CONTROL) {
    uint16_t opcode = get16(frame, OFS_OPCODE);
    result.mpcpdu = opcode >= OPCODE_GATE && opcode <= OPCODE_REGISTER_ACK;
    result.opcode = opcode;
  }
  if (!result.mpcpdu) {
    result.good = result.fcs_good;
    return result;
  }

  // Drop reasons in priority order
  bool unicast = llid_sideband < NUM_LLIDS;
  if (truncated) {
    result.drop = Drop::TRUNCATED;
  } else if (frame.size() != MPCPDU_BYTES) {
    result.drop = Drop::LENGTH;
  } else if (!result.fcs_good) {
    result.drop = Drop::FCS;
  } else if (result.opcode == OPCODE_GATE || result.opcode == OPCODE_REGISTER) {
    result.drop = Drop::OPCODE;
  } else {
    bool llid_ok = true;
    bool fields_ok = true;
    if (result.opcode == OPCODE_REPORT) {
      llid_ok = unicast;
      uint8_t bitmap = frame[REPORT_OFS_BITMAP];
      if (frame[REPORT_OFS_QUEUE_COUNT] != popcount8(bitmap)) fields_ok = false;
      for (int queue = 0; queue < NUM_QUEUES; queue++)
        if (!(bitmap >> queue & 1) && get16(frame, REPORT_OFS_QUEUE_LENGTH + 2 * queue) != 0) fields_ok = false;
    } else if (result.opcode == OPCODE_REGISTER_REQ) {
      uint8_t flags = frame[REQ_OFS_FLAGS];
      if (flags == REQ_FLAG_REGISTER) llid_ok = llid_sideband == LLID_BROADCAST;
      if (flags == REQ_FLAG_DEREGISTER) llid_ok = unicast;
      if (flags != REQ_FLAG_REGISTER && flags != REQ_FLAG_DEREGISTER) fields_ok = false;
      if (flags == REQ_FLAG_REGISTER && frame[REQ_OFS_PENDING_GRANTS] == 0) fields_ok = false;
    } else {
      llid_ok = unicast;
      uint8_t flag = frame[ACK_OFS_FLAG];
      if (flag != ACK_FLAG_ACK && flag != ACK_FLAG_NACK) fields_ok = false;
      if (get16(frame, ACK_OFS_LLID) != llid_sideband) fields_ok = false;
    }
    if (!llid_ok) {
      result.drop = Drop::LLID;
    } else if (!fields_ok) {
      result.drop = Drop::FIELDS;
    }
  }
  result.good = result.drop == Drop::NONE;
  return result;
}

std::vector<Beat> to_beats(const std::vector<uint8_t>& frame) {
  std::vector<Beat> beats;
  for (size_t offset = 0; offset < frame.size(); offset += 4) {
    Beat beat;
    for (size_t lane = 0; lane < 4 && offset + lane < frame.size(); lane++) {
      beat.data |= static_cast<uint32_t>(frame[offset + lane]) << (8 * lane);
      beat.keep |= static_cast<uint8_t>(1u << lane);
    }
    beats.push_back(beat);
  }
  return beats;
}

int beats_of(int bytes) { return (bytes + 3) / 4; }

std::vector<uint8_t> make_payload(Rng& rng, int length, uint64_t destination, uint64_t source, uint16_t ethertype) {
  std::vector<uint8_t> frame(length - 4);
  for (auto& byte : frame) byte = static_cast<uint8_t>(rng.next());
  put48(frame, OFS_DA, destination);
  put48(frame, OFS_SA, source);
  put16(frame, OFS_ETHERTYPE, ethertype);
  append_fcs(frame);
  return frame;
}

}  // namespace tb
