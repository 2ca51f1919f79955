// Upstream parser: passes payload frames to the MAC and pulls MPCPDUs out of the stream.
// Every beat runs through a five-stage delay line. The EtherType and opcode sit in beat 3,
// which we see while beat 0 is still in stage 3, so the beats of an MPCPDU are marked before
// any of them can leave. A frame is judged in the cycle after its last beat from the running
// CRC and the fields captured on the way, and its results leave one cycle later.
module mo_us_parser
  import mo_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  time_t               now_i,
  // upstream from PCS
  input  logic                us_in_valid_i,
  input  logic         [31:0] us_in_data_i,
  input  logic         [ 3:0] us_in_keep_i,
  input  logic                us_in_sof_i,
  input  logic                us_in_eof_i,
  input  wire_llid_t          us_in_llid_i,
  input  logic                us_burst_end_i,
  // upstream to MAC
  output logic                us_out_valid_o,
  output logic         [31:0] us_out_data_o,
  output logic         [ 3:0] us_out_keep_o,
  output logic                us_out_sof_o,
  output logic                us_out_eof_o,
  output wire_llid_t          us_out_llid_o,
  output logic                us_out_fcs_err_o,
  // decoded MPCPDUs
  output logic                mpcp_valid_o,
  output mpcp_rx_t            mpcp_o,
  // per-frame result
  output logic                frame_valid_o,
  output rx_frame_t           frame_o,
  // drops
  output logic                drop_valid_o,
  output drop_reason_e        drop_reason_o,
  // counters
  output logic                stat_valid_o,
  output stat_event_t         stat_o
);

  `include "mo_assert.svh"

  import mo_mpcp_pkg::*;
  import mo_crc32_pkg::crc32_step;

  localparam int unsigned BEAT_BYTES = 4;
  localparam int unsigned BEAT_COUNT_W = 5;
  localparam int unsigned BYTE_COUNT_W = STAT_AMOUNT_W;
  localparam int unsigned KEEP_COUNT_W = 3;
  localparam int unsigned LENGTH_BEATS = NUM_QUEUES * QLEN_W / 32;

  // Beat positions of the captured fields
  localparam logic [BEAT_COUNT_W-1:0] SA_HIGH_BEAT = BEAT_COUNT_W'(OFS_SA / BEAT_BYTES);
  localparam logic [BEAT_COUNT_W-1:0] SA_LOW_BEAT = SA_HIGH_BEAT + 1'b1;
  localparam logic [BEAT_COUNT_W-1:0] CLASS_BEAT = BEAT_COUNT_W'(OFS_ETHERTYPE / BEAT_BYTES);
  localparam logic [BEAT_COUNT_W-1:0] STAMP_BEAT = BEAT_COUNT_W'(TIMESTAMP_BEAT);
  localparam logic [BEAT_COUNT_W-1:0] FIELD_BEAT =
      BEAT_COUNT_W'(REPORT_OFS_QUEUE_COUNT / BEAT_BYTES);
  localparam logic [BEAT_COUNT_W-1:0] LENGTH_BEAT =
      BEAT_COUNT_W'(REPORT_OFS_QUEUE_LENGTH / BEAT_BYTES);
  localparam logic [BEAT_COUNT_W-1:0] FRAME_BEATS = BEAT_COUNT_W'(MPCPDU_BEATS);
  localparam logic [BEAT_COUNT_W-1:0] BEAT_COUNT_OVER = FRAME_BEATS + 1'b1;

  localparam time_t RX_LATENCY = '{
    tq: PCS_RX_LATENCY_CYCLES / CYCLES_PER_TQ,
    phase: PHASE_W'(PCS_RX_LATENCY_CYCLES % CYCLES_PER_TQ)
  };
  localparam wire_llid_t LLID_LIMIT = WIRE_LLID_W'(NUM_LLIDS);

  `MO_STATIC_ASSERT(NUM_LLIDS >= 1 && NUM_LLIDS <= MAX_LLIDS,
                    "mo_us_parser: NUM_LLIDS out of range")

  typedef logic [31:0] beat_data_t;

  typedef struct packed {
    beat_data_t data;
    logic [3:0] keep;
    logic       sof;
    logic       eof;
    wire_llid_t llid;
    logic       fcs_error;
  } pass_beat_t;

  // Input beat
  logic                               open_q;
  logic                               accept;
  logic                               closes;
  logic         [   BEAT_COUNT_W-1:0] beat_count_q;
  logic         [   BEAT_COUNT_W-1:0] beat_index;
  logic         [   KEEP_COUNT_W-1:0] keep_bytes;
  logic         [   BYTE_COUNT_W-1:0] byte_count_q;
  logic         [     BYTE_COUNT_W:0] byte_sum;

  // Delay line, stage k holds the beat that was on us_in k cycles ago
  logic         [  US_PASS_LATENCY:1] stage_valid_q;
  logic         [US_PASS_LATENCY-1:1] stage_mpcpdu_q;
  pass_beat_t   [  US_PASS_LATENCY:1] stage_beat_q;
  pass_beat_t                         closed_beat;
  logic                               last_closes_q;

  // Classification
  logic         [               15:0] ethertype;
  logic         [               15:0] opcode;
  logic                               control_header;
  logic                               class_beat;
  logic                               mpcpdu_q;
  mpcp_kind_e                         kind_d;
  mpcp_kind_e                         kind_q;
  logic                               opcode_bad_d;
  logic                               opcode_bad_q;

  // Running FCS check
  logic         [               31:0] crc_q;
  logic         [               31:0] crc_next;
  logic                               residue_ok_q;

  // Captured fields
  wire_llid_t                         frame_llid_q;
  logic                               unicast_q;
  time_t                              sof_time_q;
  time_t                              arrival_q;
  logic         [               15:0] sa_high_q;
  logic         [               31:0] sa_low_q;
  logic         [               31:0] stamp_q;
  logic         [               31:0] field_word_q;
  beat_data_t   [   LENGTH_BEATS-1:0] length_beat_q;

  // Field decode and checks
  logic         [                7:0] field_byte0;
  logic         [                7:0] field_byte1;
  logic         [                7:0] field_byte2;
  wire_llid_t                         echo_llid;
  qmask_t                             bitmap;
  qlens_t                             lengths;
  qmask_t                             unexpected_length;
  logic         [                7:0] bitmap_count;
  logic                               register_flag;
  logic                               deregister_flag;
  logic                               llid_bad_d;
  logic                               llid_bad_q;
  logic                               fields_bad_d;
  logic                               fields_bad_q;
  mpcp_rx_t                           decoded;

  // Frame result
  logic                               frame_done;
  logic                               truncated;
  logic                               length_ok;
  logic                               drop;
  drop_reason_e                       reason;
  logic                               frame_good;

  // Input beat

  assign accept = us_in_valid_i && (us_in_sof_i || open_q);
  assign closes = us_in_eof_i || us_burst_end_i;
  assign beat_index = us_in_sof_i ? '0 : beat_count_q;
  assign keep_bytes = KEEP_COUNT_W'(unsigned'($countones(us_in_keep_i)));
  assign byte_sum = {1'b0, byte_count_q} + (BYTE_COUNT_W + 1)'(keep_bytes);

  // A frame stays open only while its beats come in consecutive cycles, so a missing beat
  // truncates it just like a burst end does. Beats outside an open frame are ignored until
  // the next sof, which is how a frame cut by reset is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      beat_count_q  <= '0;
      last_closes_q <= 1'b0;
      unicast_q     <= 1'b0;
    end else begin
      open_q <= accept && !closes;
      if (accept) begin
        beat_count_q  <= (beat_index == BEAT_COUNT_OVER) ? BEAT_COUNT_OVER : beat_index + 1'b1;
        last_closes_q <= closes;
      end
      if (accept && us_in_sof_i) begin
        unicast_q <= us_in_llid_i < LLID_LIMIT;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      if (us_in_sof_i) begin
        byte_count_q <= BYTE_COUNT_W'(keep_bytes);
      end else begin
        byte_count_q <= byte_sum[BYTE_COUNT_W] ? '1 : byte_sum[BYTE_COUNT_W-1:0];
      end
    end
  end

  // Classification
  assign ethertype = beat_field16(us_in_data_i, OFS_ETHERTYPE % BEAT_BYTES);
  assign opcode = beat_field16(us_in_data_i, OFS_OPCODE % BEAT_BYTES);
  assign control_header = ethertype == ETHERTYPE_MAC_CONTROL && opcode >= OPCODE_FIRST &&
      opcode <= OPCODE_LAST;
  assign class_beat = accept && beat_index == CLASS_BEAT && us_in_keep_i == '1 && control_header;

  always_comb begin
    kind_d = MPCP_REPORT;
    opcode_bad_d = 1'b0;
    case (opcode)
      OPCODE_REPORT:       kind_d = MPCP_REPORT;
      OPCODE_REGISTER_REQ: kind_d = MPCP_REGISTER_REQ;
      OPCODE_REGISTER_ACK: kind_d = MPCP_REGISTER_ACK;
      default:             opcode_bad_d = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpcpdu_q     <= 1'b0;
      kind_q       <= MPCP_REPORT;
      opcode_bad_q <= 1'b0;
    end else if (accept) begin
      mpcpdu_q <= !us_in_sof_i && (mpcpdu_q || class_beat);
      if (class_beat) begin
        kind_q       <= kind_d;
        opcode_bad_q <= opcode_bad_d;
      end
    end
  end

  // Delay line
  // Classification marks the incoming beat and the three in stages 1 to 3, which are beats
  // 2 to 0 of the same frame because its beats arrive back to back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= '0;
      stage_mpcpdu_q <= '0;
    end else begin
      stage_valid_q[1]  <= accept;
      stage_mpcpdu_q[1] <= accept && !us_in_sof_i && (mpcpdu_q || class_beat);
      for (int unsigned stage = 2; stage < US_PASS_LATENCY; stage++) begin
        stage_valid_q[stage]  <= stage_valid_q[stage-1];
        stage_mpcpdu_q[stage] <= stage_mpcpdu_q[stage-1] || class_beat;
      end
      stage_valid_q[US_PASS_LATENCY] <= stage_valid_q[US_PASS_LATENCY-1] &&
          !stage_mpcpdu_q[US_PASS_LATENCY-1];
    end
  end

  always_ff @(posedge clk_i) begin
    stage_beat_q[1] <= '{
      data: us_in_data_i,
      keep: us_in_keep_i,
      sof: us_in_sof_i,
      eof: us_in_eof_i,
      llid: us_in_llid_i,
      fcs_error: 1'b0
    };
    stage_beat_q[2] <= closed_beat;
    for (int unsigned stage = 3; stage <= US_PASS_LATENCY; stage++) begin
      stage_beat_q[stage] <= stage_beat_q[stage-1];
    end
  end

  // The last beat of a frame gets its end mark and FCS result here, also when truncated
  always_comb begin
    closed_beat           = stage_beat_q[1];
    closed_beat.eof       = frame_done;
    closed_beat.fcs_error = frame_done && !frame_good;
  end

  assign us_out_valid_o = stage_valid_q[US_PASS_LATENCY];
  assign us_out_data_o = stage_beat_q[US_PASS_LATENCY].data;
  assign us_out_keep_o = stage_beat_q[US_PASS_LATENCY].keep;
  assign us_out_sof_o = stage_beat_q[US_PASS_LATENCY].sof;
  assign us_out_eof_o = stage_beat_q[US_PASS_LATENCY].eof;
  assign us_out_llid_o = stage_beat_q[US_PASS_LATENCY].llid;
  assign us_out_fcs_err_o = stage_beat_q[US_PASS_LATENCY].fcs_error;

  // Running FCS check
  assign crc_next = crc32_step(
    us_in_sof_i ? mo_crc32_pkg::INIT : crc_q, us_in_data_i, us_in_keep_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q        <= mo_crc32_pkg::INIT;
      residue_ok_q <= 1'b0;
    end else if (accept) begin
      crc_q        <= crc_next;
      residue_ok_q <= crc_next == mo_crc32_pkg::RESIDUE;
    end
  end

  // Field capture
  always_ff @(posedge clk_i) begin
    if (accept && us_in_sof_i) begin
      frame_llid_q <= us_in_llid_i;
      sof_time_q   <= now_i;
    end
    if (accept && beat_index == SA_HIGH_BEAT) begin
      sa_high_q <= beat_field16(us_in_data_i, OFS_SA % BEAT_BYTES);
    end
    if (accept && beat_index == SA_LOW_BEAT) begin
      sa_low_q <= beat_field32(us_in_data_i);
    end
    if (accept && beat_index == STAMP_BEAT) begin
      stamp_q <= beat_field32(us_in_data_i);
    end
    if (accept && beat_index == FIELD_BEAT) begin
      field_word_q <= us_in_data_i;
    end
    for (int unsigned beat = 0; beat < LENGTH_BEATS; beat++) begin
      if (accept && beat_index == LENGTH_BEAT + BEAT_COUNT_W'(beat)) begin
        length_beat_q[beat] <= us_in_data_i;
      end
    end
    arrival_q <= time_sub(sof_time_q, RX_LATENCY);
  end

  // Field decode
  // Byte 20 is the queue count of a REPORT and the flags of a REGISTER_REQ or REGISTER_ACK,
  // byte 21 the bitmap, the pending grants or the ACK epoch, byte 22 the REPORT or
  // REGISTER_REQ epoch.
  assign field_byte0 = beat_byte(field_word_q, REPORT_OFS_QUEUE_COUNT % BEAT_BYTES);
  assign field_byte1 = beat_byte(field_word_q, REPORT_OFS_BITMAP % BEAT_BYTES);
  assign field_byte2 = beat_byte(field_word_q, REPORT_OFS_EPOCH % BEAT_BYTES);
  assign echo_llid = beat_field16(field_word_q, ACK_OFS_LLID % BEAT_BYTES);
  assign bitmap = field_byte1;
  assign bitmap_count = 8'(unsigned'($countones(bitmap)));
  assign register_flag = field_byte0 == REQ_FLAG_REGISTER;
  assign deregister_flag = field_byte0 == REQ_FLAG_DEREGISTER;

  always_comb begin
    for (int unsigned beat = 0; beat < LENGTH_BEATS; beat++) begin
      lengths[2*beat]   = beat_field16(length_beat_q[beat], 0);
      lengths[2*beat+1] = beat_field16(length_beat_q[beat], 2);
    end
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      unexpected_length[queue] = !bitmap[queue] && lengths[queue] != '0;
    end
  end

  always_comb begin
    decoded            = '0;
    decoded.kind       = kind_q;
    decoded.llid_wire  = frame_llid_q;
    decoded.source_mac = {sa_high_q, sa_low_q};
    decoded.timestamp  = stamp_q;
    decoded.arrival    = arrival_q;
    case (kind_q)
      MPCP_REPORT: begin
        decoded.epoch   = field_byte2;
        decoded.bitmap  = bitmap;
        decoded.lengths = lengths;
      end
      MPCP_REGISTER_REQ: begin
        decoded.flags          = field_byte0;
        decoded.pending_grants = field_byte1;
        decoded.epoch          = beat_byte(field_word_q, REQ_OFS_EPOCH % BEAT_BYTES);
      end
      MPCP_REGISTER_ACK: begin
        decoded.flags     = field_byte0;
        decoded.epoch     = field_byte1;
        decoded.echo_llid = echo_llid;
        decoded.echo_sync = beat_field16(length_beat_q[0], ACK_OFS_SYNC_TIME % BEAT_BYTES);
      end
      default: ;
    endcase
  end

  // Field checks
  // A REGISTER_REQ with unknown flags passes the LLID check and fails on its fields.
  always_comb begin
    llid_bad_d   = 1'b0;
    fields_bad_d = 1'b0;
    case (kind_q)
      MPCP_REPORT: begin
        llid_bad_d   = !unicast_q;
        fields_bad_d = field_byte0 != bitmap_count || |unexpected_length;
      end
      MPCP_REGISTER_REQ: begin
        llid_bad_d   = (register_flag && frame_llid_q != LLID_BROADCAST) ||
            (deregister_flag && !unicast_q);
        fields_bad_d = !(register_flag || deregister_flag) || (register_flag && field_byte1 == '0);
      end
      MPCP_REGISTER_ACK: begin
        llid_bad_d = !unicast_q;
        fields_bad_d = !(field_byte0 inside {ACK_FLAG_NACK, ACK_FLAG_ACK}) ||
            echo_llid != frame_llid_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llid_bad_q   <= 1'b0;
      fields_bad_q <= 1'b0;
    end else begin
      llid_bad_q   <= llid_bad_d;
      fields_bad_q <= fields_bad_d;
    end
  end

  // Frame end
  // The frame registers still hold the frame that ended, even when a new one starts now.
  assign frame_done = stage_valid_q[1] && (last_closes_q || !us_in_valid_i || us_in_sof_i);
  assign truncated  = !stage_beat_q[1].eof;
  assign length_ok  = beat_count_q == FRAME_BEATS && stage_beat_q[1].keep == '1;

  always_comb begin
    drop   = 1'b1;
    reason = DROP_FIELDS;
    if (truncated) begin
      reason = DROP_TRUNCATED;
    end else if (!length_ok) begin
      reason = DROP_LENGTH;
    end else if (!residue_ok_q) begin
      reason = DROP_FCS;
    end else if (opcode_bad_q) begin
      reason = DROP_OPCODE;
    end else if (llid_bad_q) begin
      reason = DROP_LLID;
    end else if (!fields_bad_q) begin
      drop = 1'b0;
    end
  end

  assign frame_good = !truncated && residue_ok_q && !(mpcpdu_q && drop);

  // Results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_o <= 1'b0;
      mpcp_valid_o  <= 1'b0;
      drop_valid_o  <= 1'b0;
      stat_valid_o  <= 1'b0;
    end else begin
      frame_valid_o <= frame_done;
      mpcp_valid_o  <= frame_done && mpcpdu_q && !drop;
      drop_valid_o  <= frame_done && mpcpdu_q && drop;
      stat_valid_o  <= frame_done && unicast_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_done) begin
      frame_o       <= '{good: frame_good, mpcpdu: mpcpdu_q};
      drop_reason_o <= reason;
      mpcp_o        <= decoded;
      stat_o.llid   <= frame_llid_q[LLID_W-1:0];
      if (!mpcpdu_q && frame_good) begin
        stat_o.counter <= STAT_RX_FRAMES;
        stat_o.amount  <= byte_count_q;
      end else if (!mpcpdu_q) begin
        stat_o.counter <= STAT_ERRORS;
        stat_o.amount  <= STAT_AMOUNT_W'(1);
      end else begin
        stat_o.counter <= drop ? STAT_ERRORS : STAT_RX_MPCPDUS;
        stat_o.amount  <= STAT_AMOUNT_W'(1);
      end
    end
  end

  // Assertions
  `MO_ASSERT_KNOWN(us_in_valid_known_a, us_in_valid_i)
  `MO_ASSERT_KNOWN(us_in_beat_known_a, {us_in_data_i, us_in_keep_i, us_in_sof_i, us_in_eof_i,
                                        us_in_llid_i}, us_in_valid_i)
  `MO_ASSERT_KNOWN(us_burst_end_known_a, us_burst_end_i)
  `MO_ASSERT(us_in_keep_contiguous_a,
             us_in_valid_i |-> us_in_keep_i inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})
  `MO_ASSERT(us_in_keep_full_a, us_in_valid_i && !us_in_eof_i |-> us_in_keep_i == '1)

  `MO_ASSERT(class_before_release_a,
             class_beat |-> stage_valid_q[CLASS_BEAT] && stage_beat_q[CLASS_BEAT].sof)
  `MO_ASSERT(mpcpdu_beat_removed_a,
             stage_valid_q[1] && stage_mpcpdu_q[1] |-> ##(US_PASS_LATENCY-1) !us_out_valid_o)
  `MO_ASSERT(us_out_unbroken_a, us_out_valid_o && !us_out_eof_o |=> us_out_valid_o && !us_out_sof_o)
  `MO_ASSERT(us_out_fcs_err_on_eof_a, us_out_valid_o && us_out_fcs_err_o |-> us_out_eof_o)
  `MO_ASSERT_KNOWN(us_out_known_a, {us_out_data_o, us_out_keep_o, us_out_sof_o, us_out_eof_o,
                                    us_out_llid_o, us_out_fcs_err_o}, us_out_valid_o)

  `MO_ASSERT(mpcp_is_good_frame_a, mpcp_valid_o |-> frame_valid_o && frame_o.mpcpdu && frame_o.good)
  `MO_ASSERT(drop_is_bad_frame_a, drop_valid_o |-> frame_valid_o && frame_o.mpcpdu && !frame_o.good)
  `MO_ASSERT(stat_with_frame_a, stat_valid_o |-> frame_valid_o)
  `MO_ASSERT(mpcp_spacing_a, mpcp_valid_o |=> !mpcp_valid_o [* (MPCPDU_BEATS - 1)])
  `MO_ASSERT_KNOWN(results_known_a, {frame_valid_o, mpcp_valid_o, drop_valid_o, stat_valid_o})
  `MO_ASSERT_KNOWN(mpcp_known_a, mpcp_o, mpcp_valid_o)

  `MO_COVER(truncated_mpcpdu_c, drop_valid_o && drop_reason_o == DROP_TRUNCATED)
  `MO_COVER(back_to_back_frames_c, frame_done && us_in_valid_i && us_in_sof_i)

endmodule
