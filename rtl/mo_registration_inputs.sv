// Registration inputs: decoded MPCPDUs and drift alarms wait in short FIFOs
// whose heads the arbiter takes as soon as the outputs they need have room.
// An MPCPDU waits in a compact form, with its flags and LLID checked on the
// way in.
module mo_registration_inputs
  import mo_pkg::*;
  import mo_registration_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         enable_i,
  // from parser, tagged with the window check on arrival
  input  logic         mpcp_valid_i,
  input  mpcp_rx_t     mpcp_i,
  input  logic         mpcp_in_window_i,
  output logic         mpcp_head_valid_o,
  output mpcp_entry_t  mpcp_head_o,
  input  logic         mpcp_pop_i,
  output logic         mpcp_busy_o,
  // from ranging
  input  logic         drift_valid_i,
  input  drift_alarm_t drift_i,
  output logic         drift_head_valid_o,
  output drift_alarm_t drift_head_o,
  input  logic         drift_pop_i
);

  `include "mo_assert.svh"

  localparam int unsigned MPCP_DEPTH = 4;
  localparam int unsigned DRIFT_DEPTH = 4;
  localparam int unsigned MIN_MPCP_GAP = 16;
  localparam int unsigned MPCP_COUNT_W = $clog2(MPCP_DEPTH + 1);
  localparam int unsigned DRIFT_COUNT_W = $clog2(DRIFT_DEPTH + 1);
  localparam int unsigned GAP_W = $clog2(MIN_MPCP_GAP + 1);
  localparam wire_llid_t LLID_LIMIT = WIRE_LLID_W'(NUM_LLIDS);

  // Decoded MPCPDUs
  // The flag bit is set for an ACK and for a REGISTER_REQ that registers.
  logic                           mpcp_push;
  logic                           mpcp_push_ready;
  mpcp_entry_t                    mpcp_push_data;
  logic        [MPCP_COUNT_W-1:0] mpcp_count;

  assign mpcp_push = mpcp_valid_i && enable_i;

  always_comb begin
    mpcp_push_data = '0;
    mpcp_push_data.kind = mpcp_i.kind;
    mpcp_push_data.flag_set  = (mpcp_i.kind == MPCP_REGISTER_ACK &&
                                mpcp_i.flags == mo_mpcp_pkg::ACK_FLAG_ACK) ||
                               (mpcp_i.kind == MPCP_REGISTER_REQ &&
                                mpcp_i.flags == mo_mpcp_pkg::REQ_FLAG_REGISTER);
    mpcp_push_data.known = mpcp_i.llid_wire < LLID_LIMIT;
    mpcp_push_data.in_window = mpcp_in_window_i;
    mpcp_push_data.llid = mpcp_i.llid_wire[LLID_W-1:0];
    mpcp_push_data.epoch = mpcp_i.epoch;
    mpcp_push_data.timestamp = mpcp_i.timestamp;
    mpcp_push_data.arrival = mpcp_i.arrival;
    if (mpcp_i.kind == MPCP_REPORT) begin
      mpcp_push_data.payload = {mpcp_i.bitmap, mpcp_i.lengths};
    end else begin
      mpcp_push_data.payload = REPORT_PAYLOAD_W'({mpcp_i.pending_grants, mpcp_i.source_mac});
    end
  end

  mo_fifo #(
    .WIDTH($bits(mpcp_entry_t)),
    .DEPTH(MPCP_DEPTH)
  ) u_mpcp_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(mpcp_push),
    .push_ready_o(mpcp_push_ready),
    .push_data_i (mpcp_push_data),
    .pop_valid_o (mpcp_head_valid_o),
    .pop_ready_i (mpcp_pop_i),
    .pop_data_o  (mpcp_head_o),
    .count_o     (mpcp_count)
  );

  assign mpcp_busy_o = mpcp_valid_i || mpcp_count != '0;

  // Drift alarms
  logic                     drift_push;
  logic                     drift_push_ready;
  logic [DRIFT_COUNT_W-1:0] drift_count;

  assign drift_push = drift_valid_i && enable_i;

  mo_fifo #(
    .WIDTH($bits(drift_alarm_t)),
    .DEPTH(DRIFT_DEPTH)
  ) u_drift_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(drift_push),
    .push_ready_o(drift_push_ready),
    .push_data_i (drift_i),
    .pop_valid_o (drift_head_valid_o),
    .pop_ready_i (drift_pop_i),
    .pop_data_o  (drift_head_o),
    .count_o     (drift_count)
  );

  logic unused_fields;

  assign unused_fields = ^{drift_count, mpcp_i.echo_llid, mpcp_i.echo_sync};

  // Assertions
`ifndef SYNTHESIS
  // Cycles since the last MPCPDU, held at the expected minimum gap
  logic [GAP_W-1:0] mpcp_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpcp_gap_q <= GAP_W'(MIN_MPCP_GAP);
    end else if (mpcp_valid_i) begin
      mpcp_gap_q <= GAP_W'(1);
    end else if (mpcp_gap_q != GAP_W'(MIN_MPCP_GAP)) begin
      mpcp_gap_q <= mpcp_gap_q + 1'b1;
    end
  end
`endif

  `MO_ASSERT_KNOWN(mpcp_valid_known_a, mpcp_valid_i)
  `MO_ASSERT_KNOWN(mpcp_known_a, mpcp_i, mpcp_valid_i)
  `MO_ASSERT_KNOWN(drift_valid_known_a, drift_valid_i)
  `MO_ASSERT_KNOWN(drift_known_a, drift_i, drift_valid_i)

  // The queues hold what arrives at one MPCPDU every 16 cycles, given that
  // every output the head needs drains at that rate
  `MO_ASSERT(mpcp_rate_a, mpcp_valid_i |-> mpcp_gap_q == GAP_W'(MIN_MPCP_GAP))
  `MO_ASSERT(mpcp_no_overflow_a, mpcp_push |-> mpcp_push_ready)
  `MO_ASSERT(drift_no_overflow_a, drift_push |-> drift_push_ready)

  `MO_COVER(mpcp_queue_full_c, mpcp_count == MPCP_COUNT_W'(MPCP_DEPTH))

endmodule
