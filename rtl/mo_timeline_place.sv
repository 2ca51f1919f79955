// Placement stage of the timeline. The request held here is placed every
// cycle at the tail or at now + RTT + lead, whichever is later, and compared
// with the block of reservations that the placement walker presents, which
// decides whether it is pushed, trimmed, passes the block or waits. With the
// scheduler stopped it is pushed at the tail once no release is in flight. The
// output stage registers the result and clears the stage once the request
// settles.
module mo_timeline_place
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_timeline_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  cfg_t       cfg_i,
  input  time_t      now_i,
  input  logic       running_i,
  input  logic       releases_busy_i,
  // configuration terms
  input  tq_t        trim_span_i,
  // from stage 5
  input  logic       valid_i,
  output logic       take_o,
  input  gate_desc_t desc_i,
  input  phase_t     rtt_phase_i,
  input  time_t      lead_i,
  input  tq_t        start_offset_i,
  input  tq_t        egress_offset_i,
  // next block from the placement walker
  input  logic       head_valid_i,
  input  logic       head_frontier_i,
  input  time_t      head_start_i,
  input  time_t      head_end_i,
  output logic       frontier_wait_o,
  output time_t      frontier_need_o,
  // tail
  input  time_t      tail_i,
  input  logic       tail_valid_i,
  // placement to the output stage
  input  logic       clear_i,
  output logic       valid_o,
  output decision_e  decision_o,
  output gate_desc_t desc_o,
  output time_t      tail_o,
  output time_t      earliest_o
);

  `include "mo_assert.svh"

  localparam int unsigned SPAN_W = DUR_TQ_W + 1;

  // Placement from one earliest time
  typedef struct packed {
    time_t arrival;
    tq_t   start;
    tq_t   egress;
    time_t tail;
    time_t trim_tail;
  } candidate_t;

  // The ONU start is rounded up to a whole TQ, so the arrival keeps the RTT's
  // phase and lies less than one TQ after the earliest time.
  function automatic candidate_t place_from(time_t earliest, phase_t rtt_phase,
                                            logic [SPAN_W-1:0] span, tq_t start_offset,
                                            tq_t egress_offset, tq_t trim_span);
    candidate_t result;
    logic       carry;
    carry                  = earliest.phase > rtt_phase;
    result.arrival.tq      = earliest.tq + TQ_W'(carry);
    result.arrival.phase   = rtt_phase;
    result.start           = earliest.tq + start_offset + TQ_W'(carry);
    result.egress          = earliest.tq + egress_offset + TQ_W'(carry);
    result.tail.tq         = earliest.tq + TQ_W'(span) + TQ_W'(carry);
    result.tail.phase      = rtt_phase;
    result.trim_tail.tq    = earliest.tq + trim_span + TQ_W'(carry);
    result.trim_tail.phase = rtt_phase;
    return result;
  endfunction

  // Placement stage
  // earliest_now_q is now + RTT + lead for the request held here, computed a
  // cycle ahead from the previous now (lead_i carries one extra cycle). A
  // descriptor therefore carries the placement made in the cycle before its push.
  logic                    s5_go;
  logic                    place_valid_q;
  gate_desc_t              place_desc_q;
  phase_t                  place_rtt_phase_q;
  time_t                   place_lead_q;
  logic       [SPAN_W-1:0] place_span_q;
  tq_t                     place_start_offset_q;
  tq_t                     place_egress_offset_q;
  logic                    place_blocks_q;
  logic                    place_trimmable_q;
  time_t                   earliest_now_q;
  logic                    use_now;
  candidate_t              from_tail;
  candidate_t              from_now;
  candidate_t              chosen;
  logic                    fits;
  logic                    trim_fits;
  decision_e               decision;

  assign s5_go = valid_i && (!place_valid_q || clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
    end else if (s5_go) begin
      place_valid_q <= 1'b1;
    end else if (clear_i) begin
      place_valid_q <= 1'b0;
    end
  end

  // A frame's tail has one TQ more for the rounding of its members' start
  // times
  always_ff @(posedge clk_i) begin
    if (s5_go) begin
      place_desc_q <= desc_i;
      place_rtt_phase_q <= rtt_phase_i;
      place_lead_q <= lead_i;
      place_span_q          <= SPAN_W'(desc_i.length_tq) + SPAN_W'(cfg_i.guard_tq) +
                               SPAN_W'(desc_i.kind == GRANT_FRAME);
      place_start_offset_q <= start_offset_i;
      place_egress_offset_q <= egress_offset_i;
      place_blocks_q <= desc_i.kind != GRANT_DISCOVERY;
      place_trimmable_q     <= desc_i.kind == GRANT_DYNAMIC &&
                               desc_i.total_bytes > bytes_t'(cfg_i.min_grant_bytes);
    end
    earliest_now_q <= time_add(now_i, s5_go ? lead_i : place_lead_q);
  end

  assign use_now = !tail_valid_i || time_before(tail_i, earliest_now_q);
  assign from_tail = place_from(
    tail_i,
    place_rtt_phase_q,
    place_span_q,
    place_start_offset_q,
    place_egress_offset_q,
    trim_span_i
  );
  assign from_now = place_from(
    earliest_now_q,
    place_rtt_phase_q,
    place_span_q,
    place_start_offset_q,
    place_egress_offset_q,
    trim_span_i
  );
  assign chosen = use_now ? from_now : from_tail;
  assign fits = use_now ? !time_before(
    head_start_i, from_now.tail
  ) : !time_before(
    head_start_i, from_tail.tail
  );
  assign trim_fits = use_now ? !time_before(
    head_start_i, from_now.trim_tail
  ) : !time_before(
    head_start_i, from_tail.trim_tail
  );


  // A stopped scheduler still lets the releases in flight settle, and their
  // reservations are not at the tail yet
  always_comb begin
    if (!running_i && releases_busy_i) begin
      decision = DECIDE_WAIT;
    end else if (!place_blocks_q || !running_i) begin
      decision = DECIDE_PUSH;
    end else if (!head_valid_i) begin
      decision = DECIDE_WAIT;
    end else if (fits) begin
      decision = DECIDE_PUSH;
    end else if (head_frontier_i) begin
      decision = DECIDE_WAIT;
    end else if (place_trimmable_q && trim_fits) begin
      decision = DECIDE_TRIM;
    end else begin
      decision = DECIDE_PASS;
    end
  end

  // Request waiting on the frontier, with the end it needs the frontier to
  // reach, so that the walker can read on ahead of the tail and now
  logic  frontier_wait_q;
  time_t frontier_need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontier_wait_q <= 1'b0;
    end else begin
      frontier_wait_q <= place_valid_q && decision == DECIDE_WAIT && head_valid_i &&
          head_frontier_i;
    end
  end

  always_ff @(posedge clk_i) begin
    frontier_need_q <= chosen.tail;
  end

  // Placement offered to the output stage
  always_comb begin
    desc_o = place_desc_q;
    desc_o.start_tq = chosen.start;
    desc_o.arrival = chosen.arrival;
    desc_o.latest_egress_tq = chosen.egress;
    tail_o = decision == DECIDE_TRIM || decision == DECIDE_PASS ? head_end_i : chosen.tail;
    earliest_o = use_now ? earliest_now_q : tail_i;
  end

  assign take_o          = s5_go;
  assign valid_o         = place_valid_q;
  assign decision_o      = decision;
  assign frontier_wait_o = frontier_wait_q;
  assign frontier_need_o = frontier_need_q;

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, chosen.trim_tail};

  `MO_ASSERT(phase_range_a, place_valid_q |-> earliest_now_q.phase <= LAST_PHASE)

endmodule
