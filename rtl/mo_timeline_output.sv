// Output stage of the timeline. It registers the placement stage's result
// every cycle until the request settles, which is a push of the expected
// burst and the GATE descriptor together, a silent release or a pass of a
// block. A placed release is taken ahead of the placement stage whenever no
// trim holds the stage, and it then stays until it settles, while the
// request it displaced waits in the placement stage. A trim holds the stage
// while the trim unit works, and then up to TRIM_HOLD_CYCLES for the
// receivers, after which the request is placed again from scratch so that a
// trimmed GATE never waits long on an old placement. A release waiting behind
// a trim whose receivers are not ready ends that wait at once. The stage owns
// the tail, and in the OFDMA build the entry of the current reservation frame.
module mo_timeline_output
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_timeline_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_TDMA
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  cfg_t                cfg_i,
  input  time_t               now_i,
  input  logic                running_i,
  input  logic                walkers_start_i,
  // configuration terms, for the checks
  input  tq_t                 egress_margin_i,
  input  tq_t                 member_margin_i,
  // placement
  input  logic                place_valid_i,
  input  decision_e           decision_i,
  input  gate_desc_t          desc_i,
  input  time_t               tail_i,
  input  time_t               earliest_i,
  output logic                place_clear_o,
  output logic                busy_o,
  // placed release, taken first
  input  logic                fixed_valid_i,
  output logic                fixed_take_o,
  input  gate_desc_t          fixed_desc_i,
  input  logic                fixed_silent_i,
  input  time_t               fixed_tail_i,
  input  time_t               fixed_earliest_i,
  input  logic                head_valid_i,
  input  time_t               head_start_i,
  // tail
  output time_t               tail_o,
  output logic                tail_valid_o,
  // expected bursts to burst monitor
  output logic                expect_valid_o,
  input  logic                expect_ready_i,
  output expect_t             expect_o,
  input  exp_index_t          expect_index_i,
  // GATE descriptors to GATE builder
  output logic                gate_valid_o,
  input  logic                gate_ready_i,
  output gate_desc_t          gate_o,
  output logic                gate_waiting_o,
  // placed OFDMA frames to the allocator
  output logic                frame_placed_valid_o,
  output ofdma_frame_placed_t frame_placed_o,
  // trimmed bytes back to DBA
  output logic                refund_valid_o,
  input  logic                refund_ready_i,
  output refund_t             refund_o,
  // placed discovery window to registration
  output logic                disc_window_valid_o,
  output discovery_window_t   disc_window_o
);

  `include "mo_assert.svh"

  localparam int unsigned TRIM_HOLD_CYCLES = 16;
  localparam int unsigned TRIM_HOLD_W = $clog2(TRIM_HOLD_CYCLES + 1);
  // Trim start to result, and the longest a release waits on the stage
  localparam int unsigned TRIM_CYCLES = 8;
  localparam int unsigned RELEASE_WAIT_CYCLES = TRIM_CYCLES + 1;
  localparam int unsigned RELEASE_WAIT_W = 5;
  localparam time_t ONE_CYCLE = '{tq: '0, phase: 3'd1};
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  // Output stage, placed again every cycle until it settles
  logic                         push;
  logic                         settle;
  logic                         out_valid_q;
  logic                         out_fixed_q;
  logic                         fixed_take;
  logic                         fixed_hold;
  gate_desc_t                   out_desc_q;
  time_t                        out_tail_q;
  time_t                        out_earliest_q;
  decision_e                    out_decision_q;
  time_t                        out_head_start_q;
  logic                         trimming_q;
  logic                         trim_result_q;
  logic       [TRIM_HOLD_W-1:0] trim_hold_q;
  logic                         trim_result;
  logic                         trim_abandon;
  logic                         trim_start;
  logic                         trim_done;
  logic                         trim_busy;
  logic                         freeze;
  logic                         push_plain;
  logic                         push_trim;
  logic                         out_frame;
  logic                         out_member;
  logic                         out_follows;
  logic                         entry_valid_q;
  time_t                        entry_arrival_q;
  exp_index_t                   entry_index_q;
  gate_desc_t                   final_desc;
  qlens_t                       trim_lengths;
  qmask_t                       trim_bitmap;
  bytes_t                       trim_granted;
  bytes_t                       trim_refund;
  logic       [   DUR_TQ_W-1:0] trim_length_tq;
  time_t                        tail_q;
  logic                         tail_valid_q;

  assign trim_start = out_valid_q && out_decision_q == DECIDE_TRIM && !trimming_q;
  assign trim_result = trim_done || trim_result_q;
  // A release behind the trim ends the wait for the receivers early, so it
  // never waits longer than the trim unit takes
  assign trim_abandon = trimming_q && trim_result && !push_trim &&
                        (trim_hold_q == TRIM_HOLD_W'(TRIM_HOLD_CYCLES) || fixed_valid_i);
  assign freeze = trim_start || (trimming_q && !push_trim && !trim_abandon);
  assign out_frame = OFDMA && out_desc_q.kind == GRANT_FRAME;
  assign out_member = OFDMA && out_desc_q.kind == GRANT_FIXED;
  assign out_follows = out_member && entry_valid_q && entry_arrival_q == out_desc_q.arrival;
  assign push_plain  = out_valid_q && out_decision_q == DECIDE_PUSH &&
                       (expect_ready_i || out_follows) && (gate_ready_i || out_frame);
  assign push_trim   = out_valid_q && out_decision_q == DECIDE_TRIM && trimming_q && trim_result &&
                       expect_ready_i && gate_ready_i && refund_ready_i;
  assign push = push_plain || push_trim;
  assign settle      = push || (out_valid_q && (out_decision_q == DECIDE_PASS ||
                                                out_decision_q == DECIDE_SILENT));
  assign place_clear_o = settle && !out_fixed_q && out_decision_q != DECIDE_PASS;
  assign fixed_hold = out_valid_q && out_fixed_q && !settle;
  assign fixed_take = fixed_valid_i && !freeze && !settle && !fixed_hold;
  assign fixed_take_o = fixed_take;
  assign busy_o = out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_fixed_q   <= 1'b0;
      trimming_q    <= 1'b0;
      trim_result_q <= 1'b0;
      trim_hold_q   <= '0;
    end else begin
      if (!freeze && !fixed_hold) begin
        out_valid_q <= fixed_take || (place_valid_i && !settle && decision_i != DECIDE_WAIT);
        out_fixed_q <= fixed_take;
      end
      if (trim_start) begin
        trimming_q <= 1'b1;
      end else if (push_trim || trim_abandon) begin
        trimming_q <= 1'b0;
      end
      if (push_trim || trim_abandon) begin
        trim_result_q <= 1'b0;
        trim_hold_q   <= '0;
      end else if (trim_result) begin
        trim_result_q <= 1'b1;
        trim_hold_q   <= trim_hold_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fixed_take) begin
      out_desc_q     <= fixed_desc_i;
      out_decision_q <= fixed_silent_i ? DECIDE_SILENT : DECIDE_PUSH;
      out_tail_q     <= fixed_tail_i;
      out_earliest_q <= fixed_earliest_i;
    end else if (!freeze && !fixed_hold) begin
      out_desc_q     <= desc_i;
      out_decision_q <= decision_i;
      out_tail_q     <= tail_i;
      out_earliest_q <= earliest_i;
    end
    if (!freeze && !fixed_hold) begin
      out_head_start_q <= head_start_i;
    end
  end

  mo_timeline_trim u_trim (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .start_i      (trim_start),
    .arrival_i    (out_desc_q.arrival),
    .block_start_i(out_head_start_q),
    .lengths_i    (out_desc_q.lengths),
    .bitmap_i     (out_desc_q.bitmap),
    .total_bytes_i(out_desc_q.total_bytes),
    .busy_o       (trim_busy),
    .done_o       (trim_done),
    .lengths_o    (trim_lengths),
    .bitmap_o     (trim_bitmap),
    .granted_o    (trim_granted),
    .refund_o     (trim_refund),
    .length_tq_o  (trim_length_tq)
  );

  always_comb begin
    final_desc = out_desc_q;
    if (out_decision_q == DECIDE_TRIM) begin
      final_desc.lengths     = trim_lengths;
      final_desc.bitmap      = trim_bitmap;
      final_desc.total_bytes = trim_granted;
      final_desc.length_tq   = trim_length_tq;
    end
  end

  // Tail
  // The tail is dropped once now passes it and after any jump of now (a time
  // load), so an old tail can never look up to 2^31 TQ ahead.
  time_t next_now_q;
  logic  time_jump;

  assign time_jump = now_i != next_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      tail_valid_q <= 1'b0;
      next_now_q   <= '0;
    end else begin
      next_now_q <= time_add(now_i, ONE_CYCLE);
      if (settle) begin
        tail_q       <= out_tail_q;
        tail_valid_q <= 1'b1;
      end else if (time_jump || time_before(tail_q, now_i)) begin
        tail_valid_q <= 1'b0;
      end
    end
  end

  assign tail_o       = tail_q;
  assign tail_valid_o = tail_valid_q;

  // Reservation frame entry
  // The first member of a group that sends pushes the entry, and the later
  // members carry its index in their GATEs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= 1'b0;
      entry_arrival_q <= '0;
      entry_index_q   <= '0;
    end else if (walkers_start_i) begin
      entry_valid_q <= 1'b0;
    end else if (push && out_member && !out_follows) begin
      entry_valid_q   <= 1'b1;
      entry_arrival_q <= out_desc_q.arrival;
      entry_index_q   <= expect_index_i;
    end
  end

  // Expected burst and GATE descriptor
  // Both valids are raised only in the cycle both receivers are ready, so the
  // two pushes always happen together. A frame has no GATE of its own, and
  // its answer to the allocator goes out in the push cycle. A later member of
  // a reservation frame has a GATE and no entry.
  assign expect_valid_o         = push && !out_follows;
  assign expect_o.kind          = final_desc.kind;
  assign expect_o.llid          = final_desc.llid;
  assign expect_o.epoch         = final_desc.epoch;
  assign expect_o.tag           = final_desc.tag;
  assign expect_o.arrival       = final_desc.arrival;
  assign expect_o.length_tq     = final_desc.length_tq;

  assign gate_valid_o           = push && !out_frame;
  assign gate_waiting_o         = out_valid_q && !out_frame;

  assign frame_placed_valid_o   = push && out_frame;
  assign frame_placed_o.frame   = frame_index_t'(out_desc_q.llid);
  assign frame_placed_o.arrival = out_desc_q.arrival;

  always_comb begin
    gate_o              = final_desc;
    gate_o.expect_index = out_follows ? entry_index_q : expect_index_i;
  end

  // Trimmed bytes back to the DBA, pushed with the grant
  assign refund_valid_o = push_trim;
  assign refund_o.llid  = out_desc_q.llid;
  assign refund_o.epoch = out_desc_q.epoch;
  assign refund_o.bytes = trim_refund;

  // Discovery window at the receiver
  logic              disc_push;
  logic              disc_window_valid_q;
  discovery_window_t disc_window_q;
  time_t             disc_length;

  assign disc_push   = push && out_desc_q.kind == GRANT_DISCOVERY;
  assign disc_length = tq_to_time(TQ_W'(out_desc_q.length_tq));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_window_valid_q <= 1'b0;
      disc_window_q       <= '0;
    end else begin
      disc_window_valid_q <= disc_push;
      if (disc_push) begin
        disc_window_q.open_time  <= out_desc_q.arrival;
        disc_window_q.close_time <= time_add(out_desc_q.arrival, disc_length);
      end
    end
  end

  assign disc_window_valid_o = disc_window_valid_q;
  assign disc_window_o       = disc_window_q;

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, trim_busy};

  // Assertions
  tq_t   arrival_offset;
  tq_t   start_to_arrival;
  tq_t   egress_to_start;
  tq_t   fixed_offset;
  logic  placed_dynamic;
  logic  member_margin;
  time_t start_reference;

  assign arrival_offset = time_sub(out_desc_q.arrival, out_earliest_q).tq;
  // A reservation member under 3 cycles of RTT can start up to 2 cycles
  // after A*, its frame's arrival, so its start is measured from A* + 2.
  assign start_reference = out_member ? time_add(
    out_desc_q.arrival, TWO_CYCLES
  ) : out_desc_q.arrival;
  assign start_to_arrival = time_sub(start_reference, tq_to_time(out_desc_q.start_tq)).tq;
  assign egress_to_start = out_desc_q.start_tq - out_desc_q.latest_egress_tq;
  assign fixed_offset = time_sub(time_add(out_desc_q.arrival, TWO_CYCLES), out_earliest_q).tq;
  assign placed_dynamic = push && out_desc_q.kind != GRANT_FIXED;
  assign member_margin = out_member || OFDMA && out_desc_q.kind == GRANT_DISCOVERY;

  `MO_ASSERT_KNOWN(ready_known_a, {expect_ready_i, gate_ready_i, refund_ready_i})
  if (OFDMA) begin : g_ofdma_checks
    `MO_ASSERT(member_keeps_schedule_a, push && out_member |-> out_desc_q.arrival == out_earliest_q)
    `MO_ASSERT(member_range_a,
               push && out_member |-> out_desc_q.block_first <= out_desc_q.block_last)
    `MO_COVER(member_follows_c, push && out_follows)
    `MO_COVER(member_silent_c, settle && out_member && out_decision_q == DECIDE_SILENT)
    `MO_COVER(frame_passed_c, settle && out_frame && out_decision_q == DECIDE_PASS)
  end
  `MO_ASSERT(frame_on_tq_a, frame_placed_valid_o |-> frame_placed_o.arrival.phase == '0)
  `MO_ASSERT(push_together_a,
             expect_valid_o == (gate_valid_o && !out_follows || frame_placed_valid_o))
  `MO_ASSERT(push_when_ready_a,
             push |-> (expect_ready_i || out_follows) && (gate_ready_i || out_frame))
  `MO_ASSERT(refund_when_ready_a, refund_valid_o |-> refund_ready_i && push)
  `MO_ASSERT(tail_forward_a, settle && tail_valid_q |-> !time_before(out_tail_q, tail_q))
  `MO_ASSERT(after_tail_a, placed_dynamic && tail_valid_q |-> !time_before(out_desc_q.arrival,
                                                                           tail_q))
  `MO_ASSERT(arrival_late_a, placed_dynamic |-> !time_before(out_desc_q.arrival, out_earliest_q))
  `MO_ASSERT(arrival_within_tq_a, placed_dynamic |-> arrival_offset == '0)
  `MO_ASSERT(fixed_within_two_a, push && out_desc_q.kind == GRANT_FIXED |-> fixed_offset <= 4)
  `MO_ASSERT(start_on_arrival_a, push |-> start_to_arrival < tq_t'(1 << RTT_TQ_W))
  // Holds while proc_margin_tq is steady
  `MO_ASSERT(egress_rule_a,
             push |-> egress_to_start == (member_margin ? member_margin_i : egress_margin_i))
  `MO_ASSERT(
    before_block_a,
    push_plain && running_i && head_valid_i && out_desc_q.kind != GRANT_FIXED && out_desc_q.kind != GRANT_DISCOVERY |-> !time_before(
    head_start_i, out_tail_q) || !time_before(tail_q, head_start_i))
  `MO_ASSERT(fixed_from_path_a, out_valid_q && out_desc_q.kind == GRANT_FIXED |-> out_fixed_q)
  `MO_ASSERT(fixed_kept_a, fixed_hold |=> out_valid_q && out_fixed_q && $stable(out_desc_q))
  `MO_ASSERT(place_not_fixed_a, place_valid_i |-> desc_i.kind != GRANT_FIXED)
  `MO_COVER(release_first_c, fixed_take && place_valid_i && decision_i != DECIDE_WAIT)
  `MO_ASSERT(trim_holds_a, trimming_q |-> out_valid_q && out_decision_q == DECIDE_TRIM)

  // Cycles a release has waited at the stage with no release ahead of it
  logic [RELEASE_WAIT_W-1:0] release_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_wait_q <= '0;
    end else if (!fixed_valid_i || fixed_take || fixed_hold) begin
      release_wait_q <= '0;
    end else if (release_wait_q != '1) begin
      release_wait_q <= release_wait_q + 1'b1;
    end
  end

  `MO_ASSERT(release_wait_a, release_wait_q <= RELEASE_WAIT_W'(RELEASE_WAIT_CYCLES))
  `MO_COVER(placed_at_tail_c, push && tail_valid_q && out_earliest_q == tail_q)
  `MO_COVER(placed_at_now_c, push && time_before(tail_q, out_earliest_q))
  `MO_COVER(output_stall_c, out_valid_q && !(expect_ready_i && gate_ready_i))
  `MO_COVER(release_c, push && out_desc_q.kind == GRANT_FIXED)
  `MO_COVER(silent_release_c, settle && out_decision_q == DECIDE_SILENT)
  `MO_COVER(trim_c, push_trim)
  `MO_COVER(pass_c, settle && out_decision_q == DECIDE_PASS)
  `MO_COVER(trim_retry_c, trim_abandon)
  `MO_COVER(frame_placed_c, frame_placed_valid_o)
  `MO_COVER(moved_frame_placed_c, frame_placed_valid_o && out_desc_q.moved)

endmodule
