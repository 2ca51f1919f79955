// Mellen-OLT parameters, types and the structs that pass between units
package mo_pkg;

  // Sizes
  localparam int unsigned MAX_LLIDS = 256;
  localparam int unsigned LLID_W = 8;
  localparam int unsigned NUM_QUEUES = 8;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned TQ_W = 32;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned CYCLES_PER_TQ = 5;
  localparam logic [PHASE_W-1:0] LAST_PHASE = 3'd4;
  localparam int unsigned QLEN_W = 16;
  localparam int unsigned BYTES_W = 20;
  localparam int unsigned RTT_TQ_W = 14;
  localparam int unsigned DUR_TQ_W = 16;
  localparam int unsigned TOKEN_W = 20;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned RATE_FRAC_W = 16;
  localparam int unsigned EXP_DEPTH = 512;
  localparam int unsigned EXP_INDEX_W = 9;
  localparam int unsigned CAL_ENTRIES = 32;
  localparam int unsigned CAL_INDEX_W = 5;
  localparam int unsigned CAL_PHASE_W = 23;
  localparam int unsigned CAL_COUNT_W = CAL_INDEX_W + 1;
  localparam int unsigned NUM_BLOCKS = 64;
  localparam int unsigned BLOCK_W = 6;
  localparam int unsigned GENERATION_W = 4;
  localparam int unsigned WIRE_LLID_W = 16;
  localparam int unsigned MAC_W = 48;
  localparam int unsigned STAT_AMOUNT_W = 16;
  localparam int unsigned TABLE_READ_LATENCY = 4;
  localparam int unsigned NUM_STAT_SOURCES = 7;

  // Wire LLIDs
  localparam logic [WIRE_LLID_W-1:0] LLID_BROADCAST = 16'h7FFF;

  // PCS latencies, as seen at the block's ports
  localparam int unsigned PCS_TX_LATENCY_TQ = 8;
  localparam int unsigned PCS_RX_LATENCY_CYCLES = 37;

  // Longest downstream frame and control frame size
  localparam int unsigned MAX_FRAME_BYTES = 9600;
  localparam int unsigned MAX_FRAME_CYCLES = MAX_FRAME_BYTES / 4;
  localparam int unsigned MPCPDU_BYTES = 64;
  localparam int unsigned MPCPDU_BEATS = MPCPDU_BYTES / 4;

  // Every grant carries one REPORT: 64 bytes, preamble and inter-frame gap
  localparam int unsigned REPORT_WIRE_BYTES = 84;

  // Upstream payload latency from us_in to us_out
  localparam int unsigned US_PASS_LATENCY = 5;

  // A GATE this close to its latest egress time is offered first
  localparam int unsigned URGENCY_MARGIN_TQ = 64;

  typedef enum logic {
    VARIANT_TDMA  = 1'b0,
    VARIANT_OFDMA = 1'b1
  } variant_e;

  typedef logic [LLID_W-1:0] llid_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TQ_W-1:0] tq_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [QLEN_W-1:0] qlen_t;
  typedef logic [NUM_QUEUES-1:0] qmask_t;
  typedef qlen_t [NUM_QUEUES-1:0] qlens_t;
  typedef logic [BYTES_W-1:0] bytes_t;
  typedef logic [EXP_INDEX_W-1:0] exp_index_t;
  typedef logic [GENERATION_W-1:0] generation_t;
  typedef logic [MAC_W-1:0] mac_t;
  typedef logic [WIRE_LLID_W-1:0] wire_llid_t;

  // MPCP time in TQ with the cycle phase (0 to 4) inside the TQ
  typedef struct packed {
    tq_t    tq;
    phase_t phase;
  } time_t;

  // Round-trip time in cycles, held as whole TQ and phase
  typedef struct packed {
    logic [RTT_TQ_W-1:0] tq;
    phase_t              phase;
  } rtt_t;

  // Received MPCPDU kinds the OLT acts on
  typedef enum logic [1:0] {
    MPCP_REPORT       = 2'd0,
    MPCP_REGISTER_REQ = 2'd1,
    MPCP_REGISTER_ACK = 2'd2
  } mpcp_kind_e;

  // Parser drop reasons
  typedef enum logic [2:0] {
    DROP_FCS       = 3'd0,
    DROP_LENGTH    = 3'd1,
    DROP_TRUNCATED = 3'd2,
    DROP_OPCODE    = 3'd3,
    DROP_FIELDS    = 3'd4,
    DROP_LLID      = 3'd5
  } drop_reason_e;
  localparam int unsigned NUM_DROP_REASONS = 6;

  // Service classes
  typedef enum logic [1:0] {
    CLASS_DISABLED    = 2'd0,
    CLASS_FIXED       = 2'd1,
    CLASS_ASSURED     = 2'd2,
    CLASS_BEST_EFFORT = 2'd3
  } sla_class_e;

  // Grant kinds on the timeline
  typedef enum logic [2:0] {
    GRANT_DYNAMIC   = 3'd0,
    GRANT_POLL      = 3'd1,
    GRANT_FIXED     = 3'd2,
    GRANT_DISCOVERY = 3'd3,
    GRANT_REG_ACK   = 3'd4,
    GRANT_FRAME     = 3'd5
  } grant_kind_e;

  // Expected-burst completion results
  typedef enum logic [2:0] {
    BURST_ON_TIME = 3'd0,
    BURST_EARLY   = 3'd1,
    BURST_LATE    = 3'd2,
    BURST_MISSING = 3'd3,
    BURST_DROPPED = 3'd4,
    BURST_STALE   = 3'd5
  } burst_result_e;

  // Deregistration causes
  typedef enum logic [2:0] {
    DEREG_ONU_REQUEST = 3'd0,
    DEREG_SOFTWARE    = 3'd1,
    DEREG_WATCHDOG    = 3'd2,
    DEREG_DRIFT       = 3'd3,
    DEREG_ACK_TIMEOUT = 3'd4,
    DEREG_ACK_NACK    = 3'd5
  } dereg_cause_e;

  // Per-LLID counters, one 32-bit field each in the counter word
  typedef enum logic [2:0] {
    STAT_RX_FRAMES   = 3'd0,
    STAT_RX_BYTES    = 3'd1,
    STAT_RX_MPCPDUS  = 3'd2,
    STAT_TX_GATES    = 3'd3,
    STAT_GRANT_BYTES = 3'd4,
    STAT_BURSTS_OK   = 3'd5,
    STAT_BURSTS_BAD  = 3'd6,
    STAT_ERRORS      = 3'd7
  } stat_counter_e;
  localparam int unsigned NUM_STAT_COUNTERS = 8;
  localparam int unsigned STAT_COUNTER_W = 32;

  // Upstream parser to registration: one decoded MPCPDU
  typedef struct packed {
    mpcp_kind_e  kind;
    wire_llid_t  llid_wire;
    mac_t        source_mac;
    tq_t         timestamp;
    time_t       arrival;
    epoch_t      epoch;
    qmask_t      bitmap;
    qlens_t      lengths;
    logic [7:0]  flags;
    logic [7:0]  pending_grants;
    wire_llid_t  echo_llid;
    logic [15:0] echo_sync;
  } mpcp_rx_t;

  // Upstream parser per-frame result, for burst classification in discovery windows
  typedef struct packed {
    logic good;
    logic mpcpdu;
  } rx_frame_t;

  // Registration to ranging: an accepted MPCPDU with its LLID resolved
  typedef struct packed {
    mpcp_kind_e kind;
    llid_t      llid;
    epoch_t     epoch;
    logic       set_reference;
    tq_t        timestamp;
    time_t      arrival;
    qmask_t     bitmap;
    qlens_t     lengths;
  } range_event_t;

  // Ranging to DBA
  typedef struct packed {
    llid_t  llid;
    epoch_t epoch;
    qmask_t bitmap;
    qlens_t lengths;
  } report_t;

  // Ranging to registration
  typedef struct packed {
    llid_t  llid;
    epoch_t epoch;
  } drift_alarm_t;

  // Registration to DBA
  typedef enum logic {
    LLID_ACTIVATE   = 1'b0,
    LLID_DEREGISTER = 1'b1
  } llid_op_e;

  typedef struct packed {
    llid_op_e op;
    llid_t    llid;
    epoch_t   epoch;
  } llid_ctrl_t;

  // DBA or registration to timeline
  typedef struct packed {
    grant_kind_e kind;
    llid_t       llid;
    epoch_t      epoch;
    tag_t        tag;
    qmask_t      bitmap;
    qmask_t      force_report;
    qlens_t      lengths;
    bytes_t      total_bytes;
  } grant_req_t;

  // Timeline to DBA: bytes trimmed off a grant, returned with their tokens
  typedef struct packed {
    llid_t  llid;
    epoch_t epoch;
    bytes_t bytes;
  } refund_t;

  // Registration to timeline: discovery window request
  typedef struct packed {logic [DUR_TQ_W-1:0] length_tq;} discovery_req_t;

  // Timeline to registration: where the window landed at the receiver
  typedef struct packed {
    time_t open_time;
    time_t close_time;
  } discovery_window_t;

  // Timeline to GATE builder
  typedef struct packed {
    grant_kind_e         kind;
    llid_t               llid;
    epoch_t              epoch;
    tag_t                tag;
    qmask_t              bitmap;
    qmask_t              force_report;
    qlens_t              lengths;
    bytes_t              total_bytes;
    tq_t                 start_tq;
    logic [DUR_TQ_W-1:0] length_tq;
    time_t               arrival;
    tq_t                 latest_egress_tq;
    exp_index_t          expect_index;
    generation_t         generation;
    logic                moved;
    logic [BLOCK_W-1:0]  block_first;
    logic [BLOCK_W-1:0]  block_last;
  } gate_desc_t;

  // OFDMA frame records, whose index an OFDMA frame's expected entry carries
  // in its llid field
  localparam int unsigned FRAME_RECORDS = 256;
  localparam int unsigned FRAME_INDEX_W = 8;

  typedef logic [FRAME_INDEX_W-1:0] frame_index_t;

  // OFDMA allocator to timeline: a frame to place
  typedef struct packed {
    frame_index_t        frame;
    logic [DUR_TQ_W-1:0] length_tq;
    logic                moved;
  } ofdma_frame_req_t;

  // Timeline to OFDMA allocator: where the frame landed at the receiver
  typedef struct packed {
    frame_index_t frame;
    time_t        arrival;
  } ofdma_frame_placed_t;

  // Timeline to burst monitor
  typedef struct packed {
    grant_kind_e         kind;
    llid_t               llid;
    epoch_t              epoch;
    tag_t                tag;
    time_t               arrival;
    logic [DUR_TQ_W-1:0] length_tq;
  } expect_t;

  // GATE builder to burst monitor or OFDMA allocator. Only a member cancel
  // carries a generation.
  typedef struct packed {
    exp_index_t  index;
    generation_t generation;
    logic        drop;
  } cancel_t;

  // Burst monitor to DBA and statistics
  typedef struct packed {
    grant_kind_e   kind;
    llid_t         llid;
    epoch_t        epoch;
    tag_t          tag;
    burst_result_e result;
  } completion_t;

  // OFDMA allocator to burst monitor, once a frame's members are completed:
  // whether it was a reservation frame, whether any member was live, and the
  // frame's result
  typedef struct packed {
    logic          reservation;
    logic          live;
    burst_result_e result;
  } frame_verdict_t;

  // Member of an OFDMA reservation frame, taken from its GATE descriptor on
  // the way to the builder. The entry is the frame's place in the burst
  // monitor's reservation list, which the frame's completion carries in its
  // llid field.
  localparam int unsigned RESERVATION_ENTRY_W = EXP_INDEX_W - 1;

  typedef struct packed {
    logic [RESERVATION_ENTRY_W-1:0] entry;
    llid_t                          llid;
    epoch_t                         epoch;
  } reservation_member_t;

  // Burst monitor to registration, at the end of each discovery window
  typedef struct packed {
    logic collision;
    logic any_burst;
  } discovery_result_t;

  // Registration to GATE builder
  typedef enum logic [7:0] {
    REG_FLAG_DEREGISTER = 8'h02,
    REG_FLAG_ACCEPT     = 8'h03,
    REG_FLAG_REFUSE     = 8'h04
  } register_flag_e;

  typedef struct packed {
    wire_llid_t     llid_wire;
    mac_t           destination_mac;
    register_flag_e flag;
    logic [7:0]     pending_grants;
    epoch_t         epoch;
  } register_desc_t;

  // Any unit to statistics
  typedef struct packed {
    llid_t                    llid;
    stat_counter_e            counter;
    logic [STAT_AMOUNT_W-1:0] amount;
  } stat_event_t;

  // Software table entries
  typedef struct packed {
    logic [5:0]         reserved;
    sla_class_e         sla_class;
    logic [QLEN_W-1:0]  excess_cap;
    logic [TOKEN_W-1:0] pir_depth;
    logic [TOKEN_W-1:0] cir_depth;
    logic [RATE_W-1:0]  pir_rate;
    logic [RATE_W-1:0]  cir_rate;
    logic [QLEN_W-1:0]  max_window;
  } sla_entry_t;

  typedef struct packed {
    logic [14:0] reserved;
    logic        enable;
    logic [15:0] service_interval;
    logic [15:0] poll_interval;
    logic [7:0]  force_report;
    logic [7:0]  sla_index;
  } llid_entry_t;

  typedef struct packed {
    logic                   valid;
    llid_t                  llid;
    logic [CAL_PHASE_W-1:0] phase_tq;
    logic [QLEN_W-1:0]      length_bytes;
  } calendar_entry_t;

  // One calendar bank; the valid entries fill indexes 0 to count - 1
  typedef calendar_entry_t [CAL_ENTRIES-1:0] calendar_bank_t;
  typedef logic [CAL_COUNT_W-1:0] cal_count_t;
  // Entries of a bank that begin a block of the placement walker
  typedef logic [CAL_ENTRIES-1:0] cal_starts_t;

  // Time arithmetic

  // a + b, both in TQ and phase
  function automatic time_t time_add(time_t a, time_t b);
    logic [PHASE_W:0] phase_sum;
    time_t result;
    phase_sum = {1'b0, a.phase} + {1'b0, b.phase};
    if (phase_sum > {1'b0, LAST_PHASE}) begin
      result.phase = PHASE_W'(phase_sum - {1'b0, LAST_PHASE} - 1'b1);
      result.tq = a.tq + b.tq + 1'b1;
    end else begin
      result.phase = PHASE_W'(phase_sum);
      result.tq = a.tq + b.tq;
    end
    return result;
  endfunction

  // a - b, both in TQ and phase
  function automatic time_t time_sub(time_t a, time_t b);
    time_t result;
    if (a.phase >= b.phase) begin
      result.phase = a.phase - b.phase;
      result.tq = a.tq - b.tq;
    end else begin
      result.phase = a.phase + LAST_PHASE + 1'b1 - b.phase;
      result.tq = a.tq - b.tq - 1'b1;
    end
    return result;
  endfunction

  // a is strictly before b, modulo 2^32 TQ
  function automatic logic time_before(time_t a, time_t b);
    logic [TQ_W-1:0] difference;
    difference = a.tq - b.tq;
    if (a.tq == b.tq) begin
      return a.phase < b.phase;
    end
    return difference[TQ_W-1];
  endfunction

  function automatic time_t rtt_to_time(rtt_t rtt);
    time_t result;
    result.tq = TQ_W'(rtt.tq);
    result.phase = rtt.phase;
    return result;
  endfunction

  // Cycle of an exact boundary time (TQ with 8 fraction bits), as the time
  // base pulses it. The phase is floor(5 x fraction / 256), taken from the
  // four thresholds.
  localparam int unsigned BOUNDARY_FRACTION_W = 8;

  function automatic time_t exact_to_time(logic [TQ_W+BOUNDARY_FRACTION_W-1:0] exact);
    logic [BOUNDARY_FRACTION_W-1:0] fraction;
    time_t result;
    fraction = exact[BOUNDARY_FRACTION_W-1:0];
    result.tq = exact[TQ_W+BOUNDARY_FRACTION_W-1:BOUNDARY_FRACTION_W];
    result.phase = phase_t'(fraction >= 8'd52) + phase_t'(fraction >= 8'd103) +
                   phase_t'(fraction >= 8'd154) + phase_t'(fraction >= 8'd205);
    return result;
  endfunction

  // Fixed reservations
  // A gap between two reservations holds a minimum grant when the second's
  // scheduled arrival is at least this far after the first's plus its burst.
  // The 2 TQ cover the grant's rounding to a whole TQ (up to 4 cycles) and
  // both reservations' arrivals, each within 2 cycles of its schedule. The
  // swap check counts such gaps and the placement walker never closes one.
  function automatic tq_t min_grant_gap_tq(tq_t min_grant_tq, logic [7:0] guard_tq);
    return min_grant_tq + (tq_t'(guard_tq) << 1) + tq_t'(2);
  endfunction

  function automatic time_t tq_to_time(tq_t tq);
    time_t result;
    result.tq = tq;
    result.phase = '0;
    return result;
  endfunction

endpackage
