// Upstream timeline: turns grant requests and calendar reservations into
// burst placements. A request is taken at the input by priority, its RTT is
// looked up while its wire bytes go through a pipelined multiply to TQ, and the
// placement stage puts it at the tail or at now + RTT + lead, whichever is
// later, before the next block of reservations that the placement walker
// presents. A request that does not fit before the block is trimmed to the
// room or placed after the block. The release walker feeds reservations in at
// the top priority, and each is placed at its scheduled arrival. Each stage
// moves only into an empty stage, so the pipeline carries one request every 2
// cycles, the rate of the placement recurrence on the tail. In the OFDMA build
// the allocator's frame requests take the place of grants and moves, and a
// frame is placed with an RTT of zero and pushed to the monitor only. There a
// release is a member of its reservation frame: its bytes become blocks, and
// the first member that sends pushes the frame's one entry.
module mo_timeline
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS,
  parameter variant_e    VARIANT   = VARIANT_TDMA
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  time_t                             now_i,
  input  cfg_t                              cfg_i,
  input  logic              [     TQ_W+7:0] last_boundary_i,
  input  logic                              cycle_boundary_i,
  // LLID state
  input  logic              [NUM_LLIDS-1:0] active_i,
  input  epoch_t            [NUM_LLIDS-1:0] epoch_i,
  // fixed-grant calendar
  input  calendar_bank_t    [          1:0] cal_banks_i,
  input  cal_count_t        [          1:0] cal_counts_i,
  input  logic                              cal_active_bank_i,
  output logic                              cal_release_bank_o,
  // requests
  input  logic                              grant_valid_i,
  output logic                              grant_ready_o,
  input  grant_req_t                        grant_i,
  input  logic                              ack_grant_valid_i,
  output logic                              ack_grant_ready_o,
  input  grant_req_t                        ack_grant_i,
  input  logic                              disc_req_valid_i,
  output logic                              disc_req_ready_o,
  input  discovery_req_t                    disc_req_i,
  input  logic                              move_valid_i,
  output logic                              move_ready_o,
  input  gate_desc_t                        move_i,
  input  logic                              move_pending_i,
  // OFDMA frames from the allocator
  input  logic                              frame_req_valid_i,
  output logic                              frame_req_ready_o,
  input  ofdma_frame_req_t                  frame_req_i,
  output logic                              frame_placed_valid_o,
  output ofdma_frame_placed_t               frame_placed_o,
  // placed discovery window to registration
  output logic                              disc_window_valid_o,
  output discovery_window_t                 disc_window_o,
  // RTT look-up
  output logic                              rtt_req_valid_o,
  input  logic                              rtt_req_ready_i,
  output llid_t                             rtt_req_llid_o,
  input  logic                              rtt_rsp_valid_i,
  input  rtt_t                              rtt_rsp_i,
  // expected bursts to burst monitor
  output logic                              expect_valid_o,
  input  logic                              expect_ready_i,
  output expect_t                           expect_o,
  input  exp_index_t                        expect_index_i,
  // GATE descriptors to GATE builder
  output logic                              gate_valid_o,
  input  logic                              gate_ready_i,
  output gate_desc_t                        gate_o,
  output logic                              gate_waiting_o,
  // trimmed bytes back to DBA
  output logic                              refund_valid_o,
  input  logic                              refund_ready_i,
  output refund_t                           refund_o
);

  `include "mo_assert.svh"

  localparam int unsigned MOVE_EXTRA_TQ = MAX_FRAME_CYCLES / CYCLES_PER_TQ;
  localparam int unsigned WIRE_BYTES_W = BYTES_W + 1;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned WIRE_HIGH_W = WIRE_BYTES_W - HALF_W;
  localparam int unsigned MULT_W = $bits(cfg_i.coding_mult);
  localparam int unsigned MULT_HIGH_W = MULT_W - HALF_W;
  localparam int unsigned LOW_W = 2 * HALF_W;
  localparam int unsigned CARRY_W = LOW_W - HALF_W + 1;
  localparam int unsigned CROSS_A_W = HALF_W + MULT_HIGH_W;
  localparam int unsigned CROSS_B_W = WIRE_HIGH_W + HALF_W;
  localparam int unsigned HIGH_W = WIRE_HIGH_W + MULT_HIGH_W;
  localparam int unsigned MIDDLE_W = HIGH_W + HALF_W + 1;
  localparam int unsigned PAYLOAD_W = MIDDLE_W + 1;
  localparam int unsigned OVERHEAD_W = 10;
  localparam int unsigned LENGTH_SUM_W = PAYLOAD_W + 1;
  localparam int unsigned SPAN_W = DUR_TQ_W + 1;
  localparam int unsigned RTT_W = $bits(rtt_t);
  localparam int unsigned RESPONSE_DEPTH = 4;
  localparam int unsigned RESPONSE_COUNT_W = $clog2(RESPONSE_DEPTH + 1);
  localparam logic [DUR_TQ_W-1:0] LENGTH_MAX = '1;
  localparam time_t ONE_CYCLE = '{tq: '0, phase: 3'd1};
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;
  localparam int unsigned FRAME_PRODUCT_W = 24;
  localparam int unsigned BLOCKS_W = BLOCK_W + 1;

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

  localparam int unsigned EXACT_W = TQ_W + BOUNDARY_FRACTION_W;
  localparam int unsigned PERIOD_NUMBER_W = 16;
  localparam int unsigned LLID_INDEX_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};
  localparam phase_t ROUND_UP_PHASE = 3'd3;
  localparam qmask_t ALL_QUEUES = '1;
  localparam int unsigned TRIM_HOLD_CYCLES = 16;
  localparam int unsigned TRIM_HOLD_W = $clog2(TRIM_HOLD_CYCLES + 1);
  localparam phase_t FIXED_END_PHASE = OFDMA ? '0 : TWO_CYCLES.phase;

  typedef logic [EXACT_W-1:0] exact_t;


  function automatic logic llid_active(logic [NUM_LLIDS-1:0] active, llid_t llid);
    if (32'(llid) >= NUM_LLIDS) return 1'b0;
    return active[LLID_INDEX_W'(llid)];
  endfunction

  function automatic epoch_t llid_epoch(epoch_t [NUM_LLIDS-1:0] epoch, llid_t llid);
    if (32'(llid) >= NUM_LLIDS) return '0;
    return epoch[LLID_INDEX_W'(llid)];
  endfunction

  function automatic time_t ceil_to_tq(time_t value);
    time_t result;
    result.tq = value.tq + TQ_W'(value.phase != '0);
    result.phase = '0;
    return result;
  endfunction

  // Configuration terms
  // They are registered in a chain so that each one holds a single add.
  logic                   accepting_q;
  tq_t                    egress_margin_q;
  tq_t                    egress_complement_q;
  tq_t                    lead_q;
  tq_t                    lead_move_q;
  tq_t                    frame_extra_q;
  tq_t                    frame_lead_q;
  tq_t                    frame_lead_move_q;
  logic  [OVERHEAD_W-1:0] overhead;
  logic  [OVERHEAD_W-1:0] overhead_q;
  time_t                  horizon_q;
  tq_t                    trim_span_q;
  logic  [  DUR_TQ_W-1:0] min_length_tq;
  logic                   min_length_valid;
  logic                   min_length_tag;

  assign overhead = OVERHEAD_W'(cfg_i.laser_on_tq) + OVERHEAD_W'(cfg_i.sync_tq) +
                    OVERHEAD_W'(cfg_i.laser_off_tq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepting_q         <= 1'b0;
      egress_margin_q     <= '0;
      egress_complement_q <= '0;
      lead_q              <= '0;
      lead_move_q         <= '0;
      frame_extra_q       <= '0;
      frame_lead_q        <= '0;
      frame_lead_move_q   <= '0;
      overhead_q          <= '0;
      horizon_q           <= '0;
      trim_span_q         <= '0;
    end else begin
      accepting_q         <= 1'b1;
      egress_margin_q     <= TQ_W'(cfg_i.proc_margin_tq) + PCS_TX_LATENCY_TQ;
      egress_complement_q <= 1 - egress_margin_q;
      lead_q              <= egress_margin_q + TQ_W'(cfg_i.gate_lead_tq);
      lead_move_q         <= lead_q + MOVE_EXTRA_TQ;
      // A frame is placed with an RTT of zero, so its lead covers the
      // largest RTT and the equalization margin
      frame_extra_q       <= TQ_W'(cfg_i.disc_rtt_range_tq) + TQ_W'(cfg_i.eq_margin_tq) + 1;
      frame_lead_q        <= lead_q + frame_extra_q;
      frame_lead_move_q   <= frame_lead_q + MOVE_EXTRA_TQ;
      overhead_q          <= overhead;
      horizon_q           <= '{tq: now_i.tq + TQ_W'(cfg_i.release_lead_tq), phase: now_i.phase};
      trim_span_q         <= TQ_W'(min_length_tq) + TQ_W'(cfg_i.guard_tq);
    end
  end

  // Reservation frame terms
  // A member's latest egress also leaves the equalization margin, and the
  // frame is held at 16 bits like the allocator's.
  tq_t                        member_margin_q;
  logic [FRAME_PRODUCT_W-1:0] frame_product_q;
  logic [       DUR_TQ_W-1:0] frame_length_q;
  logic [       DUR_TQ_W-1:0] walker_min_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_margin_q <= '0;
      frame_product_q <= '0;
      frame_length_q  <= '0;
    end else begin
      member_margin_q <= egress_margin_q + TQ_W'(cfg_i.eq_margin_tq);
      frame_product_q <= FRAME_PRODUCT_W'(cfg_i.ofdma_frame_symbols) *
          FRAME_PRODUCT_W'(cfg_i.ofdma_symbol_tq);
      if (frame_product_q > FRAME_PRODUCT_W'(LENGTH_MAX)) begin
        frame_length_q <= LENGTH_MAX;
      end else begin
        frame_length_q <= DUR_TQ_W'(frame_product_q);
      end
    end
  end

  // An OFDMA reservation is a whole frame, and so is the smallest grant
  // between blocks
  assign walker_min_length = OFDMA ? frame_length_q : min_length_tq;

  // Burst length of the minimum grant
  mo_timeline_length u_min_length (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (cfg_i),
    .valid_i    (1'b1),
    .bytes_i    (bytes_t'(cfg_i.min_grant_bytes)),
    .tag_i      (1'b0),
    .valid_o    (min_length_valid),
    .length_tq_o(min_length_tq),
    .tag_o      (min_length_tag)
  );

  // Walker start
  // On enable both walkers start at the first period that begins after
  // now + release_lead_tq, or after the tail when that is later, so that no
  // reservation lands under a burst placed before the stop. The search steps
  // one period a cycle from the time base's last boundary.
  logic   running;
  logic   enabled_q;
  logic   searching_q;
  exact_t search_q;
  time_t  search_after_q;
  logic   walkers_start;
  logic   search_done;
  time_t  tail_q;
  logic   tail_valid_q;

  assign running       = cfg_i.sched_enable;
  assign search_done   = searching_q && time_before(search_after_q, exact_to_time(search_q));
  assign walkers_start = running && search_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q      <= 1'b0;
      searching_q    <= 1'b0;
      search_q       <= '0;
      search_after_q <= '0;
    end else begin
      enabled_q <= running;
      if (!running) begin
        searching_q <= 1'b0;
      end else if (!enabled_q) begin
        searching_q <= 1'b1;
        search_q    <= last_boundary_i;
        if (tail_valid_q && time_before(horizon_q, tail_q)) begin
          search_after_q <= tail_q;
        end else begin
          search_after_q <= horizon_q;
        end
      end else if (search_done) begin
        searching_q <= 1'b0;
      end else if (searching_q) begin
        search_q <= search_q + EXACT_W'(cfg_i.cycle_period);
      end
    end
  end

  // Walkers
  logic                        head_valid;
  logic                        head_frontier;
  time_t                       head_start;
  time_t                       head_end;
  logic                        frontier_wait_q;
  logic  [PERIOD_NUMBER_W-1:0] place_period;
  logic                        switch_valid;
  logic  [PERIOD_NUMBER_W-1:0] switch_period;
  logic                        switch_bank;
  logic                        switch_taken;
  logic                        release_valid;
  logic                        release_ready;
  llid_t                       release_llid;
  logic  [         QLEN_W-1:0] release_bytes;
  time_t                       release_arrival;

  mo_timeline_place_walker #(
    .PERIOD_NUMBER_W(PERIOD_NUMBER_W),
    .EXACT_W        (EXACT_W),
    .VARIANT        (VARIANT)
  ) u_place_walker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg_i),
    .now_i            (now_i),
    .run_i            (running),
    .start_i          (walkers_start),
    .start_period_i   (search_q),
    .cal_banks_i      (cal_banks_i),
    .cal_counts_i     (cal_counts_i),
    .cal_active_bank_i(cal_active_bank_i),
    .tail_i           (tail_q),
    .tail_valid_i     (tail_valid_q),
    .horizon_i        (horizon_q),
    .frontier_wait_i  (frontier_wait_q),
    .min_length_tq_i  (walker_min_length),
    .frame_length_tq_i(frame_length_q),
    .head_valid_o     (head_valid),
    .head_frontier_o  (head_frontier),
    .head_start_o     (head_start),
    .head_end_o       (head_end),
    .period_o         (place_period),
    .switch_valid_o   (switch_valid),
    .switch_period_o  (switch_period),
    .switch_bank_o    (switch_bank),
    .switch_taken_i   (switch_taken)
  );

  mo_timeline_release_walker #(
    .PERIOD_NUMBER_W(PERIOD_NUMBER_W),
    .EXACT_W        (EXACT_W)
  ) u_release_walker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .run_i             (running),
    .start_i           (walkers_start),
    .start_period_i    (search_q),
    .cal_banks_i       (cal_banks_i),
    .cal_counts_i      (cal_counts_i),
    .cal_active_bank_i (cal_active_bank_i),
    .cal_release_bank_o(cal_release_bank_o),
    .horizon_i         (horizon_q),
    .place_period_i    (place_period),
    .switch_valid_i    (switch_valid),
    .switch_period_i   (switch_period),
    .switch_bank_i     (switch_bank),
    .switch_taken_o    (switch_taken),
    .release_valid_o   (release_valid),
    .release_ready_i   (release_ready),
    .release_llid_o    (release_llid),
    .release_bytes_o   (release_bytes),
    .release_arrival_o (release_arrival)
  );

  // Input arbitration
  logic       s1_valid_q;
  logic       input_free;
  logic       move_first;
  logic       take_release;
  logic       take_move;
  logic       take_grant;
  logic       take_ack;
  logic       take_disc;
  logic       take_frame;
  logic       take_any;
  grant_req_t taken_grant;
  gate_desc_t taken_desc;

  // A move still waiting for the burst monitor's answer holds off the other
  // requests, so the first free input cycle goes to it as if it were valid.
  // Only a due release goes ahead of it.
  assign input_free = accepting_q && !s1_valid_q;
  assign move_first = move_valid_i || move_pending_i;

  // The OFDMA build takes frame requests in place of grants and moves
  assign release_ready = input_free;
  assign frame_req_ready_o = OFDMA && input_free && !release_valid;
  assign move_ready_o = !OFDMA && input_free && !release_valid;
  assign grant_ready_o = !OFDMA && input_free && !release_valid && !move_first;
  assign ack_grant_ready_o = !OFDMA && input_free && !release_valid && !move_first &&
                             !grant_valid_i;
  assign disc_req_ready_o  = input_free && !release_valid && (OFDMA ? !frame_req_valid_i :
      !move_first && !grant_valid_i && !ack_grant_valid_i);

  assign take_release = release_valid && release_ready;
  assign take_move = move_valid_i && move_ready_o;
  assign take_grant = grant_valid_i && grant_ready_o;
  assign take_ack = ack_grant_valid_i && ack_grant_ready_o;
  assign take_disc = disc_req_valid_i && disc_req_ready_o;
  assign take_frame = frame_req_valid_i && frame_req_ready_o;
  assign take_any = take_release || take_move || take_grant || take_ack || take_disc || take_frame;

  assign taken_grant = grant_valid_i ? grant_i : ack_grant_i;

  // A fixed grant carries its scheduled arrival A* in the arrival field until
  // the placement stage replaces it with the real one. An OFDMA reservation
  // frame arrives on the TQ edge at or after A*.
  always_comb begin
    taken_desc = '0;
    if (release_valid) begin
      taken_desc.kind         = GRANT_FIXED;
      taken_desc.llid         = release_llid;
      taken_desc.epoch        = llid_epoch(epoch_i, release_llid);
      taken_desc.bitmap       = qmask_t'(1);
      taken_desc.force_report = ALL_QUEUES;
      taken_desc.lengths[0]   = release_bytes;
      taken_desc.total_bytes  = bytes_t'(release_bytes);
      taken_desc.arrival      = OFDMA ? ceil_to_tq(release_arrival) : release_arrival;
    end else if (OFDMA && frame_req_valid_i) begin
      taken_desc.kind      = GRANT_FRAME;
      taken_desc.llid      = llid_t'(frame_req_i.frame);
      taken_desc.length_tq = frame_req_i.length_tq;
      taken_desc.moved     = frame_req_i.moved;
    end else if (move_valid_i) begin
      taken_desc.kind         = move_i.kind;
      taken_desc.llid         = move_i.llid;
      taken_desc.epoch        = move_i.epoch;
      taken_desc.tag          = move_i.tag;
      taken_desc.bitmap       = move_i.bitmap;
      taken_desc.force_report = move_i.force_report;
      taken_desc.lengths      = move_i.lengths;
      taken_desc.total_bytes  = move_i.total_bytes;
      taken_desc.length_tq    = move_i.length_tq;
      taken_desc.moved        = 1'b1;
    end else if (grant_valid_i || ack_grant_valid_i) begin
      taken_desc.kind         = taken_grant.kind;
      taken_desc.llid         = taken_grant.llid;
      taken_desc.epoch        = taken_grant.epoch;
      taken_desc.tag          = taken_grant.tag;
      taken_desc.bitmap       = taken_grant.bitmap;
      taken_desc.force_report = taken_grant.force_report;
      taken_desc.lengths      = taken_grant.lengths;
      taken_desc.total_bytes  = taken_grant.total_bytes;
    end else begin
      taken_desc.kind      = GRANT_DISCOVERY;
      taken_desc.length_tq = disc_req_i.length_tq;
    end
  end

  // Stage 1, RTT look-up
  gate_desc_t                    s1_desc_q;
  logic       [WIRE_BYTES_W-1:0] s1_wire_bytes_q;
  logic                          s1_lookup_done_q;
  logic                          s1_needs_rtt;
  logic                          s1_go;
  logic                          lookup_accept;
  logic                          s2_valid_q;

  assign s1_needs_rtt = OFDMA ? s1_desc_q.kind == GRANT_FIXED : s1_desc_q.kind != GRANT_DISCOVERY;
  assign rtt_req_valid_o = s1_valid_q && s1_needs_rtt && !s1_lookup_done_q;
  assign rtt_req_llid_o = s1_desc_q.llid;
  assign lookup_accept = rtt_req_valid_o && rtt_req_ready_i;
  assign s1_go = s1_valid_q && !s2_valid_q && (!s1_needs_rtt || s1_lookup_done_q || lookup_accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q       <= 1'b0;
      s1_lookup_done_q <= 1'b0;
    end else if (take_any) begin
      s1_valid_q       <= 1'b1;
      s1_lookup_done_q <= 1'b0;
    end else if (s1_go) begin
      s1_valid_q <= 1'b0;
    end else if (lookup_accept) begin
      s1_lookup_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_any) begin
      s1_desc_q       <= taken_desc;
      s1_wire_bytes_q <= WIRE_BYTES_W'(taken_desc.total_bytes) + WIRE_BYTES_W'(REPORT_WIRE_BYTES);
    end
  end

  // Stages 2 to 4, wire bytes times TQ per byte
  // The multiply is split at bit 16 of both operands. Rounding the low
  // product up at bit 16 makes the sum of the upper pieces the ceiling of the
  // whole product over 2^16. An OFDMA release takes the block reciprocal
  // instead, so its product is its block count.
  logic       [   MULT_W-1:0] s1_mult;
  gate_desc_t                 s2_desc_q;
  logic       [    LOW_W-1:0] s2_low_q;
  logic       [CROSS_A_W-1:0] s2_cross_a_q;
  logic       [CROSS_B_W-1:0] s2_cross_b_q;
  logic       [   HIGH_W-1:0] s2_high_q;
  logic                       s2_go;
  logic                       s3_valid_q;
  gate_desc_t                 s3_desc_q;
  logic       [  CARRY_W-1:0] s3_low_carry_q;
  logic       [ MIDDLE_W-1:0] s3_middle_q;
  logic                       s3_go;
  logic                       s4_valid_q;
  gate_desc_t                 s4_desc_q;
  logic       [PAYLOAD_W-1:0] s4_payload_q;
  logic                       s4_go;

  assign s1_mult = OFDMA && s1_desc_q.kind == GRANT_FIXED ? MULT_W'(cfg_i.ofdma_block_recip) :
      cfg_i.coding_mult;
  assign s2_go = s2_valid_q && !s3_valid_q;
  assign s3_go = s3_valid_q && !s4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      if (s1_go) begin
        s2_valid_q <= 1'b1;
      end else if (s2_go) begin
        s2_valid_q <= 1'b0;
      end

      if (s2_go) begin
        s3_valid_q <= 1'b1;
      end else if (s3_go) begin
        s3_valid_q <= 1'b0;
      end

      if (s3_go) begin
        s4_valid_q <= 1'b1;
      end else if (s4_go) begin
        s4_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_go) begin
      s2_desc_q    <= s1_desc_q;
      s2_low_q     <= s1_wire_bytes_q[HALF_W-1:0] * s1_mult[HALF_W-1:0];
      s2_cross_a_q <= s1_wire_bytes_q[HALF_W-1:0] * s1_mult[MULT_W-1:HALF_W];
      s2_cross_b_q <= s1_wire_bytes_q[WIRE_BYTES_W-1:HALF_W] * s1_mult[HALF_W-1:0];
      s2_high_q    <= s1_wire_bytes_q[WIRE_BYTES_W-1:HALF_W] * s1_mult[MULT_W-1:HALF_W];
    end

    if (s2_go) begin
      s3_desc_q <= s2_desc_q;
      s3_low_carry_q <= CARRY_W'(s2_low_q[LOW_W-1:HALF_W]) + CARRY_W'(s2_low_q[HALF_W-1:0] != '0);
      s3_middle_q    <= MIDDLE_W'(s2_cross_a_q) + MIDDLE_W'(s2_cross_b_q) +
                        (MIDDLE_W'(s2_high_q) << HALF_W);
    end

    if (s3_go) begin
      s4_desc_q    <= s3_desc_q;
      s4_payload_q <= PAYLOAD_W'(s3_middle_q) + PAYLOAD_W'(s3_low_carry_q);
    end
  end

  // RTT responses, in request order
  // Only stages 1 to 4 can hold a request whose look-up was made, so four
  // entries always have room and look-ups need no credit.
  logic                        response_ready;
  logic                        response_valid;
  logic                        response_pop;
  logic [           RTT_W-1:0] response_data;
  logic [RESPONSE_COUNT_W-1:0] response_count;

  mo_fifo #(
    .WIDTH(RTT_W),
    .DEPTH(RESPONSE_DEPTH)
  ) u_responses (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rtt_rsp_valid_i),
    .push_ready_o(response_ready),
    .push_data_i (rtt_rsp_i),
    .pop_valid_o (response_valid),
    .pop_ready_i (response_pop),
    .pop_data_o  (response_data),
    .count_o     (response_count)
  );

  // Stage 4, length, RTT and lead terms
  logic                          s4_needs_rtt;
  logic       [LENGTH_SUM_W-1:0] s4_length_sum;
  rtt_t                          s4_rtt;
  tq_t                           s4_lead;
  logic                          s5_valid_q;
  gate_desc_t                    s5_desc_q;
  rtt_t                          s5_rtt_q;
  time_t                         s5_lead_q;
  tq_t                           s5_start_offset_q;
  tq_t                           s5_egress_offset_q;
  time_t                         s5_fixed_delta_q;
  logic       [    BLOCKS_W-1:0] s5_blocks_q;
  logic                          s5_go;

  assign s4_needs_rtt = OFDMA ? s4_desc_q.kind == GRANT_FIXED : s4_desc_q.kind != GRANT_DISCOVERY;
  assign s4_go        = s4_valid_q && !s5_valid_q && (!s4_needs_rtt || response_valid);
  assign response_pop = s4_go && s4_needs_rtt;
  assign s4_rtt       = s4_needs_rtt ? rtt_t'(response_data) : '0;
  always_comb begin
    if (OFDMA && s4_desc_q.kind == GRANT_FRAME) begin
      s4_lead = s4_desc_q.moved ? frame_lead_move_q : frame_lead_q;
    end else begin
      s4_lead = s4_desc_q.moved ? lead_move_q : lead_q;
    end
  end

  assign s4_length_sum = LENGTH_SUM_W'(s4_payload_q) + LENGTH_SUM_W'(overhead_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else if (s4_go) begin
      s5_valid_q <= 1'b1;
    end else if (s5_go) begin
      s5_valid_q <= 1'b0;
    end
  end

  // Moves, frames and discovery windows arrive with their length. A computed length
  // past 16 bits is held at the largest value rather than wrapped.
  always_ff @(posedge clk_i) begin
    if (s4_go) begin
      s5_desc_q <= s4_desc_q;
      if (OFDMA && s4_desc_q.kind == GRANT_FIXED) begin
        s5_desc_q.length_tq <= frame_length_q;
      end else if (!s4_desc_q.moved && s4_desc_q.kind != GRANT_DISCOVERY &&
                   s4_desc_q.kind != GRANT_FRAME) begin
        if (s4_length_sum > LENGTH_SUM_W'(LENGTH_MAX)) begin
          s5_desc_q.length_tq <= LENGTH_MAX;
        end else begin
          s5_desc_q.length_tq <= DUR_TQ_W'(s4_length_sum);
        end
      end

      s5_rtt_q <= s4_rtt;
      if (s4_rtt.phase == LAST_PHASE) begin
        s5_lead_q.tq    <= TQ_W'(s4_rtt.tq) + s4_lead + 1;
        s5_lead_q.phase <= '0;
      end else begin
        s5_lead_q.tq    <= TQ_W'(s4_rtt.tq) + s4_lead;
        s5_lead_q.phase <= s4_rtt.phase + 1'b1;
      end

      s5_start_offset_q  <= '0 - TQ_W'(s4_rtt.tq);
      s5_egress_offset_q <= ~TQ_W'(s4_rtt.tq) + egress_complement_q;
      s5_fixed_delta_q   <= time_sub(s4_desc_q.arrival, rtt_to_time(s4_rtt));
      if (s4_payload_q > PAYLOAD_W'(NUM_BLOCKS)) begin
        s5_blocks_q <= BLOCKS_W'(NUM_BLOCKS);
      end else begin
        s5_blocks_q <= BLOCKS_W'(s4_payload_q);
      end
    end
  end

  // Reservation groups
  // The members of a group share their arrival and come one after the
  // other, so a release with the arrival of the one before it takes the
  // next blocks, and any other starts again at block 0.
  logic                 group_valid_q;
  time_t                group_arrival_q;
  logic  [BLOCKS_W-1:0] group_next_q;
  logic                 s5_member;
  logic  [BLOCKS_W-1:0] s5_block_first;
  logic  [BLOCKS_W-1:0] s5_block_end;

  assign s5_member = OFDMA && s5_desc_q.kind == GRANT_FIXED;
  assign s5_block_first = group_valid_q && s5_desc_q.arrival == group_arrival_q ? group_next_q : '0;
  assign s5_block_end = s5_block_first + s5_blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q   <= 1'b0;
      group_arrival_q <= '0;
      group_next_q    <= '0;
    end else if (walkers_start) begin
      group_valid_q <= 1'b0;
    end else if (s5_go && s5_member) begin
      group_valid_q   <= 1'b1;
      group_arrival_q <= s5_desc_q.arrival;
      group_next_q    <= s5_block_end;
    end
  end

  // Placement stage
  // earliest_now_q is now + RTT + lead for the request held here, computed a
  // cycle ahead from the previous now (s5_lead_q carries one extra cycle). A
  // descriptor therefore carries the placement made in the cycle before its push.
  typedef enum logic [2:0] {
    DECIDE_WAIT   = 3'd0,
    DECIDE_PUSH   = 3'd1,
    DECIDE_SILENT = 3'd2,
    DECIDE_TRIM   = 3'd3,
    DECIDE_PASS   = 3'd4
  } decision_e;

  logic                    push;
  logic                    settle;
  logic                    place_clear;
  logic                    place_valid_q;
  gate_desc_t              place_desc_q;
  rtt_t                    place_rtt_q;
  time_t                   place_lead_q;
  logic       [SPAN_W-1:0] place_span_q;
  tq_t                     place_start_offset_q;
  tq_t                     place_egress_offset_q;
  logic                    place_fixed_q;
  logic                    place_silent_q;
  logic                    place_blocks_q;
  logic                    place_trimmable_q;
  tq_t                     place_fixed_start_q;
  time_t                   place_fixed_end_q;
  time_t                   earliest_now_q;
  logic                    use_now;
  candidate_t              from_tail;
  candidate_t              from_now;
  candidate_t              chosen;
  logic                    fits;
  logic                    trim_fits;
  time_t                   fixed_arrival;
  time_t                   fixed_tail;
  decision_e               decision;

  assign s5_go = s5_valid_q && (!place_valid_q || place_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
    end else if (s5_go) begin
      place_valid_q <= 1'b1;
    end else if (place_clear) begin
      place_valid_q <= 1'b0;
    end
  end

  // S = round_nearest(A* - RTT) for a fixed grant, so it arrives within two
  // cycles of A*. A frame's tail has one TQ more for the rounding of its
  // members' start times, and so has a reservation frame's.
  always_ff @(posedge clk_i) begin
    if (s5_go) begin
      place_desc_q <= s5_desc_q;
      if (s5_member) begin
        place_desc_q.block_first <= BLOCK_W'(s5_block_first);
        place_desc_q.block_last  <= BLOCK_W'(s5_block_end - 1'b1);
      end
      place_rtt_q <= s5_rtt_q;
      place_lead_q <= s5_lead_q;
      place_span_q          <= SPAN_W'(s5_desc_q.length_tq) + SPAN_W'(cfg_i.guard_tq) +
                               SPAN_W'(s5_desc_q.kind == GRANT_FRAME);
      place_start_offset_q <= s5_start_offset_q;
      place_egress_offset_q <= s5_egress_offset_q;
      place_fixed_q <= s5_desc_q.kind == GRANT_FIXED;
      place_silent_q <= s5_desc_q.kind == GRANT_FIXED && !llid_active(active_i, s5_desc_q.llid);
      place_blocks_q <= s5_desc_q.kind != GRANT_FIXED && s5_desc_q.kind != GRANT_DISCOVERY;
      place_trimmable_q     <= s5_desc_q.kind == GRANT_DYNAMIC &&
                               s5_desc_q.total_bytes > bytes_t'(cfg_i.min_grant_bytes);
      place_fixed_start_q <= s5_fixed_delta_q.tq + TQ_W'(s5_fixed_delta_q.phase >= ROUND_UP_PHASE);
      place_fixed_end_q <= time_add(
        s5_desc_q.arrival,
        '{
          tq: TQ_W'(s5_desc_q.length_tq) + TQ_W'(cfg_i.guard_tq) + TQ_W'(OFDMA),
          phase: FIXED_END_PHASE
        }
      );
    end
    earliest_now_q <= time_add(now_i, s5_go ? s5_lead_q : place_lead_q);
  end

  assign use_now = !tail_valid_q || time_before(tail_q, earliest_now_q);
  assign from_tail = place_from(
    tail_q,
    place_rtt_q.phase,
    place_span_q,
    place_start_offset_q,
    place_egress_offset_q,
    trim_span_q
  );
  assign from_now = place_from(
    earliest_now_q,
    place_rtt_q.phase,
    place_span_q,
    place_start_offset_q,
    place_egress_offset_q,
    trim_span_q
  );
  assign chosen = use_now ? from_now : from_tail;
  assign fits = use_now ? !time_before(
    head_start, from_now.tail
  ) : !time_before(
    head_start, from_tail.tail
  );
  assign trim_fits = use_now ? !time_before(
    head_start, from_now.trim_tail
  ) : !time_before(
    head_start, from_tail.trim_tail
  );

  assign fixed_arrival = time_add(tq_to_time(place_fixed_start_q), rtt_to_time(place_rtt_q));
  assign fixed_tail = !tail_valid_q || time_before(
    tail_q, place_fixed_end_q
  ) ? place_fixed_end_q : tail_q;

  always_comb begin
    if (place_fixed_q) begin
      decision = place_silent_q ? DECIDE_SILENT : DECIDE_PUSH;
    end else if (!place_blocks_q || !running) begin
      decision = DECIDE_PUSH;
    end else if (!head_valid) begin
      decision = DECIDE_WAIT;
    end else if (fits) begin
      decision = DECIDE_PUSH;
    end else if (head_frontier) begin
      decision = DECIDE_WAIT;
    end else if (place_trimmable_q && trim_fits) begin
      decision = DECIDE_TRIM;
    end else begin
      decision = DECIDE_PASS;
    end
  end

  // The walker steps on only when asked while no block is known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontier_wait_q <= 1'b0;
    end else begin
      frontier_wait_q <= place_valid_q && decision == DECIDE_WAIT && head_valid && head_frontier;
    end
  end

  // Output stage, placed again every cycle until it settles
  // A trim holds the stage while the trim unit works, and then up to
  // TRIM_HOLD_CYCLES for the receivers. After that the request is placed
  // again from scratch, so a trimmed GATE never waits long on an old
  // placement.
  logic                         out_valid_q;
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

  assign trim_start = out_valid_q && out_decision_q == DECIDE_TRIM && !trimming_q;
  assign trim_result = trim_done || trim_result_q;
  assign trim_abandon = trimming_q && trim_result && !push_trim &&
                        trim_hold_q == TRIM_HOLD_W'(TRIM_HOLD_CYCLES);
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
  assign place_clear = settle && out_decision_q != DECIDE_PASS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      trimming_q    <= 1'b0;
      trim_result_q <= 1'b0;
      trim_hold_q   <= '0;
    end else begin
      if (!freeze) begin
        out_valid_q <= place_valid_q && !settle && decision != DECIDE_WAIT;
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
    if (!freeze) begin
      out_desc_q       <= place_desc_q;
      out_decision_q   <= decision;
      out_head_start_q <= head_start;
      if (place_fixed_q) begin
        out_desc_q.start_tq <= place_fixed_start_q;
        if (OFDMA) begin
          out_desc_q.arrival          <= place_desc_q.arrival;
          out_desc_q.latest_egress_tq <= place_fixed_start_q - member_margin_q;
        end else begin
          out_desc_q.arrival          <= fixed_arrival;
          out_desc_q.latest_egress_tq <= place_fixed_start_q - egress_margin_q;
        end
        out_tail_q     <= fixed_tail;
        out_earliest_q <= place_desc_q.arrival;
      end else begin
        out_desc_q.start_tq <= chosen.start;
        out_desc_q.arrival <= chosen.arrival;
        out_desc_q.latest_egress_tq <= chosen.egress;
        out_tail_q <= decision == DECIDE_TRIM || decision == DECIDE_PASS ? head_end : chosen.tail;
        out_earliest_q <= use_now ? earliest_now_q : tail_q;
      end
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

  // Reservation frame entry
  // The first member of a group that sends pushes the entry, and the later
  // members carry its index in their GATEs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= 1'b0;
      entry_arrival_q <= '0;
      entry_index_q   <= '0;
    end else if (walkers_start) begin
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
  assign expect_valid_o     = push && !out_follows;
  assign expect_o.kind      = final_desc.kind;
  assign expect_o.llid      = final_desc.llid;
  assign expect_o.epoch     = final_desc.epoch;
  assign expect_o.tag       = final_desc.tag;
  assign expect_o.arrival   = final_desc.arrival;
  assign expect_o.length_tq = final_desc.length_tq;

  assign gate_valid_o       = push && !out_frame;
  assign gate_waiting_o     = out_valid_q && !out_frame;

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

  assign unused_inputs = ^{
    cfg_i,
    response_ready,
    response_count,
    move_i,
    trim_busy,
    chosen.trim_tail,
    min_length_valid,
    min_length_tag
  };

  // Assertions
  tq_t  arrival_offset;
  tq_t  start_to_arrival;
  tq_t  egress_to_start;
  tq_t  fixed_offset;
  logic placed_dynamic;

  assign arrival_offset   = time_sub(out_desc_q.arrival, out_earliest_q).tq;
  assign start_to_arrival = time_sub(out_desc_q.arrival, tq_to_time(out_desc_q.start_tq)).tq;
  assign egress_to_start  = out_desc_q.start_tq - out_desc_q.latest_egress_tq;
  assign fixed_offset     = time_sub(time_add(out_desc_q.arrival, TWO_CYCLES), out_earliest_q).tq;
  assign placed_dynamic   = push && out_desc_q.kind != GRANT_FIXED;

  `MO_ASSERT_KNOWN(grant_valid_known_a, grant_valid_i)
  `MO_ASSERT_KNOWN(ack_valid_known_a, ack_grant_valid_i)
  `MO_ASSERT_KNOWN(disc_valid_known_a, disc_req_valid_i)
  `MO_ASSERT_KNOWN(move_valid_known_a, move_valid_i)
  `MO_ASSERT_KNOWN(ready_known_a, {expect_ready_i, gate_ready_i, rtt_req_ready_i, refund_ready_i})
  `MO_ASSERT_KNOWN(response_known_a, rtt_rsp_i, rtt_rsp_valid_i)
  `MO_ASSERT_KNOWN(bank_known_a, cal_active_bank_i)
  `MO_ASSERT_HANDSHAKE(grant_handshake_a, grant_valid_i, grant_ready_o, grant_i)
  `MO_ASSERT_HANDSHAKE(ack_handshake_a, ack_grant_valid_i, ack_grant_ready_o, ack_grant_i)
  `MO_ASSERT_HANDSHAKE(disc_handshake_a, disc_req_valid_i, disc_req_ready_o, disc_req_i)
  `MO_ASSERT_HANDSHAKE(move_handshake_a, move_valid_i, move_ready_o, move_i)
  `MO_ASSERT_HANDSHAKE(lookup_handshake_a, rtt_req_valid_o, rtt_req_ready_i, rtt_req_llid_o)
  `MO_ASSERT(one_input_taken_a, $onehot0({take_release, take_move, take_grant, take_ack, take_disc,
                                           take_frame}))
  `MO_ASSERT_KNOWN(frame_valid_known_a, frame_req_valid_i)
  `MO_ASSERT_HANDSHAKE(frame_handshake_a, frame_req_valid_i, frame_req_ready_o, frame_req_i)
  `MO_ASSERT(variant_inputs_a, OFDMA ? !(grant_valid_i || ack_grant_valid_i || move_valid_i ||
                                       move_pending_i) : !frame_req_valid_i)
  if (OFDMA) begin : g_ofdma_checks
    `MO_ASSERT(release_lookup_only_a, rtt_req_valid_o |-> s1_desc_q.kind == GRANT_FIXED)
    `MO_ASSERT(member_on_tq_a, push && out_member |-> out_desc_q.arrival.phase == '0)
    `MO_ASSERT(group_blocks_a, s5_go && s5_member |-> s5_block_end <= BLOCKS_W'(NUM_BLOCKS))
    `MO_ASSERT(member_range_a,
               push && out_member |-> out_desc_q.block_first <= out_desc_q.block_last)
    `MO_COVER(member_follows_c, push && out_follows)
    `MO_COVER(member_silent_c, settle && out_member && out_decision_q == DECIDE_SILENT)
    `MO_COVER(frame_passed_c, settle && out_frame && out_decision_q == DECIDE_PASS)
  end
  `MO_ASSERT(frame_on_tq_a, frame_placed_valid_o |-> frame_placed_o.arrival.phase == '0)
  `MO_ASSERT(ack_kind_a, ack_grant_valid_i |-> ack_grant_i.kind == GRANT_REG_ACK)
  `MO_ASSERT(grant_kind_a,
             grant_valid_i |-> grant_i.kind != GRANT_DISCOVERY && grant_i.kind != GRANT_FIXED)
  `MO_ASSERT(response_room_a, rtt_rsp_valid_i |-> response_ready)
  `MO_ASSERT(response_in_order_a, response_pop |-> response_valid)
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
             push |-> egress_to_start == (out_member ? member_margin_q : egress_margin_q))
  `MO_ASSERT(phase_range_a, place_valid_q |-> earliest_now_q.phase <= LAST_PHASE)
  `MO_ASSERT(
    before_block_a,
    push_plain && running && head_valid && out_desc_q.kind != GRANT_FIXED && out_desc_q.kind != GRANT_DISCOVERY |-> !time_before(
    head_start, out_tail_q) || !time_before(tail_q, head_start))
  `MO_ASSERT(trim_holds_a, trimming_q |-> out_valid_q && out_decision_q == DECIDE_TRIM)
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

`ifndef SYNTHESIS
  // Period starts of the walkers against the time base's pulses
  // From the walkers' start, every period start they compute must carry a
  // boundary pulse, and no pulse may fall between two of them.
  logic   grid_valid_q;
  exact_t grid_next_q;
  time_t  grid_cycle;

  assign grid_cycle = exact_to_time(grid_next_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_valid_q <= 1'b0;
      grid_next_q  <= '0;
    end else if (!running) begin
      grid_valid_q <= 1'b0;
    end else if (walkers_start) begin
      grid_valid_q <= 1'b1;
      grid_next_q  <= search_q;
    end else if (grid_valid_q && now_i == grid_cycle) begin
      grid_next_q <= grid_next_q + EXACT_W'(cfg_i.cycle_period);
    end
  end

  `MO_ASSERT(grid_pulse_a, grid_valid_q && now_i == grid_cycle |-> cycle_boundary_i)
  `MO_ASSERT(grid_no_extra_a, grid_valid_q && cycle_boundary_i && !time_before(now_i, grid_cycle
                              ) |-> now_i == grid_cycle)
`else
  logic unused_boundary;
  assign unused_boundary = cycle_boundary_i;
`endif

endmodule
