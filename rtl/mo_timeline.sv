// Upstream timeline: turns grant requests and calendar reservations into
// burst placements. A request is taken at the input by priority, its RTT is
// looked up while its wire bytes go through a pipelined multiply to TQ, and the
// placement stage puts it at the tail or at now + RTT + lead, whichever is
// later, before the next block of reservations that the placement walker
// presents. A request that does not fit before the block is trimmed to the
// room or placed after the block. Each stage moves only into an empty stage,
// so the pipeline carries one request every 2 cycles, the rate of the
// placement recurrence on the tail. The release walker's reservations take a
// path of their own to the output stage, which takes them ahead of the
// placement stage, and each is placed at its scheduled arrival. In the OFDMA
// build the allocator's frame requests take the place of grants and moves,
// and a frame is placed with an RTT of zero and pushed to the monitor only.
// There a release is a member of its reservation frame: its bytes become
// blocks, and the first member that sends pushes the frame's one entry.
module mo_timeline
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_timeline_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS,
  parameter variant_e    VARIANT   = VARIANT_TDMA
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  time_t                               now_i,
  input  cfg_t                                cfg_i,
  input  logic                [     TQ_W+7:0] last_boundary_i,
  input  logic                                cycle_boundary_i,
  // LLID state
  input  logic                [NUM_LLIDS-1:0] active_i,
  input  epoch_t              [NUM_LLIDS-1:0] epoch_i,
  // fixed-grant calendar
  input  calendar_bank_t      [          1:0] cal_banks_i,
  input  cal_count_t          [          1:0] cal_counts_i,
  input  cal_starts_t         [          1:0] cal_block_starts_i,
  input  logic                                cal_active_bank_i,
  output logic                                cal_release_bank_o,
  // requests
  input  logic                                grant_valid_i,
  output logic                                grant_ready_o,
  input  grant_req_t                          grant_i,
  input  logic                                ack_grant_valid_i,
  output logic                                ack_grant_ready_o,
  input  grant_req_t                          ack_grant_i,
  input  logic                                disc_req_valid_i,
  output logic                                disc_req_ready_o,
  input  discovery_req_t                      disc_req_i,
  input  logic                                move_valid_i,
  output logic                                move_ready_o,
  input  gate_desc_t                          move_i,
  input  logic                                move_pending_i,
  // OFDMA frames from the allocator
  input  logic                                frame_req_valid_i,
  output logic                                frame_req_ready_o,
  input  ofdma_frame_req_t                    frame_req_i,
  output logic                                frame_placed_valid_o,
  output ofdma_frame_placed_t                 frame_placed_o,
  // placed discovery window to registration
  output logic                                disc_window_valid_o,
  output discovery_window_t                   disc_window_o,
  // RTT look-up
  output logic                                rtt_req_valid_o,
  input  logic                                rtt_req_ready_i,
  output llid_t                               rtt_req_llid_o,
  input  logic                                rtt_rsp_valid_i,
  input  rtt_t                                rtt_rsp_i,
  // expected bursts to burst monitor
  output logic                                expect_valid_o,
  input  logic                                expect_ready_i,
  output expect_t                             expect_o,
  input  exp_index_t                          expect_index_i,
  // GATE descriptors to GATE builder
  output logic                                gate_valid_o,
  input  logic                                gate_ready_i,
  output gate_desc_t                          gate_o,
  output logic                                gate_waiting_o,
  // trimmed bytes back to DBA
  output logic                                refund_valid_o,
  input  logic                                refund_ready_i,
  output refund_t                             refund_o
);

  `include "mo_assert.svh"

  localparam int unsigned MOVE_EXTRA_TQ = MAX_FRAME_CYCLES / CYCLES_PER_TQ;
  localparam int unsigned OVERHEAD_W = 10;
  localparam int unsigned FRAME_PRODUCT_W = 24;
  localparam int unsigned EXACT_W = TQ_W + BOUNDARY_FRACTION_W;
  localparam int unsigned PERIOD_NUMBER_W = 16;
  localparam logic [DUR_TQ_W-1:0] LENGTH_MAX = '1;
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  typedef logic [EXACT_W-1:0] exact_t;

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
  logic                   horizon_valid_q;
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
      horizon_valid_q     <= 1'b0;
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
      horizon_valid_q     <= 1'b1;
      trim_span_q         <= TQ_W'(min_length_tq) + TQ_W'(cfg_i.guard_tq);
    end
  end

  // Reservation frame and discovery terms
  // A member's latest egress also leaves the equalization margin, and the
  // frame is held at 16 bits like the allocator's. An OFDMA discovery GATE
  // leaves the margin too, so its lead grows by the same amount.
  tq_t                        member_margin_q;
  tq_t                        disc_lead_q;
  tq_t                        disc_complement_q;
  logic [FRAME_PRODUCT_W-1:0] frame_product_q;
  logic [       DUR_TQ_W-1:0] frame_length_q;
  logic [       DUR_TQ_W-1:0] walker_min_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_margin_q   <= '0;
      disc_lead_q       <= '0;
      disc_complement_q <= '0;
      frame_product_q   <= '0;
      frame_length_q    <= '0;
    end else begin
      member_margin_q <= egress_margin_q + TQ_W'(cfg_i.eq_margin_tq);
      if (OFDMA) begin
        disc_lead_q       <= lead_q + TQ_W'(cfg_i.eq_margin_tq);
        disc_complement_q <= 1 - member_margin_q;
      end else begin
        disc_lead_q       <= lead_q;
        disc_complement_q <= egress_complement_q;
      end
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

  // Releases in flight
  // Counted from the walker's offer to the output stage's take. While the
  // scheduler is stopped, placements wait for them, because a placement at
  // the tail would not see their reservations.
  localparam int unsigned PATH_COUNT_W = 3;

  logic                    release_valid;
  logic                    release_ready;
  logic                    fixed_take;
  logic                    output_busy;
  logic [PATH_COUNT_W-1:0] releases_in_path_q;
  logic                    releases_busy;

  assign releases_busy = release_valid || releases_in_path_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      releases_in_path_q <= '0;
    end else begin
      releases_in_path_q <= releases_in_path_q + PATH_COUNT_W'(release_valid && release_ready) -
          PATH_COUNT_W'(fixed_take);
    end
  end

  // Walker start
  // On enable both walkers start at the first period that begins after
  // now + release_lead_tq and at least 2 cycles after the tail, so that no
  // reservation lands under a burst placed before the stop. The 2 cycles are
  // for a reservation at phase 0, whose burst can arrive that much ahead of
  // the boundary. The search steps one period a cycle from the time base's
  // last boundary. It ends only once the output stage and the release path
  // are empty, and it compares with the tail as it stands then, because a
  // push or a release still settling from before the enable can move the
  // tail on. The horizon is not known in the first cycle after reset, so an
  // enable already high then waits a cycle.
  localparam time_t START_MARGIN = '{tq: '0, phase: 3'd2};

  logic   running;
  logic   enabled_q;
  logic   searching_q;
  exact_t search_q;
  time_t  search_period;
  time_t  search_after_q;
  logic   search_clear;
  logic   walkers_start;
  logic   search_done;
  time_t  tail;
  logic   tail_valid;

  assign running = cfg_i.sched_enable;
  assign search_period = exact_to_time(search_q);
  assign search_clear = time_before(
    search_after_q, search_period
  ) && (!tail_valid || !time_before(
    search_period, time_add(tail, START_MARGIN)
  ));
  assign search_done = searching_q && search_clear && !releases_busy && !output_busy;
  assign walkers_start = running && search_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q      <= 1'b0;
      searching_q    <= 1'b0;
      search_q       <= '0;
      search_after_q <= '0;
    end else begin
      enabled_q <= running && horizon_valid_q;
      if (!running) begin
        searching_q <= 1'b0;
      end else if (!enabled_q) begin
        searching_q <= horizon_valid_q;
        search_q    <= last_boundary_i;
        if (tail_valid && time_before(horizon_q, tail)) begin
          search_after_q <= tail;
        end else begin
          search_after_q <= horizon_q;
        end
      end else if (search_done) begin
        searching_q <= 1'b0;
      end else if (searching_q && !search_clear) begin
        search_q <= search_q + EXACT_W'(cfg_i.cycle_period);
      end
    end
  end

  // Walkers
  logic                        head_valid;
  logic                        head_frontier;
  time_t                       head_start;
  time_t                       head_end;
  logic                        frontier_wait;
  time_t                       frontier_need;
  logic  [PERIOD_NUMBER_W-1:0] place_period;
  logic                        switch_valid;
  logic  [PERIOD_NUMBER_W-1:0] switch_period;
  logic                        switch_bank;
  logic                        switch_taken;
  llid_t                       release_llid;
  logic  [         QLEN_W-1:0] release_bytes;
  time_t                       release_arrival;

  mo_timeline_place_walker #(
    .PERIOD_NUMBER_W(PERIOD_NUMBER_W),
    .EXACT_W        (EXACT_W),
    .VARIANT        (VARIANT)
  ) u_place_walker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .now_i             (now_i),
    .run_i             (running),
    .start_i           (walkers_start),
    .start_period_i    (search_q),
    .cal_banks_i       (cal_banks_i),
    .cal_counts_i      (cal_counts_i),
    .cal_block_starts_i(cal_block_starts_i),
    .cal_active_bank_i (cal_active_bank_i),
    .tail_i            (tail),
    .tail_valid_i      (tail_valid),
    .horizon_i         (horizon_q),
    .frontier_wait_i   (frontier_wait),
    .frontier_need_i   (frontier_need),
    .min_length_tq_i   (walker_min_length),
    .frame_length_tq_i (frame_length_q),
    .head_valid_o      (head_valid),
    .head_frontier_o   (head_frontier),
    .head_start_o      (head_start),
    .head_end_o        (head_end),
    .period_o          (place_period),
    .switch_valid_o    (switch_valid),
    .switch_period_o   (switch_period),
    .switch_bank_o     (switch_bank),
    .switch_taken_i    (switch_taken)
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

  // Input and stage 1
  logic                   stage1_valid;
  gate_desc_t             stage1_desc;
  logic       [BYTES_W:0] stage1_wire_bytes;
  logic                   lead_ready;
  logic                   stage_lookup_valid;
  logic                   stage_lookup_ready;
  llid_t                  stage_lookup_llid;
  logic                   stage_rsp_valid;

  mo_timeline_input #(
    .VARIANT(VARIANT)
  ) u_input (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .accepting_i      (accepting_q),
    .grant_valid_i    (grant_valid_i),
    .grant_ready_o    (grant_ready_o),
    .grant_i          (grant_i),
    .ack_grant_valid_i(ack_grant_valid_i),
    .ack_grant_ready_o(ack_grant_ready_o),
    .ack_grant_i      (ack_grant_i),
    .disc_req_valid_i (disc_req_valid_i),
    .disc_req_ready_o (disc_req_ready_o),
    .disc_req_i       (disc_req_i),
    .move_valid_i     (move_valid_i),
    .move_ready_o     (move_ready_o),
    .move_i           (move_i),
    .move_pending_i   (move_pending_i),
    .frame_req_valid_i(frame_req_valid_i),
    .frame_req_ready_o(frame_req_ready_o),
    .frame_req_i      (frame_req_i),
    .rtt_req_valid_o  (stage_lookup_valid),
    .rtt_req_ready_i  (stage_lookup_ready),
    .rtt_req_llid_o   (stage_lookup_llid),
    .stage_ready_i    (lead_ready),
    .valid_o          (stage1_valid),
    .desc_o           (stage1_desc),
    .wire_bytes_o     (stage1_wire_bytes)
  );

  // Multiply, length and lead stages
  logic       lead_valid;
  logic       lead_take;
  gate_desc_t lead_desc;
  phase_t     lead_rtt_phase;
  time_t      lead_time;
  tq_t        lead_start_offset;
  tq_t        lead_egress_offset;

  mo_timeline_lead #(
    .OVERHEAD_W(OVERHEAD_W),
    .VARIANT   (VARIANT)
  ) u_lead (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .overhead_i         (overhead_q),
    .lead_i             (lead_q),
    .lead_move_i        (lead_move_q),
    .frame_lead_i       (frame_lead_q),
    .frame_lead_move_i  (frame_lead_move_q),
    .disc_lead_i        (disc_lead_q),
    .egress_complement_i(egress_complement_q),
    .disc_complement_i  (disc_complement_q),
    .valid_i            (stage1_valid),
    .ready_o            (lead_ready),
    .desc_i             (stage1_desc),
    .wire_bytes_i       (stage1_wire_bytes),
    .rtt_rsp_valid_i    (stage_rsp_valid),
    .rtt_rsp_i          (rtt_rsp_i),
    .valid_o            (lead_valid),
    .take_i             (lead_take),
    .desc_o             (lead_desc),
    .rtt_phase_o        (lead_rtt_phase),
    .lead_o             (lead_time),
    .start_offset_o     (lead_start_offset),
    .egress_offset_o    (lead_egress_offset)
  );

  // Placement stage
  logic       place_clear;
  logic       place_valid;
  decision_e  place_decision;
  gate_desc_t placed_desc;
  time_t      placed_tail;
  time_t      placed_earliest;

  mo_timeline_place u_place (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .now_i          (now_i),
    .running_i      (running),
    .releases_busy_i(releases_busy),
    .trim_span_i    (trim_span_q),
    .valid_i        (lead_valid),
    .take_o         (lead_take),
    .desc_i         (lead_desc),
    .rtt_phase_i    (lead_rtt_phase),
    .lead_i         (lead_time),
    .start_offset_i (lead_start_offset),
    .egress_offset_i(lead_egress_offset),
    .head_valid_i   (head_valid),
    .head_frontier_i(head_frontier),
    .head_start_i   (head_start),
    .head_end_i     (head_end),
    .frontier_wait_o(frontier_wait),
    .frontier_need_o(frontier_need),
    .tail_i         (tail),
    .tail_valid_i   (tail_valid),
    .clear_i        (place_clear),
    .valid_o        (place_valid),
    .decision_o     (place_decision),
    .desc_o         (placed_desc),
    .tail_o         (placed_tail),
    .earliest_o     (placed_earliest)
  );

  // Release path
  logic       fixed_valid;
  gate_desc_t fixed_desc;
  logic       fixed_silent;
  time_t      fixed_tail;
  time_t      fixed_earliest;

  mo_timeline_release_path #(
    .NUM_LLIDS(NUM_LLIDS),
    .VARIANT  (VARIANT)
  ) u_release_path (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cfg_i               (cfg_i),
    .active_i            (active_i),
    .epoch_i             (epoch_i),
    .walkers_start_i     (walkers_start),
    .egress_margin_i     (egress_margin_q),
    .member_margin_i     (member_margin_q),
    .frame_length_i      (frame_length_q),
    .release_valid_i     (release_valid),
    .release_ready_o     (release_ready),
    .release_llid_i      (release_llid),
    .release_bytes_i     (release_bytes),
    .release_arrival_i   (release_arrival),
    .stage_lookup_valid_i(stage_lookup_valid),
    .stage_lookup_ready_o(stage_lookup_ready),
    .stage_lookup_llid_i (stage_lookup_llid),
    .stage_rsp_valid_o   (stage_rsp_valid),
    .rtt_req_valid_o     (rtt_req_valid_o),
    .rtt_req_ready_i     (rtt_req_ready_i),
    .rtt_req_llid_o      (rtt_req_llid_o),
    .rtt_rsp_valid_i     (rtt_rsp_valid_i),
    .rtt_rsp_i           (rtt_rsp_i),
    .tail_i              (tail),
    .tail_valid_i        (tail_valid),
    .valid_o             (fixed_valid),
    .take_i              (fixed_take),
    .desc_o              (fixed_desc),
    .silent_o            (fixed_silent),
    .tail_o              (fixed_tail),
    .earliest_o          (fixed_earliest)
  );

  // Output stage and pushes
  mo_timeline_output #(
    .VARIANT(VARIANT)
  ) u_output (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cfg_i               (cfg_i),
    .now_i               (now_i),
    .running_i           (running),
    .walkers_start_i     (walkers_start),
    .egress_margin_i     (egress_margin_q),
    .member_margin_i     (member_margin_q),
    .place_valid_i       (place_valid),
    .decision_i          (place_decision),
    .desc_i              (placed_desc),
    .tail_i              (placed_tail),
    .earliest_i          (placed_earliest),
    .place_clear_o       (place_clear),
    .busy_o              (output_busy),
    .fixed_valid_i       (fixed_valid),
    .fixed_take_o        (fixed_take),
    .fixed_desc_i        (fixed_desc),
    .fixed_silent_i      (fixed_silent),
    .fixed_tail_i        (fixed_tail),
    .fixed_earliest_i    (fixed_earliest),
    .head_valid_i        (head_valid),
    .head_start_i        (head_start),
    .tail_o              (tail),
    .tail_valid_o        (tail_valid),
    .expect_valid_o      (expect_valid_o),
    .expect_ready_i      (expect_ready_i),
    .expect_o            (expect_o),
    .expect_index_i      (expect_index_i),
    .gate_valid_o        (gate_valid_o),
    .gate_ready_i        (gate_ready_i),
    .gate_o              (gate_o),
    .gate_waiting_o      (gate_waiting_o),
    .frame_placed_valid_o(frame_placed_valid_o),
    .frame_placed_o      (frame_placed_o),
    .refund_valid_o      (refund_valid_o),
    .refund_ready_i      (refund_ready_i),
    .refund_o            (refund_o),
    .disc_window_valid_o (disc_window_valid_o),
    .disc_window_o       (disc_window_o)
  );

  logic unused_inputs;

  assign unused_inputs = ^{min_length_valid, min_length_tag};

  // A request waiting on the frontier ends more than 1 TQ short of the
  // placement walker's limit, so the walker can always read on to its end
  tq_t need_limit;

  assign need_limit = AHEAD_LIMIT_TQ - 1;

  `MO_ASSERT_KNOWN(bank_known_a, cal_active_bank_i)
  `MO_ASSERT(need_near_a, frontier_wait |-> time_before(
                          frontier_need, '{tq: horizon_q.tq + need_limit, phase: horizon_q.phase}
                          ) || (tail_valid && time_before(
                          frontier_need, '{tq: tail.tq + need_limit, phase: tail.phase})))
  `MO_ASSERT(path_count_a, fixed_take |-> releases_in_path_q != '0)
  `MO_ASSERT(path_room_a, releases_in_path_q != '1)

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
