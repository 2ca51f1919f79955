// MPCP house dialect: every frame field and its place on the wire
package mo_mpcp_pkg;

  // Frame
  localparam logic [15:0] ETHERTYPE_MAC_CONTROL = 16'h8808;
  localparam logic [47:0] MAC_CONTROL_DA = 48'h0180_C200_0001;

  // Opcodes
  localparam logic [15:0] OPCODE_GATE = 16'h0002;
  localparam logic [15:0] OPCODE_REPORT = 16'h0003;
  localparam logic [15:0] OPCODE_REGISTER_REQ = 16'h0004;
  localparam logic [15:0] OPCODE_REGISTER = 16'h0005;
  localparam logic [15:0] OPCODE_REGISTER_ACK = 16'h0006;
  localparam logic [15:0] OPCODE_FIRST = OPCODE_GATE;
  localparam logic [15:0] OPCODE_LAST = OPCODE_REGISTER_ACK;

  // Byte offsets common to every MPCPDU (multi-byte fields are sent most significant byte first)
  localparam int unsigned OFS_DA = 0;
  localparam int unsigned OFS_SA = 6;
  localparam int unsigned OFS_ETHERTYPE = 12;
  localparam int unsigned OFS_OPCODE = 14;
  localparam int unsigned OFS_TIMESTAMP = 16;
  localparam int unsigned OFS_FCS = 60;
  localparam int unsigned FRAME_BYTES = 64;
  localparam int unsigned TIMESTAMP_BEAT = OFS_TIMESTAMP / 4;
  localparam int unsigned FCS_BEAT = OFS_FCS / 4;

  // GATE, TDMA and OFDMA
  localparam int unsigned GATE_OFS_GRANT_COUNT = 20;
  localparam int unsigned GATE_OFS_BITMAP = 21;
  localparam int unsigned GATE_OFS_FORCE_REPORT = 22;
  localparam int unsigned GATE_OFS_FLAGS = 23;
  localparam int unsigned GATE_OFS_START = 24;
  localparam int unsigned GATE_OFS_WAIT_TIME = 24;
  localparam int unsigned GATE_OFS_LENGTH = 28;
  localparam int unsigned GATE_OFS_GRANT_TIME = 28;
  localparam int unsigned GATE_OFS_EPOCH = 30;
  localparam int unsigned GATE_OFS_QUEUE_LENGTH = 32;
  localparam int unsigned GATE_OFS_SC_INI = 48;
  localparam int unsigned GATE_OFS_SC_FIN = 49;
  localparam logic [7:0] GATE_FLAG_DISCOVERY = 8'h01;

  // Discovery GATE
  localparam int unsigned DISC_OFS_RANDOM_RANGE = 32;
  localparam int unsigned DISC_OFS_SYNC_TIME = 34;

  // REPORT
  localparam int unsigned REPORT_OFS_QUEUE_COUNT = 20;
  localparam int unsigned REPORT_OFS_BITMAP = 21;
  localparam int unsigned REPORT_OFS_EPOCH = 22;
  localparam int unsigned REPORT_OFS_QUEUE_LENGTH = 24;

  // REGISTER_REQ
  localparam int unsigned REQ_OFS_FLAGS = 20;
  localparam int unsigned REQ_OFS_PENDING_GRANTS = 21;
  localparam int unsigned REQ_OFS_EPOCH = 22;
  localparam logic [7:0] REQ_FLAG_REGISTER = 8'h01;
  localparam logic [7:0] REQ_FLAG_DEREGISTER = 8'h03;

  // REGISTER
  localparam int unsigned REG_OFS_LLID = 20;
  localparam int unsigned REG_OFS_FLAG = 22;
  localparam int unsigned REG_OFS_PENDING_GRANTS = 23;
  localparam int unsigned REG_OFS_SYNC_TIME = 24;
  localparam int unsigned REG_OFS_EPOCH = 26;

  // REGISTER_ACK
  localparam int unsigned ACK_OFS_FLAG = 20;
  localparam int unsigned ACK_OFS_EPOCH = 21;
  localparam int unsigned ACK_OFS_LLID = 22;
  localparam int unsigned ACK_OFS_SYNC_TIME = 24;
  localparam logic [7:0] ACK_FLAG_NACK = 8'h00;
  localparam logic [7:0] ACK_FLAG_ACK = 8'h01;

  // Byte lane helpers: the first byte on the wire is data[7:0]
  function automatic logic [7:0] beat_byte(logic [31:0] beat, int unsigned lane);
    return beat[8*lane+:8];
  endfunction

  // Big-endian 16-bit field starting at lane 0 or 2 of a beat
  function automatic logic [15:0] beat_field16(logic [31:0] beat, int unsigned lane);
    return {beat[8*lane+:8], beat[8*(lane+1)+:8]};
  endfunction

  function automatic logic [31:0] beat_field32(logic [31:0] beat);
    return {beat[7:0], beat[15:8], beat[23:16], beat[31:24]};
  endfunction

  // Inverse of beat_field32: a 32-bit value as it sits in a beat
  function automatic logic [31:0] field32_beat(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Two 16-bit values as they sit in one beat, first at lanes 0-1
  function automatic logic [31:0] field16x2_beat(logic [15:0] first, logic [15:0] second);
    return {second[7:0], second[15:8], first[7:0], first[15:8]};
  endfunction

  // Four bytes as they sit in one beat, first at lane 0
  function automatic logic [31:0] bytes_beat(logic [7:0] b0, logic [7:0] b1, logic [7:0] b2,
                                             logic [7:0] b3);
    return {b3, b2, b1, b0};
  endfunction

endpackage
