// Unit testbench of mo_us_parser
module tb_us_parser;
  import mo_pkg::*;
  import mo_tb_pkg::*;
  import mo_mpcp_pkg::*;

  localparam string NAME = "us_parser";
  localparam int unsigned SEED = 32'h5EED_0A11;
  localparam int unsigned NUM_LLIDS = 200;
  localparam int unsigned RANDOM_BURSTS = 900;
  localparam int unsigned MID_RESETS = 4;
  localparam longint MAX_CYCLES = 4_000_000;

  // Specification values, typed in rather than taken from the packages
  localparam int unsigned PASS_LATENCY = 5;
  localparam int unsigned RESULT_LATENCY_MAX = 4;
  localparam int unsigned RX_LATENCY_CYCLES = 37;
  localparam int unsigned CYCLES_IN_TQ = 5;
  localparam logic [15:0] BROADCAST = 16'h7FFF;

  localparam int unsigned FAULT_FCS = 0;
  localparam int unsigned FAULT_LENGTH = 1;
  localparam int unsigned FAULT_OPCODE = 2;
  localparam int unsigned FAULT_LLID = 3;
  localparam int unsigned FAULT_FIELDS = 4;
  localparam int unsigned FAULTS = 5;

  typedef enum int {
    END_EOF,
    END_CUT_BY_BURST,
    END_CUT_BY_SOF
  } frame_end_e;

  class frame_c;
    int           id;
    byte unsigned bytes           [$];
    wire_llid_t   llid;
    frame_end_e   ending;
    int unsigned  beats;
    bit           truncated;
    bit           all_queues_zero;
    // expected
    bit           mpcpdu;
    bit           fcs_good;
    bit           good;
    bit           dropped;
    drop_reason_e reason;
    int unsigned  faults;
    mpcp_rx_t     decoded;
    bit           stat_expected;
    stat_event_t  counter_event;
  endclass

  typedef struct {
    bit          valid;
    logic [31:0] data;
    logic [3:0]  keep;
    bit          sof;
    bit          eof;
    wire_llid_t  llid;
    bit          burst_end;
    int          frame_id;
    bit          last;
  } slot_t;

  typedef struct {
    longint      cycle;
    logic [31:0] data;
    logic [3:0]  keep;
    bit          sof;
    bit          eof;
    wire_llid_t  llid;
    bit          fcs_err;
  } out_expect_t;

  typedef struct {
    longint      last_cycle;
    int unsigned id;
  } result_expect_t;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;
  time_t                 now;
  logic                  time_jump = 1'b0;
  tq_t                   time_jump_tq;
  slot_t                 cur;

  logic                  us_out_valid;
  logic           [31:0] us_out_data;
  logic           [ 3:0] us_out_keep;
  logic                  us_out_sof;
  logic                  us_out_eof;
  wire_llid_t            us_out_llid;
  logic                  us_out_fcs_err;
  logic                  mpcp_valid;
  mpcp_rx_t              mpcp;
  logic                  frame_valid;
  rx_frame_t             frame;
  logic                  drop_valid;
  drop_reason_e          drop_reason;
  logic                  stat_valid;
  stat_event_t           stat;

  frame_c                frames                [                $];
  slot_t                 slots                 [                $];
  out_expect_t           out_expect            [                $];
  result_expect_t        frame_expect          [                $];
  result_expect_t        mpcp_expect           [                $];
  result_expect_t        drop_expect           [                $];
  result_expect_t        stat_expect           [                $];

  longint                cycle = 0;
  bit                    done = 1'b0;

  // Coverage and measurements
  int unsigned           reason_seen           [ NUM_DROP_REASONS];
  int unsigned           kind_seen             [                3];
  int unsigned           counter_seen          [NUM_STAT_COUNTERS];
  int unsigned           all_queues_zero_seen;
  int unsigned           payload_good_seen;
  int unsigned           payload_bad_seen;
  int unsigned           payload_cut_seen;
  int unsigned           cut_by_sof_seen;
  int unsigned           beats_out;
  int unsigned           frames_seen;
  int unsigned           resets_done;
  int unsigned           headless_beats;
  longint                mpcp_latency_max = 0;
  longint                frame_latency_max = 0;

  always #1.6ns clk = ~clk;

  mo_us_parser #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .now_i           (now),
    .us_in_valid_i   (cur.valid),
    .us_in_data_i    (cur.data),
    .us_in_keep_i    (cur.keep),
    .us_in_sof_i     (cur.sof),
    .us_in_eof_i     (cur.eof),
    .us_in_llid_i    (cur.llid),
    .us_burst_end_i  (cur.burst_end),
    .us_out_valid_o  (us_out_valid),
    .us_out_data_o   (us_out_data),
    .us_out_keep_o   (us_out_keep),
    .us_out_sof_o    (us_out_sof),
    .us_out_eof_o    (us_out_eof),
    .us_out_llid_o   (us_out_llid),
    .us_out_fcs_err_o(us_out_fcs_err),
    .mpcp_valid_o    (mpcp_valid),
    .mpcp_o          (mpcp),
    .frame_valid_o   (frame_valid),
    .frame_o         (frame),
    .drop_valid_o    (drop_valid),
    .drop_reason_o   (drop_reason),
    .stat_valid_o    (stat_valid),
    .stat_o          (stat)
  );

  function automatic void fail(string reason);
    $display("FAIL %s: %s", NAME, reason);
    $fatal(1, reason);
  endfunction

  function automatic void check_crc_reference();
    byte unsigned text[$];
    string check_string;
    check_string = "123456789";
    for (int index = 0; index < check_string.len(); index++) begin
      text.push_back(check_string[index]);
    end
    if (crc32_of(text, text.size()) != 32'hCBF4_3926) fail("CRC reference self-check");
  endfunction

  // Time arithmetic in plain cycles
  function automatic time_t minus_cycles(time_t value, int unsigned cycles);
    longint unsigned span;
    longint unsigned total;
    time_t result;
    span = longint'(CYCLES_IN_TQ) << 32;
    total = longint'(value.tq) * CYCLES_IN_TQ + longint'(value.phase);
    total = (total + span - longint'(cycles)) % span;
    result.tq = tq_t'(total / longint'(CYCLES_IN_TQ));
    result.phase = phase_t'(total % longint'(CYCLES_IN_TQ));
    return result;
  endfunction

  // Frame builders
  function automatic frame_c new_frame(wire_llid_t llid);
    frame_c frame_object;
    frame_object = new();
    frame_object.id = frames.size();
    frame_object.llid = llid;
    frame_object.ending = END_EOF;
    frames.push_back(frame_object);
    return frame_object;
  endfunction

  function automatic void put8(frame_c frame_object, int offset, logic [7:0] value);
    frame_object.bytes[offset] = value;
  endfunction

  function automatic void put16(frame_c frame_object, int offset, logic [15:0] value);
    frame_object.bytes[offset]   = value[15:8];
    frame_object.bytes[offset+1] = value[7:0];
  endfunction

  function automatic void put32(frame_c frame_object, int offset, logic [31:0] value);
    put16(frame_object, offset, value[31:16]);
    put16(frame_object, offset + 2, value[15:0]);
  endfunction

  function automatic logic [15:0] get16(frame_c frame_object, int offset);
    return {frame_object.bytes[offset], frame_object.bytes[offset+1]};
  endfunction

  function automatic logic [31:0] get32(frame_c frame_object, int offset);
    return {get16(frame_object, offset), get16(frame_object, offset + 2)};
  endfunction

  function automatic void fill_random(frame_c frame_object, int count);
    frame_object.bytes.delete();
    for (int index = 0; index < count; index++) begin
      frame_object.bytes.push_back(8'(rand32()));
    end
  endfunction

  function automatic void append_fcs(frame_c frame_object, bit corrupt);
    logic [31:0] fcs;
    fcs = crc32_of(frame_object.bytes, frame_object.bytes.size());
    for (int lane = 0; lane < 4; lane++) begin
      frame_object.bytes.push_back(fcs[8*lane+:8]);
    end
    if (corrupt) begin
      int position;
      position = rand_range(0, frame_object.bytes.size() - 1);
      frame_object.bytes[position] ^= 8'(1 << rand_range(0, 7));
    end
  endfunction

  function automatic wire_llid_t unicast_llid();
    return wire_llid_t'(rand_range(0, NUM_LLIDS - 1));
  endfunction

  function automatic wire_llid_t foreign_llid();
    case (rand_range(
        0, 3
    ))
      0: return BROADCAST;
      1: return wire_llid_t'(NUM_LLIDS);
      2: return wire_llid_t'(rand_range(NUM_LLIDS, 255));
      default: return wire_llid_t'(rand_range(256, 65535));
    endcase
  endfunction

  function automatic frame_c build_payload(int length, bit bad_fcs);
    frame_c frame_object;
    logic [15:0] ethertype;
    frame_object = new_frame(chance(80) ? unicast_llid() : foreign_llid());
    fill_random(frame_object, length - 4);
    ethertype = 16'(rand_range(16'h0600, 16'hFFFF));
    if (ethertype == ETHERTYPE_MAC_CONTROL) ethertype = 16'h0800;
    put16(frame_object, OFS_ETHERTYPE, ethertype);
    if (chance(10)) begin
      // MAC control with an opcode outside the MPCP range is ordinary payload
      put16(frame_object, OFS_ETHERTYPE, ETHERTYPE_MAC_CONTROL);
      put16(frame_object, OFS_OPCODE, chance(50) ? 16'h0001 : 16'(rand_range(7, 16'hFFFF)));
    end
    append_fcs(frame_object, bad_fcs);
    return frame_object;
  endfunction

  function automatic int payload_length();
    int pick;
    pick = rand_range(0, 99);
    if (pick < 60) return rand_range(64, 256);
    if (pick < 90) return rand_range(257, 1518);
    return rand_range(1519, MAX_FRAME_BYTES);
  endfunction

  // An MPCPDU with the given opcode, valid unless a fault is asked for. For REGISTER_REQ,
  // variant 0 registers and variant 1 deregisters; for REGISTER_ACK it picks ACK or NACK;
  // for REPORT, variant 1 sets all eight bitmap bits with zero lengths.
  function automatic frame_c build_mpcpdu(logic [15:0] opcode, int variant,
                                          bit [FAULTS-1:0] faults);
    frame_c frame_object;
    wire_llid_t llid;
    logic [7:0] bitmap;
    logic [7:0] flags;
    int length;

    case (opcode)
      OPCODE_REGISTER_REQ: begin
        flags = variant == 0 ? REQ_FLAG_REGISTER : REQ_FLAG_DEREGISTER;
        llid  = variant == 0 ? BROADCAST : unicast_llid();
        if (faults[FAULT_LLID]) begin
          llid = variant == 0 ? (chance(50) ? unicast_llid() : foreign_llid()) : foreign_llid();
          if (variant == 0 && llid == BROADCAST) llid = 16'h0000;
        end
      end
      OPCODE_REPORT, OPCODE_REGISTER_ACK: begin
        llid = faults[FAULT_LLID] ? foreign_llid() : unicast_llid();
      end
      default: llid = chance(50) ? unicast_llid() : foreign_llid();
    endcase

    frame_object = new_frame(llid);
    fill_random(frame_object, FRAME_BYTES - 4);
    put16(frame_object, OFS_DA, MAC_CONTROL_DA[47:32]);
    put32(frame_object, OFS_DA + 2, MAC_CONTROL_DA[31:0]);
    put16(frame_object, OFS_ETHERTYPE, ETHERTYPE_MAC_CONTROL);
    put16(frame_object, OFS_OPCODE, opcode);

    case (opcode)
      OPCODE_REPORT: begin
        bitmap = variant == 1 ? 8'hFF : 8'(rand32());
        put8(frame_object, REPORT_OFS_QUEUE_COUNT, 8'($countones(bitmap)));
        put8(frame_object, REPORT_OFS_BITMAP, bitmap);
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          logic [15:0] queue_length;
          queue_length = '0;
          if (bitmap[queue] && variant != 1) begin
            queue_length = chance(20) ? 16'h0000 : 16'(rand32());
          end
          put16(frame_object, REPORT_OFS_QUEUE_LENGTH + 2 * queue, queue_length);
        end
        frame_object.all_queues_zero = variant == 1;
        if (faults[FAULT_FIELDS]) begin
          if (bitmap == 8'hFF || chance(50)) begin
            put8(frame_object, REPORT_OFS_QUEUE_COUNT, 8'($countones(bitmap)) + 8'(rand_range(1, 255
                 )));
          end else begin
            int queue;
            do queue = rand_range(0, NUM_QUEUES - 1); while (bitmap[queue]);
            put16(frame_object, REPORT_OFS_QUEUE_LENGTH + 2 * queue, 16'(rand_range(1, 16'hFFFF)));
          end
          frame_object.all_queues_zero = 1'b0;
        end
      end
      OPCODE_REGISTER_REQ: begin
        put8(frame_object, REQ_OFS_FLAGS, flags);
        put8(frame_object, REQ_OFS_PENDING_GRANTS, 8'(rand_range(1, 255)));
        if (faults[FAULT_FIELDS]) begin
          if (variant == 0 && chance(50)) begin
            put8(frame_object, REQ_OFS_PENDING_GRANTS, 8'h00);
          end else begin
            do flags = 8'(rand32()); while (flags inside {REQ_FLAG_REGISTER, REQ_FLAG_DEREGISTER});
            put8(frame_object, REQ_OFS_FLAGS, flags);
          end
        end
      end
      OPCODE_REGISTER_ACK: begin
        put8(frame_object, ACK_OFS_FLAG, variant == 0 ? ACK_FLAG_ACK : ACK_FLAG_NACK);
        put16(frame_object, ACK_OFS_LLID, llid);
        if (faults[FAULT_FIELDS]) begin
          if (chance(50)) begin
            put8(frame_object, ACK_OFS_FLAG, 8'(rand_range(2, 255)));
          end else begin
            put16(frame_object, ACK_OFS_LLID, llid ^ 16'(rand_range(1, 16'hFFFF)));
          end
        end
      end
      default: ;
    endcase

    if (faults[FAULT_OPCODE]) begin
      put16(frame_object, OFS_OPCODE, chance(50) ? OPCODE_GATE : OPCODE_REGISTER);
    end
    if (faults[FAULT_LENGTH]) begin
      do
      length = chance(50) ? rand_range(20, 200) : rand_range(60, 68);
      while (length == FRAME_BYTES);
      while (frame_object.bytes.size() > length - 4) void'(frame_object.bytes.pop_back());
      while (frame_object.bytes.size() < length - 4) frame_object.bytes.push_back(8'(rand32()));
    end
    append_fcs(frame_object, faults[FAULT_FCS]);
    return frame_object;
  endfunction

  function automatic frame_c random_mpcpdu();
    bit [FAULTS-1:0] faults;
    logic [15:0] opcode;
    int pick;
    pick = rand_range(0, 99);
    if (pick < 40) opcode = OPCODE_REPORT;
    else if (pick < 65) opcode = OPCODE_REGISTER_REQ;
    else if (pick < 90) opcode = OPCODE_REGISTER_ACK;
    else opcode = chance(50) ? OPCODE_GATE : OPCODE_REGISTER;
    for (int fault = 0; fault < FAULTS; fault++) begin
      faults[fault] = chance(12);
    end
    return build_mpcpdu(
        opcode, opcode == OPCODE_REPORT ? (chance(10) ? 1 : 0) : rand_range(0, 1), faults
    );
  endfunction

  // Reference model: classification, drop reason, decode and counters from the bytes
  function automatic void evaluate(frame_c frame_object);
    int delivered;
    logic [15:0] opcode;
    logic [7:0] byte20;
    logic [7:0] byte21;
    logic [7:0] bitmap;
    bit llid_bad;
    bit fields_bad;
    bit unicast;
    int length;

    length = frame_object.bytes.size();
    delivered = frame_object.truncated ? 4 * frame_object.beats : length;
    opcode = get16(frame_object, OFS_OPCODE);
    frame_object.mpcpdu = delivered >= 16 && get16(frame_object, OFS_ETHERTYPE) ==
        ETHERTYPE_MAC_CONTROL && opcode >= OPCODE_GATE && opcode <= OPCODE_REGISTER_ACK;
    frame_object.fcs_good = !frame_object.truncated && length >= 4 &&
        crc32_of(frame_object.bytes, length - 4) ==
        {frame_object.bytes[length-1], frame_object.bytes[length-2], frame_object.bytes[length-3],
         frame_object.bytes[length-4]};
    unicast = 32'(frame_object.llid) < NUM_LLIDS;

    byte20 = length > 21 ? frame_object.bytes[20] : 8'h00;
    byte21 = length > 21 ? frame_object.bytes[21] : 8'h00;
    bitmap = byte21;
    llid_bad = 1'b0;
    fields_bad = 1'b0;
    if (length == FRAME_BYTES)
      case (opcode)
        OPCODE_REPORT: begin
          llid_bad   = !unicast;
          fields_bad = byte20 != 8'($countones(bitmap));
          for (int queue = 0; queue < NUM_QUEUES; queue++) begin
            if (!bitmap[queue] && get16(
                    frame_object, REPORT_OFS_QUEUE_LENGTH + 2 * queue
                ) != 0) begin
              fields_bad = 1'b1;
            end
          end
        end
        OPCODE_REGISTER_REQ: begin
          llid_bad = (byte20 == REQ_FLAG_REGISTER && frame_object.llid != BROADCAST) ||
            (byte20 == REQ_FLAG_DEREGISTER && !unicast);
          fields_bad = !(byte20 inside {REQ_FLAG_REGISTER, REQ_FLAG_DEREGISTER}) ||
            (byte20 == REQ_FLAG_REGISTER && byte21 == 8'h00);
        end
        OPCODE_REGISTER_ACK: begin
          llid_bad = !unicast;
          fields_bad = !(byte20 inside {ACK_FLAG_NACK, ACK_FLAG_ACK}) ||
              get16(frame_object, ACK_OFS_LLID) != frame_object.llid;
        end
        default: ;
      endcase

    frame_object.faults = int'(frame_object.truncated) + int'(length != FRAME_BYTES) +
        int'(!frame_object.fcs_good) + int'(opcode == OPCODE_GATE || opcode == OPCODE_REGISTER) +
        int'(llid_bad) + int'(fields_bad);
    frame_object.dropped = 1'b1;
    if (frame_object.truncated) frame_object.reason = DROP_TRUNCATED;
    else if (length != FRAME_BYTES) frame_object.reason = DROP_LENGTH;
    else if (!frame_object.fcs_good) frame_object.reason = DROP_FCS;
    else if (opcode == OPCODE_GATE || opcode == OPCODE_REGISTER) frame_object.reason = DROP_OPCODE;
    else if (llid_bad) frame_object.reason = DROP_LLID;
    else if (fields_bad) frame_object.reason = DROP_FIELDS;
    else frame_object.dropped = 1'b0;
    if (!frame_object.mpcpdu) frame_object.dropped = 1'b0;

    frame_object.good = frame_object.mpcpdu ? !frame_object.dropped :
        !frame_object.truncated && frame_object.fcs_good;

    frame_object.decoded = '0;
    if (frame_object.mpcpdu && !frame_object.dropped) begin
      mpcp_rx_t decoded;
      decoded = '0;
      decoded.llid_wire = frame_object.llid;
      decoded.source_mac = {get16(frame_object, OFS_SA), get32(frame_object, OFS_SA + 2)};
      decoded.timestamp = get32(frame_object, OFS_TIMESTAMP);
      case (opcode)
        OPCODE_REPORT: begin
          decoded.kind   = MPCP_REPORT;
          decoded.bitmap = bitmap;
          decoded.epoch  = frame_object.bytes[REPORT_OFS_EPOCH];
          for (int queue = 0; queue < NUM_QUEUES; queue++) begin
            decoded.lengths[queue] = get16(frame_object, REPORT_OFS_QUEUE_LENGTH + 2 * queue);
          end
        end
        OPCODE_REGISTER_REQ: begin
          decoded.kind = MPCP_REGISTER_REQ;
          decoded.flags = byte20;
          decoded.pending_grants = byte21;
          decoded.epoch = frame_object.bytes[REQ_OFS_EPOCH];
        end
        default: begin
          decoded.kind = MPCP_REGISTER_ACK;
          decoded.flags = byte20;
          decoded.epoch = frame_object.bytes[ACK_OFS_EPOCH];
          decoded.echo_llid = get16(frame_object, ACK_OFS_LLID);
          decoded.echo_sync = get16(frame_object, ACK_OFS_SYNC_TIME);
        end
      endcase
      frame_object.decoded = decoded;
    end

    frame_object.stat_expected = unicast;
    frame_object.counter_event.llid = frame_object.llid[7:0];
    if (!frame_object.mpcpdu && frame_object.good) begin
      frame_object.counter_event.counter = STAT_RX_FRAMES;
      frame_object.counter_event.amount  = 16'(length);
    end else if (!frame_object.mpcpdu) begin
      frame_object.counter_event.counter = STAT_ERRORS;
      frame_object.counter_event.amount  = 16'd1;
    end else begin
      frame_object.counter_event.counter = frame_object.dropped ? STAT_ERRORS : STAT_RX_MPCPDUS;
      frame_object.counter_event.amount  = 16'd1;
    end
  endfunction

  // Stimulus slots, one per cycle
  function automatic slot_t idle_slot();
    slot_t slot;
    slot.valid = 1'b0;
    slot.data = rand32();
    slot.keep = 4'(rand32());
    slot.sof = 1'(rand32());
    slot.eof = 1'(rand32());
    slot.llid = 16'(rand32());
    slot.burst_end = 1'b0;
    slot.frame_id = -1;
    slot.last = 1'b0;
    return slot;
  endfunction

  function automatic void emit_frame(frame_c frame_object);
    int length;
    int total_beats;
    length = frame_object.bytes.size();
    total_beats = (length + 3) / 4;
    frame_object.truncated = frame_object.ending != END_EOF;
    frame_object.beats = frame_object.truncated ? rand_range(1, total_beats - 1) : total_beats;
    if (frame_object.truncated && frame_object.beats < 4 && chance(80)) begin
      frame_object.beats = total_beats > 4 ? rand_range(4, total_beats - 1) : frame_object.beats;
    end
    evaluate(frame_object);
    for (int beat = 0; beat < frame_object.beats; beat++) begin
      slot_t slot;
      slot = idle_slot();
      slot.valid = 1'b1;
      slot.sof = beat == 0;
      slot.last = beat == frame_object.beats - 1;
      slot.eof = slot.last && !frame_object.truncated;
      slot.llid = frame_object.llid;
      slot.frame_id = frame_object.id;
      slot.keep = '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * beat + lane < length) begin
          slot.keep[lane] = 1'b1;
          slot.data[8*lane+:8] = frame_object.bytes[4*beat+lane];
        end
      end
      slots.push_back(slot);
    end
  endfunction

  function automatic void emit_idle(int count);
    for (int index = 0; index < count; index++) slots.push_back(idle_slot());
  endfunction

  // A burst of frames. The last may be cut by the burst end, any other by the next sof.
  function automatic void emit_burst(frame_c burst[$], bit cut_last);
    for (int index = 0; index < burst.size(); index++) begin
      bit last_frame;
      last_frame = index == burst.size() - 1;
      if (last_frame && cut_last) begin
        burst[index].ending = END_CUT_BY_BURST;
      end
      emit_frame(burst[index]);
      if (!last_frame && burst[index].ending != END_CUT_BY_SOF && chance(60)) begin
        emit_idle(rand_range(1, 4));
      end
    end
    if (chance(50)) begin
      slots[slots.size()-1].burst_end = 1'b1;
    end else begin
      slot_t slot;
      slot = idle_slot();
      slot.burst_end = 1'b1;
      slots.push_back(slot);
    end
    emit_idle(rand_range(2, 24));
  endfunction

  function automatic void random_burst();
    frame_c burst[$];
    int count;
    count = rand_range(1, 6);
    for (int index = 0; index < count; index++) begin
      frame_c frame_object;
      if (chance(45)) frame_object = build_payload(payload_length(), chance(15));
      else frame_object = random_mpcpdu();
      if (index < count - 1 && chance(5)) frame_object.ending = END_CUT_BY_SOF;
      burst.push_back(frame_object);
    end
    emit_burst(burst, chance(8));
  endfunction

  function automatic void directed_bursts();
    logic [15:0] opcodes[3];
    frame_c burst[$];
    opcodes = '{OPCODE_REPORT, OPCODE_REGISTER_REQ, OPCODE_REGISTER_ACK};

    // Every kind and variant, clean
    foreach (opcodes[kind]) begin
      for (int variant = 0; variant < 2; variant++) begin
        burst.push_back(build_mpcpdu(opcodes[kind], variant, '0));
      end
    end
    emit_burst(burst, 1'b0);
    burst.delete();

    // Each fault alone on each kind
    for (int fault = 0; fault < FAULTS; fault++) begin
      foreach (opcodes[kind]) begin
        burst.push_back(build_mpcpdu(opcodes[kind], 0, FAULTS'(1) << fault));
      end
      emit_burst(burst, 1'b0);
      burst.delete();
    end
    burst.push_back(build_mpcpdu(OPCODE_GATE, 0, '0));
    burst.push_back(build_mpcpdu(OPCODE_REGISTER, 0, '0));
    emit_burst(burst, 1'b0);
    burst.delete();

    // Truncation by burst end and by a new sof
    burst.push_back(build_mpcpdu(OPCODE_REPORT, 0, '0));
    burst[0].ending = END_CUT_BY_SOF;
    burst.push_back(build_payload(128, 1'b0));
    burst.push_back(build_mpcpdu(OPCODE_REPORT, 1, '0));
    emit_burst(burst, 1'b1);
    burst.delete();

    // Payload, smallest and largest
    burst.push_back(build_payload(64, 1'b0));
    burst.push_back(build_payload(MAX_FRAME_BYTES, 1'b0));
    burst.push_back(build_payload(65, 1'b1));
    emit_burst(burst, 1'b0);
    burst.delete();
  endfunction

  // Monitor and scoreboard
  function automatic void expect_result(ref result_expect_t queue[$], input string what,
                                        input bit seen);
    if (queue.size() == 0) begin
      if (seen) fail($sformatf("cycle %0d: unexpected %s", cycle, what));
      return;
    end
    if (!seen && cycle - queue[0].last_cycle >= longint'(RESULT_LATENCY_MAX)) begin
      fail($sformatf(
           "cycle %0d: no %s for frame %0d (last beat at cycle %0d)",
           cycle,
           what,
           queue[0].id,
           queue[0].last_cycle
           ));
    end
  endfunction

  function automatic void check_outputs();
    result_expect_t expected;
    frame_c frame_object;

    // Pass-through, exact cycle
    if (out_expect.size() != 0 && out_expect[0].cycle < cycle) begin
      fail($sformatf("cycle %0d: payload beat due at %0d missing", cycle, out_expect[0].cycle));
    end
    if (us_out_valid) begin
      if (out_expect.size() == 0 || out_expect[0].cycle != cycle) begin
        fail($sformatf("cycle %0d: unexpected beat on us_out (data %h)", cycle, us_out_data));
      end
      if (us_out_data != out_expect[0].data || us_out_keep != out_expect[0].keep ||
          us_out_sof != out_expect[0].sof || us_out_eof != out_expect[0].eof ||
          us_out_llid != out_expect[0].llid || us_out_fcs_err != out_expect[0].fcs_err) begin
        fail($sformatf(
             "cycle %0d: us_out beat %h/%h sof %0d eof %0d llid %h fcs_err %0d, expected %h/%h sof %0d eof %0d llid %h fcs_err %0d",
             cycle,
             us_out_data,
             us_out_keep,
             us_out_sof,
             us_out_eof,
             us_out_llid,
             us_out_fcs_err,
             out_expect[0].data,
             out_expect[0].keep,
             out_expect[0].sof,
             out_expect[0].eof,
             out_expect[0].llid,
             out_expect[0].fcs_err
             ));
      end
      void'(out_expect.pop_front());
      beats_out++;
    end else if (out_expect.size() != 0 && out_expect[0].cycle == cycle) begin
      fail($sformatf("cycle %0d: payload beat missing on us_out", cycle));
    end

    // Per-frame result
    expect_result(frame_expect, "frame result", frame_valid);
    if (frame_valid) begin
      expected = frame_expect.pop_front();
      frame_object = frames[expected.id];
      if (frame.good != frame_object.good || frame.mpcpdu != frame_object.mpcpdu) begin
        fail($sformatf(
             "cycle %0d: frame %0d result good %0d mpcpdu %0d, expected %0d %0d",
             cycle,
             expected.id,
             frame.good,
             frame.mpcpdu,
             frame_object.good,
             frame_object.mpcpdu
             ));
      end
      frame_latency_max = cycle - expected.last_cycle > frame_latency_max ?
          cycle - expected.last_cycle : frame_latency_max;
      frames_seen++;
      if (!frame_object.mpcpdu) begin
        if (frame_object.truncated) payload_cut_seen++;
        else if (frame_object.good) payload_good_seen++;
        else begin
          payload_bad_seen++;
          payload_bad_fcs_c : cover (1'b1);
        end
      end
      if (frame_object.ending == END_CUT_BY_SOF) cut_by_sof_seen++;
    end

    // Drops
    expect_result(drop_expect, "drop", drop_valid);
    if (drop_valid) begin
      expected = drop_expect.pop_front();
      frame_object = frames[expected.id];
      if (drop_reason != frame_object.reason) begin
        fail($sformatf(
             "cycle %0d: frame %0d drop reason %s, expected %s",
             cycle,
             expected.id,
             drop_reason.name(),
             frame_object.reason.name()
             ));
      end
      reason_seen[drop_reason]++;

      // Harness cover records
      case (drop_reason)
        DROP_FCS:       drop_fcs_c : cover (1'b1);
        DROP_LENGTH:    drop_length_c : cover (1'b1);
        DROP_TRUNCATED: drop_truncated_c : cover (1'b1);
        DROP_OPCODE:    drop_opcode_c : cover (1'b1);
        DROP_FIELDS:    drop_fields_c : cover (1'b1);
        DROP_LLID:      drop_llid_c : cover (1'b1);
        default: ;
      endcase
      if (frame_object.faults > 1) two_reasons_c : cover (1'b1);
    end

    // Decoded MPCPDUs
    expect_result(mpcp_expect, "decoded MPCPDU", mpcp_valid);
    if (mpcp_valid) begin
      expected = mpcp_expect.pop_front();
      frame_object = frames[expected.id];
      if (mpcp != frame_object.decoded) begin
        fail($sformatf(
             "cycle %0d: frame %0d decoded\n  %p\nexpected\n  %p",
             cycle,
             expected.id,
             mpcp,
             frame_object.decoded
             ));
      end
      mpcp_latency_max = cycle - expected.last_cycle > mpcp_latency_max ?
          cycle - expected.last_cycle : mpcp_latency_max;
      kind_seen[mpcp.kind]++;
      if (frame_object.all_queues_zero) all_queues_zero_seen++;
    end

    // Counters
    expect_result(stat_expect, "stat event", stat_valid);
    if (stat_valid) begin
      expected = stat_expect.pop_front();
      frame_object = frames[expected.id];
      if (stat != frame_object.counter_event) begin
        fail($sformatf(
             "cycle %0d: frame %0d stat llid %0d counter %s amount %0d, expected %0d %s %0d",
             cycle,
             expected.id,
             stat.llid,
             stat.counter.name(),
             stat.amount,
             frame_object.counter_event.llid,
             frame_object.counter_event.counter.name(),
             frame_object.counter_event.amount
             ));
      end
      counter_seen[stat.counter]++;
    end
  endfunction

  function automatic void record_input();
    frame_c frame_object;
    result_expect_t expected;
    if (cur.valid && cur.frame_id < 0) headless_beats++;
    if (!cur.valid || cur.frame_id < 0) return;
    frame_object = frames[cur.frame_id];
    if (cur.sof) begin
      frame_object.decoded.arrival = minus_cycles(now, RX_LATENCY_CYCLES);
    end
    if (!frame_object.mpcpdu) begin
      out_expect.push_back('{cycle: cycle + longint'(PASS_LATENCY), data: cur.data,
                           keep: cur.keep, sof: cur.sof, eof: cur.last, llid: cur.llid,
                           fcs_err: cur.last && !frame_object.good});
    end
    if (cur.last) begin
      expected = '{last_cycle: cycle, id: frame_object.id};
      frame_expect.push_back(expected);
      if (frame_object.mpcpdu && frame_object.dropped) drop_expect.push_back(expected);
      if (frame_object.mpcpdu && !frame_object.dropped) mpcp_expect.push_back(expected);
      if (frame_object.stat_expected) stat_expect.push_back(expected);
    end
  endfunction

  function automatic void flush_expectations();
    out_expect.delete();
    frame_expect.delete();
    mpcp_expect.delete();
    drop_expect.delete();
    stat_expect.delete();
  endfunction

  always @(posedge clk) begin
    if (!done) begin
      if (!rst_n) begin
        if (us_out_valid || mpcp_valid || frame_valid || drop_valid || stat_valid) begin
          fail($sformatf("cycle %0d: output valid in reset", cycle));
        end
        flush_expectations();
      end else begin
        check_outputs();
        record_input();
      end
      if (cycle > MAX_CYCLES) fail("watchdog: cycle limit reached");
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Time base model
  always @(posedge clk) begin
    if (time_jump) begin
      now <= '{tq: time_jump_tq, phase: '0};
    end else if (now.phase == phase_t'(CYCLES_IN_TQ - 1)) begin
      now <= '{tq: now.tq + 1, phase: '0};
    end else begin
      now.phase <= now.phase + 1'b1;
    end
  end

  // Driver
  task automatic drive(int limit);
    int count;
    count = 0;
    while (slots.size() != 0 && (limit < 0 || count < limit)) begin
      @(posedge clk);
      cur <= slots.pop_front();
      count++;
    end
  endtask

  function automatic slot_t next_slot();
    return slots.size() != 0 ? slots.pop_front() : idle_slot();
  endfunction

  // Every other reset the PCS goes on sending through it, so the rest of the frame it was
  // in arrives headless and must vanish. The others start a new frame in the first cycle
  // after reset.
  task automatic reset_in_traffic();
    int limit;
    bit keep_stream;
    keep_stream = resets_done % 2 == 1;
    random_burst();
    random_burst();
    limit = rand_range(1, slots.size() - 1);
    if (keep_stream) begin
      // Land inside a frame with beats left over once the reset is gone
      for (int start = limit; start + 8 < slots.size(); start++) begin
        bit inside_frame;
        inside_frame = 1'b1;
        for (int index = start; index < start + 8; index++) begin
          if (!slots[index].valid || slots[index].sof) inside_frame = 1'b0;
        end
        if (inside_frame) begin
          limit = start;
          break;
        end
      end
    end
    drive(limit);
    @(posedge clk);
    rst_n <= 1'b0;
    cur   <= keep_stream ? next_slot() : idle_slot();
    repeat (rand_range(
        0, 4
    )) begin
      @(posedge clk);
      cur <= keep_stream ? next_slot() : idle_slot();
    end
    if (keep_stream) begin
      for (int index = 0; index < slots.size(); index++) begin
        if (slots[index].valid && slots[index].sof) break;
        slots[index].frame_id = -1;
      end
    end else begin
      slots.delete();
      random_burst();
    end
    @(posedge clk);
    rst_n <= 1'b1;
    cur   <= next_slot();
    resets_done++;
  endtask

  initial begin
    int unsigned seed_argument;
    rng_state = SEED;
    if ($value$plusargs("seed=%d", seed_argument))
      rng_state = SEED ^ (seed_argument * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = SEED;
    check_crc_reference();
    now = '{tq: 32'h0000_0001, phase: 3'd3};
    time_jump_tq = '0;
    cur = idle_slot();
    #100ps rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed_bursts();
    drive(-1);
    for (int burst = 0; burst < RANDOM_BURSTS; burst++) begin
      random_burst();
      drive(-1);
      if (burst % (RANDOM_BURSTS / (MID_RESETS + 1)) == RANDOM_BURSTS / (MID_RESETS + 1) - 1 &&
          resets_done < MID_RESETS) begin
        reset_in_traffic();
        drive(-1);
      end
      if (burst == RANDOM_BURSTS / 2) begin
        // Arrival stamps across the 32-bit wrap
        @(posedge clk);
        time_jump    <= 1'b1;
        time_jump_tq <= 32'hFFFF_FF00;
        @(posedge clk);
        time_jump <= 1'b0;
      end
    end
    emit_idle(40);
    drive(-1);
    @(posedge clk);

    if (out_expect.size() != 0 || frame_expect.size() != 0 || mpcp_expect.size() != 0 ||
        drop_expect.size() != 0 || stat_expect.size() != 0) begin
      fail("expected outputs still pending at the end");
    end
    for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
      if (reason_seen[reason] < 5)
        fail($sformatf("drop reason %0d seen %0d times", reason, reason_seen[reason]));
    end
    foreach (kind_seen[kind]) begin
      if (kind_seen[kind] < 5)
        fail($sformatf("MPCPDU kind %0d seen %0d times", kind, kind_seen[kind]));
    end
    if (counter_seen[STAT_RX_FRAMES] == 0 || counter_seen[STAT_RX_MPCPDUS] == 0 ||
        counter_seen[STAT_ERRORS] == 0) begin
      fail("a parser counter was never hit");
    end
    if (all_queues_zero_seen == 0) fail("REPORT with all bits and zero lengths never decoded");
    if (payload_good_seen == 0 || payload_bad_seen == 0 || payload_cut_seen == 0) begin
      fail("payload good, bad or truncated case never seen");
    end
    if (cut_by_sof_seen == 0) fail("truncation by a new sof never seen");
    if (resets_done != MID_RESETS) fail("resets in traffic not all done");
    if (headless_beats == 0) fail("no headless beats after a reset");
    if (mpcp_latency_max > longint'(RESULT_LATENCY_MAX))
      fail("decoded MPCPDU latency over the limit");

    $display("%s: %0d frames, %0d payload beats out, %0d resets in traffic, %0d headless beats",
             NAME, frames_seen, beats_out, resets_done, headless_beats);
    $display("%s: drops FCS %0d LENGTH %0d TRUNCATED %0d OPCODE %0d FIELDS %0d LLID %0d", NAME,
             reason_seen[DROP_FCS], reason_seen[DROP_LENGTH], reason_seen[DROP_TRUNCATED],
             reason_seen[DROP_OPCODE], reason_seen[DROP_FIELDS], reason_seen[DROP_LLID]);
    $display("%s: decoded REPORT %0d REGISTER_REQ %0d REGISTER_ACK %0d", NAME,
             kind_seen[MPCP_REPORT], kind_seen[MPCP_REGISTER_REQ], kind_seen[MPCP_REGISTER_ACK]);
    $display("%s: payload good %0d bad %0d truncated %0d", NAME, payload_good_seen,
             payload_bad_seen, payload_cut_seen);
    $display("%s: pass-through latency %0d cycles, last beat to mpcp_valid_o %0d cycles", NAME,
             PASS_LATENCY, mpcp_latency_max);
    done = 1'b1;
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
