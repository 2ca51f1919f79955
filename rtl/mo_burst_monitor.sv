// The burst monitor checks the bursts seen at the receiver against two
// expected-burst lists, the main list and the reservation list for fixed
// grants. The oldest entries of each list sit in slots with their arrivals in
// port cycles, so a burst start is matched in the cycle it is seen, to one
// head or the other, and the outcome is registered for the next one. Entries
// are resolved in place and retire in list order, which is when completions,
// statistics and events go out. A cancel from the GATE builder and the
// resolution of its entry meet in the slot update, and a cancel that finds its
// entry already decided is refused in the next cycle. In the OFDMA build a
// frame's entry, dynamic or reservation, is judged by its members, which only
// the allocator knows. It is never stale here, it always completes to the
// allocator, and its events wait for the allocator's verdict.
module mo_burst_monitor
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
  // bursts from PCS
  input  logic                              us_burst_start_i,
  input  logic                              us_burst_end_i,
  // frames from parser
  input  logic                              frame_valid_i,
  input  rx_frame_t                         frame_i,
  // expected bursts from timeline
  input  logic                              expect_valid_i,
  output logic                              expect_ready_o,
  input  expect_t                           expect_i,
  output exp_index_t                        expect_index_o,
  // cancels from GATE builder
  input  logic                              cancel_valid_i,
  input  cancel_t                           cancel_i,
  output logic                              cancel_refused_o,
  // LLID state
  input  logic              [NUM_LLIDS-1:0] active_i,
  input  epoch_t            [NUM_LLIDS-1:0] epoch_i,
  // completions to DBA
  output logic                              completion_valid_o,
  input  logic                              completion_ready_i,
  output completion_t                       completion_o,
  // OFDMA frame verdicts from the allocator
  input  logic                              verdict_valid_i,
  input  frame_verdict_t                    verdict_i,
  // discovery window results to registration
  output logic                              disc_result_valid_o,
  output discovery_result_t                 disc_result_o,
  // burst receiver reset strobe
  output logic                              brx_reset_o,
  // status
  output logic                              stat_valid_o,
  output stat_event_t                       stat_o,
  output logic                              rogue_burst_o,
  output logic                              stale_burst_o,
  output logic                              missing_burst_o,
  output logic                              early_late_burst_o,
  output logic                              damaged_fixed_o
);

  import mo_burst_monitor_pkg::*;

  `include "mo_assert.svh"

  localparam int unsigned SLOTS = 4;
  localparam int unsigned COMPLETION_DEPTH = 8;
  localparam int unsigned LLID_INDEX_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;
  localparam int unsigned NUM_LISTS = 2;
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  // Port time
  // now_cycle_q is the current cycle and next_cycle_q the one after it. Both
  // come out of a two-stage pipeline, so the offsets make up for its latency.
  localparam int unsigned OFFSET_W = 3;
  localparam logic [OFFSET_W-1:0] NOW_OFFSET = 2;
  localparam logic [OFFSET_W-1:0] NEXT_OFFSET = 3;

  cycle_t                tq_times_five_q;
  logic   [OFFSET_W-1:0] now_offset_q;
  logic   [OFFSET_W-1:0] next_offset_q;
  cycle_t                now_cycle_q;
  cycle_t                next_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tq_times_five_q <= '0;
      now_offset_q <= '0;
      next_offset_q <= '0;
      now_cycle_q <= '0;
      next_cycle_q <= '0;
    end else begin
      tq_times_five_q <= {now_i.tq[TQ_W-3:0], 2'b00} + now_i.tq;
      now_offset_q <= now_i.phase + NOW_OFFSET;
      next_offset_q <= now_i.phase + NEXT_OFFSET;
      now_cycle_q <= tq_times_five_q + CYCLE_W'(now_offset_q);
      next_cycle_q <= tq_times_five_q + CYCLE_W'(next_offset_q);
    end
  end

  // Window edges
  // Worked out from next_cycle_q, so each is exact in the cycle it is used.
  // They follow the window registers a cycle late, which is safe because
  // those are locked while the scheduler runs.
  localparam int unsigned LEAD_W = $bits(cfg_i.brx_lead_cycles) + 1;

  edges_t              edges_q;
  logic   [LEAD_W-1:0] lead_after_next;

  assign lead_after_next = LEAD_W'(cfg_i.brx_lead_cycles) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else begin
      edges_q.early_open <= next_cycle_q + CYCLE_W'(cfg_i.early_window_cycles);
      edges_q.on_time_open <= next_cycle_q + CYCLE_W'(cfg_i.on_time_tol_cycles);
      edges_q.on_time_close <= next_cycle_q - CYCLE_W'(cfg_i.on_time_tol_cycles);
      edges_q.late_close <= next_cycle_q - CYCLE_W'(cfg_i.late_window_cycles);
      edges_q.strobe <= next_cycle_q + CYCLE_W'(lead_after_next);
    end
  end

  // Expected lists
  // Index 0 is the main list and index 1 the reservation list, as bit 8 of
  // an expected-burst index.
  logic                       offered_fixed;
  logic       [NUM_LISTS-1:0] list_push;
  logic       [NUM_LISTS-1:0] list_ready;
  exp_index_t [NUM_LISTS-1:0] list_index;
  logic       [NUM_LISTS-1:0] cancel_listed;
  logic       [NUM_LISTS-1:0] landing_valid;
  logic       [NUM_LISTS-1:0] landing_ready;
  landing_t   [NUM_LISTS-1:0] landing;
  logic       [NUM_LISTS-1:0] slot_retire;
  logic                       window_retire;

  // In the OFDMA build a cancel of a reservation frame's entry is refused,
  // because the frame's other members still send in it
  logic                       cancel_valid;
  logic                       cancel_kept;

  assign cancel_kept = OFDMA && cancel_i.index[EXP_INDEX_W-1];
  assign cancel_valid = cancel_valid_i && !cancel_kept;

  assign offered_fixed = expect_i.kind == GRANT_FIXED;
  assign list_push[LIST_MAIN] = expect_valid_i && !offered_fixed;
  assign list_push[LIST_RESERVATION] = expect_valid_i && offered_fixed;
  assign expect_ready_o = list_ready[offered_fixed];
  assign expect_index_o = list_index[offered_fixed];

  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_list
    mo_burst_monitor_list #(
      .SLOTS(SLOTS),
      .LIST (1'(list))
    ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .cfg_i          (cfg_i),
      .expect_valid_i (list_push[list]),
      .expect_ready_o (list_ready[list]),
      .expect_i       (expect_i),
      .expect_index_o (list_index[list]),
      .cancel_valid_i (cancel_valid),
      .cancel_i       (cancel_i),
      .cancel_listed_o(cancel_listed[list]),
      .landing_valid_o(landing_valid[list]),
      .landing_ready_i(landing_ready[list]),
      .landing_o      (landing[list]),
      .slot_retire_i  (slot_retire[list]),
      .window_retire_i(list == LIST_MAIN ? window_retire : 1'b0)
    );
  end

  // Discovery window
  // Discovery entries come only through the main list and wait there while a
  // window is still running.
  logic window_idle;
  logic window_load;
  logic window_open;
  logic window_strobe;
  logic window_cancel;
  logic window_damage;
  logic matched;
  logic matched_fixed;

  assign landing_ready[LIST_MAIN] = landing[LIST_MAIN].kind != GRANT_DISCOVERY || window_idle;
  assign landing_ready[LIST_RESERVATION] = 1'b1;
  assign window_load = landing_valid[LIST_MAIN] && landing[LIST_MAIN].kind == GRANT_DISCOVERY &&
                       window_idle;

  mo_burst_monitor_window u_window (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .now_cycle_i        (now_cycle_q),
    .next_cycle_i       (next_cycle_q),
    .idle_o             (window_idle),
    .load_i             (window_load),
    .entry_i            (landing[LIST_MAIN]),
    .cancel_valid_i     (cancel_valid),
    .cancel_i           (cancel_i),
    .cancel_taken_o     (window_cancel),
    .us_burst_start_i   (us_burst_start_i),
    .us_burst_end_i     (us_burst_end_i),
    .matched_i          (matched),
    .frame_valid_i      (frame_valid_i),
    .frame_i            (frame_i),
    .open_o             (window_open),
    .strobe_o           (window_strobe),
    .retire_o           (window_retire),
    .disc_result_valid_o(disc_result_valid_o),
    .disc_result_o      (disc_result_o),
    .damaged_fixed_o    (window_damage)
  );

  // Slots of each list
  logic       [NUM_LISTS-1:0]            land;
  logic       [NUM_LISTS-1:0]            candidate;
  logic       [NUM_LISTS-1:0]            candidate_on_time;
  cycle_t     [NUM_LISTS-1:0]            candidate_arrival;
  llid_t      [NUM_LISTS-1:0]            candidate_llid;
  epoch_t     [NUM_LISTS-1:0]            candidate_epoch;
  logic       [NUM_LISTS-1:0]            match;
  logic       [NUM_LISTS-1:0]            slot_cancel;
  logic       [NUM_LISTS-1:0]            slot_strobe;
  slot_t      [NUM_LISTS-1:0]            front;
  logic       [NUM_LISTS-1:0]            front_done;
  exp_index_t [NUM_LISTS-1:0][SLOTS-1:0] slot_index;
  logic       [NUM_LISTS-1:0][SLOTS-1:0] resolving;

  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_slots
    assign land[list] = landing_valid[list] && landing[list].kind != GRANT_DISCOVERY;

    mo_burst_monitor_slots #(
      .SLOTS(SLOTS),
      .LIST (1'(list))
    ) u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .edges_i            (edges_q),
      .land_i             (land[list]),
      .landing_i          (landing[list]),
      .candidate_o        (candidate[list]),
      .candidate_on_time_o(candidate_on_time[list]),
      .candidate_arrival_o(candidate_arrival[list]),
      .candidate_llid_o   (candidate_llid[list]),
      .candidate_epoch_o  (candidate_epoch[list]),
      .match_i            (match[list]),
      .cancel_valid_i     (cancel_valid),
      .cancel_i           (cancel_i),
      .cancel_taken_o     (slot_cancel[list]),
      .strobe_o           (slot_strobe[list]),
      .front_o            (front[list]),
      .front_done_o       (front_done[list]),
      .retire_i           (slot_retire[list]),
      .slot_index_o       (slot_index[list]),
      .resolving_o        (resolving[list])
    );
  end

  // Burst matching
  // When a start falls in the windows of both heads, the head it is on time
  // for wins, and otherwise the earlier head. Inside a discovery window only
  // the reservation head is tried, so a match there is always a fixed one.
  logic main_earlier;
  logic take_reservation;
  logic rogue;
  logic discovery_burst;

  assign main_earlier = cycle_before(
    candidate_arrival[LIST_MAIN], candidate_arrival[LIST_RESERVATION]
  );

  always_comb begin
    take_reservation = candidate[LIST_RESERVATION];
    if (candidate[LIST_RESERVATION] && candidate[LIST_MAIN] && !window_open) begin
      if (candidate_on_time[LIST_MAIN] != candidate_on_time[LIST_RESERVATION]) begin
        take_reservation = candidate_on_time[LIST_RESERVATION];
      end else begin
        take_reservation = !main_earlier;
      end
    end
  end

  assign match[LIST_RESERVATION] = us_burst_start_i && take_reservation;
  assign match[LIST_MAIN] = us_burst_start_i && candidate[LIST_MAIN] && !take_reservation &&
                           !window_open;
  assign matched = |match;
  assign matched_fixed = match[LIST_RESERVATION];
  assign rogue = us_burst_start_i && !matched && !window_open;
  assign discovery_burst = us_burst_start_i && !matched && window_open;

  // Damaged fixed bursts
  // The window flags a bad frame in a fixed burst inside it one cycle after
  // the frame, and we flag a start that overlaps a running fixed burst one
  // cycle after the start. Both go out one cycle later still, which gives the
  // retirement below a cycle to step aside. A burst already flagged by the
  // window is not flagged again for an overlap.
  //
  // Damage counts only for a live entry. We keep the LLID and epoch of the
  // entry the running fixed burst matched and look its epoch up every cycle.
  // The window's flag refers to the burst of the cycle before it, so it takes
  // the look-up of that cycle.
  logic   fixed_running_q;
  logic   fixed_flagged_q;
  logic   started_q;
  llid_t  fixed_llid_q;
  epoch_t fixed_epoch_q;
  logic   fixed_live;
  logic   fixed_live_q;
  logic   window_flags_current;
  logic   overlap;
  logic   overlap_q;
  logic   burst_damage;

  assign fixed_live = 32'(fixed_llid_q) < NUM_LLIDS &&
                      epoch_i[LLID_INDEX_W'(fixed_llid_q)] == fixed_epoch_q;
  assign window_flags_current = window_damage && !started_q;
  assign overlap = us_burst_start_i && !us_burst_end_i && fixed_running_q && !fixed_flagged_q &&
                   !window_flags_current;
  assign burst_damage = (window_damage && fixed_live_q) || overlap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_running_q <= 1'b0;
      fixed_flagged_q <= 1'b0;
      started_q <= 1'b0;
      fixed_llid_q <= '0;
      fixed_epoch_q <= '0;
      fixed_live_q <= 1'b0;
      overlap_q <= 1'b0;
    end else begin
      started_q <= us_burst_start_i;
      fixed_live_q <= fixed_live;
      overlap_q <= overlap && fixed_live;
      if (us_burst_start_i) begin
        fixed_running_q <= matched_fixed;
        fixed_flagged_q <= 1'b0;
      end else begin
        if (us_burst_end_i) begin
          fixed_running_q <= 1'b0;
        end
        if (window_flags_current) begin
          fixed_flagged_q <= 1'b1;
        end
      end
      if (matched_fixed) begin
        fixed_llid_q  <= candidate_llid[LIST_RESERVATION];
        fixed_epoch_q <= candidate_epoch[LIST_RESERVATION];
      end
    end
  end

  // Retirement
  // One entry retires per cycle, the earlier of the two fronts when both are
  // done. Staleness is judged in the cycle an entry retires, with one epoch
  // look-up for the front that goes. A reservation front whose result raises
  // the damaged-fixed event waits while a burst pulse is on its way, so the
  // two never share a pulse. The order is picked before the look-up, so the
  // main front waits with an earlier reservation front held this way.
  logic  [   NUM_LISTS-1:0] front_damaging;
  logic                     retire_reservation;
  slot_t                    chosen;
  logic  [LLID_INDEX_W-1:0] chosen_llid_index;
  logic                     chosen_stale;
  logic                     chosen_held;
  logic                     chosen_done;
  logic                     needs_completion;
  logic                     completion_push_ready;
  logic                     retire;
  logic                     chosen_frame;

  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_front
    assign front_damaging[list] = !OFDMA && front[list].kind == GRANT_FIXED &&
                                  !front[list].cancelled && front[list].result != BURST_ON_TIME;
  end

  always_comb begin
    retire_reservation = front_done[LIST_RESERVATION];
    if (front_done[LIST_RESERVATION] && front_done[LIST_MAIN]) begin
      retire_reservation = cycle_before(front[LIST_RESERVATION].arrival, front[LIST_MAIN].arrival);
    end
  end

  assign chosen = front[retire_reservation];
  assign chosen_llid_index = LLID_INDEX_W'(chosen.llid);
  assign chosen_frame = OFDMA && chosen.kind inside {GRANT_FRAME, GRANT_FIXED};
  assign chosen_stale = !chosen_frame && (32'(chosen.llid) >= NUM_LLIDS ||
                                          epoch_i[chosen_llid_index] != chosen.epoch);
  assign chosen_held = front_damaging[retire_reservation] && !chosen_stale && burst_damage;
  assign chosen_done = front_done[retire_reservation] && !chosen_held;
  assign needs_completion = chosen.cancelled ? chosen.drop : !chosen_stale;
  assign retire = chosen_done && (!needs_completion || completion_push_ready) && !verdict_valid_i;
  assign slot_retire[LIST_MAIN] = retire && !retire_reservation;
  assign slot_retire[LIST_RESERVATION] = retire && retire_reservation;

  // Cancels
  // A cancel is taken by the list, a slot or the window that holds its entry.
  // Otherwise the burst or the expiry has decided the entry first, and the
  // builder learns from the refusal that its move must not happen.
  logic cancel_taken;
  logic cancel_refused_q;

  assign cancel_taken = |cancel_listed || window_cancel || |slot_cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_refused_q <= 1'b0;
    end else begin
      cancel_refused_q <= cancel_valid_i && !cancel_taken;
    end
  end

  assign cancel_refused_o = cancel_refused_q;

  // Completions
  // A reservation frame's completion names its entry, by which the allocator
  // finds the frame's members.
  completion_t                                  completion;
  logic        [$clog2(COMPLETION_DEPTH+1)-1:0] completion_count;

  always_comb begin
    completion.kind = chosen.kind;
    completion.llid = chosen.llid;
    completion.epoch = chosen.epoch;
    completion.tag = chosen.tag;
    completion.result = chosen.cancelled ? BURST_DROPPED : chosen.result;
    if (chosen_frame && chosen.kind == GRANT_FIXED) begin
      completion.llid = llid_t'(chosen.entry);
    end
  end

  mo_fifo #(
    .WIDTH($bits(completion_t)),
    .DEPTH(COMPLETION_DEPTH)
  ) u_completions (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(retire && needs_completion),
    .push_ready_o(completion_push_ready),
    .push_data_i (completion),
    .pop_valid_o (completion_valid_o),
    .pop_ready_i (completion_ready_i),
    .pop_data_o  (completion_o),
    .count_o     (completion_count)
  );

  // Statistics and events
  logic              counted;
  logic              chosen_bad;
  logic              result_damage;
  logic              verdict_damage;
  logic        [1:0] damage_due;
  logic        [1:0] damage_waiting_q;
  logic              brx_reset_q;
  logic              rogue_q;
  logic              stat_valid_q;
  stat_event_t       stat_q;
  logic              stale_burst_q;
  logic              missing_burst_q;
  logic              early_late_burst_q;
  logic              damaged_fixed_q;

  // A dropped entry counts as a bad burst, and one cancelled for a move is not
  // counted because its grant completes again from the later entry. A frame's
  // events come from its verdict, in a cycle in which nothing retires.
  assign counted = retire && !chosen_stale && (!chosen.cancelled || chosen.drop);
  assign chosen_bad = chosen.cancelled || chosen.result != BURST_ON_TIME;
  assign result_damage = counted && front_damaging[retire_reservation];

  // A live reservation frame that was not on time pulses damaged-fixed with
  // its verdict. The verdict cannot wait, so a pulse that meets a burst's
  // pulse goes out in the next free cycle instead.
  assign verdict_damage = verdict_valid_i && verdict_i.reservation && verdict_i.live &&
                          verdict_i.result != BURST_ON_TIME;
  assign damage_due = damage_waiting_q + 2'(verdict_damage);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      brx_reset_q <= 1'b0;
      rogue_q <= 1'b0;
      stat_valid_q <= 1'b0;
      stat_q <= '0;
      stale_burst_q <= 1'b0;
      missing_burst_q <= 1'b0;
      early_late_burst_q <= 1'b0;
      damaged_fixed_q <= 1'b0;
      damage_waiting_q <= '0;
    end else begin
      brx_reset_q <= |slot_strobe || window_strobe;
      rogue_q <= rogue;
      stat_valid_q <= counted && !chosen_frame;
      if (counted) begin
        stat_q.llid <= chosen.llid;
        stat_q.counter <= chosen_bad ? STAT_BURSTS_BAD : STAT_BURSTS_OK;
        stat_q.amount <= STAT_AMOUNT_W'(1);
      end
      stale_burst_q <= (retire && !chosen.cancelled && chosen_stale &&
                        chosen.result != BURST_MISSING) ||
                       (verdict_valid_i && !verdict_i.live && verdict_i.result != BURST_MISSING);
      missing_burst_q <= (counted && !chosen_frame && !chosen.cancelled &&
                          chosen.result == BURST_MISSING) ||
                         (verdict_valid_i && verdict_i.live && verdict_i.result == BURST_MISSING);
      early_late_burst_q <= (counted && !chosen_frame && !chosen.cancelled &&
                             chosen.result inside {BURST_EARLY, BURST_LATE}) ||
                            (verdict_valid_i && verdict_i.live &&
                             verdict_i.result inside {BURST_EARLY, BURST_LATE});
      damaged_fixed_q <= burst_damage || result_damage || damage_due != '0;
      damage_waiting_q <= damage_due - 2'(!burst_damage && !result_damage && damage_due != '0);
    end
  end

  assign brx_reset_o = brx_reset_q;
  assign rogue_burst_o = rogue_q;
  assign stat_valid_o = stat_valid_q;
  assign stat_o = stat_q;
  assign stale_burst_o = stale_burst_q;
  assign missing_burst_o = missing_burst_q;
  assign early_late_burst_o = early_late_burst_q;
  assign damaged_fixed_o = damaged_fixed_q;

  // Staleness is decided by the epoch alone, because REGISTER_ACK entries
  // belong to LLIDs that are not active yet
  logic unused_active;
  logic unused_chosen;
  logic unused_completion_count;
  logic unused_bookkeeping;
  assign unused_active = ^active_i;
  assign unused_chosen = ^{chosen.valid, chosen.arrival, chosen.strobe_done, chosen.resolved};
  assign unused_completion_count = ^completion_count;
  assign unused_bookkeeping = ^{slot_index, resolving, candidate_llid[LIST_MAIN],
                                candidate_epoch[LIST_MAIN]};

  // Assertions
  `MO_ASSERT_KNOWN(burst_known_a, {us_burst_start_i, us_burst_end_i, frame_valid_i})
  `MO_ASSERT_KNOWN(cancel_valid_known_a, cancel_valid_i)
  `MO_ASSERT_KNOWN(completion_ready_known_a, completion_ready_i)
  `MO_ASSERT(rogue_after_start_a, rogue_burst_o |-> $past(us_burst_start_i))
  `MO_ASSERT(one_result_per_start_a, us_burst_start_i |-> $onehot({matched, rogue, discovery_burst}
                                                                   ))
  `MO_ASSERT(one_match_a, $onehot0(match))
  `MO_ASSERT(damage_pulses_apart_a, !(burst_damage && result_damage))
  `MO_ASSERT(damage_waits_little_a, damage_waiting_q != 2'd3)
  `MO_ASSERT(window_match_fixed_a, us_burst_start_i && window_open |-> !match[LIST_MAIN])
  `MO_ASSERT(reservation_fixed_only_a,
             front[LIST_RESERVATION].valid |-> front[LIST_RESERVATION].kind == GRANT_FIXED)
  `MO_ASSERT(main_no_fixed_a, front[LIST_MAIN].valid |-> front[LIST_MAIN].kind != GRANT_FIXED)
  if (!OFDMA) begin : g_tdma_checks
    `MO_ASSERT(no_frame_a, !(expect_valid_i && expect_i.kind == GRANT_FRAME))
    `MO_ASSERT(no_verdict_a, !verdict_valid_i)
  end else begin : g_ofdma_checks
    `MO_ASSERT(reservation_never_cancelled_a,
               front[LIST_RESERVATION].valid |-> !front[LIST_RESERVATION].cancelled)
  end
  `MO_ASSERT_KNOWN(verdict_valid_known_a, verdict_valid_i)
  `MO_ASSERT(
    verdict_result_a,
    verdict_valid_i |-> verdict_i.result inside {BURST_ON_TIME, BURST_EARLY, BURST_LATE, BURST_MISSING})
  `MO_COVER(verdict_holds_retire_c, verdict_valid_i && chosen_done)
  `MO_COVER(frame_retired_c, retire && chosen_frame)

  // Every cancel takes effect or is refused in the next cycle, never both
  `MO_ASSERT(cancel_answered_a, cancel_valid_i |=> cancel_refused_o == !$past(cancel_taken))
  `MO_ASSERT(cancel_one_place_a, cancel_valid_i |-> $onehot0({cancel_listed, window_cancel,
                                                              slot_cancel}))

`ifndef SYNTHESIS
  // Entry and grant bookkeeping for the checks below
  // open_q marks entries pushed and neither resolved nor retired.
  logic   [EXP_DEPTH-1:0] open_q;
  logic   [EXP_DEPTH-1:0] discovery_q;
  logic   [NUM_LLIDS-1:0] completed_q;
  epoch_t                 completed_epoch_q[NUM_LLIDS];
  tag_t                   completed_tag_q  [NUM_LLIDS];
  logic                   grant_completion;
  logic                   repeated_tag;
  assign grant_completion = retire && needs_completion &&
                            chosen.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
                            32'(chosen.llid) < NUM_LLIDS;
  assign repeated_tag = completed_q[chosen_llid_index] &&
                        completed_epoch_q[chosen_llid_index] == chosen.epoch &&
                        completed_tag_q[chosen_llid_index] == chosen.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      discovery_q <= '0;
      completed_q <= '0;
    end else begin
      for (int list = 0; list < NUM_LISTS; list++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (resolving[list][k]) begin
            open_q[slot_index[list][k]] <= 1'b0;
          end
        end
      end
      if (retire) begin
        open_q[{retire_reservation, chosen.entry}] <= 1'b0;
      end
      if (expect_valid_i && expect_ready_o) begin
        open_q[expect_index_o] <= 1'b1;
        discovery_q[expect_index_o] <= expect_i.kind == GRANT_DISCOVERY;
      end
      if (grant_completion) begin
        completed_q[chosen_llid_index] <= 1'b1;
        completed_epoch_q[chosen_llid_index] <= chosen.epoch;
        completed_tag_q[chosen_llid_index] <= chosen.tag;
      end
    end
  end

  // A grant completes once. Its tag changes with every grant the DBA issues,
  // so two completions of one LLID in a row with the same epoch and tag mean
  // that one grant completed twice, as from the entry it left by a move and
  // from its new entry.
  `MO_ASSERT(tag_completes_once_a, grant_completion |-> !repeated_tag)

  // A cancel is taken only by an entry still open, and a refused one found
  // its entry resolved or gone
  `MO_ASSERT(
    cancel_taken_open_a,
    cancel_valid_i && cancel_taken && !discovery_q[cancel_i.index] |-> open_q[cancel_i.index])
  `MO_ASSERT(cancel_refused_decided_a,
             cancel_valid && !cancel_taken && !discovery_q[cancel_i.index] |=> !open_q[$past
             (cancel_i.index)])
`endif

  `MO_COVER(cancel_refused_c, cancel_refused_o)
  `MO_COVER(completion_blocked_c, chosen_done && needs_completion && !completion_push_ready)
  `MO_COVER(both_heads_c, us_burst_start_i && &candidate)
  `MO_COVER(
    both_heads_on_time_pick_c,
    us_burst_start_i && &candidate && candidate_on_time[LIST_MAIN] != candidate_on_time[LIST_RESERVATION])
  `MO_COVER(both_fronts_done_c, &front_done)
  `MO_COVER(retire_waits_for_damage_c, chosen_held && retire_reservation)
  `MO_COVER(main_waits_for_damage_c, chosen_held && front_done[LIST_MAIN])
  `MO_COVER(fixed_in_window_c, matched_fixed && window_open)
  `MO_COVER(overlap_c, overlap)
  `MO_COVER(overlap_after_bad_frame_c,
            us_burst_start_i && !us_burst_end_i && fixed_running_q && fixed_flagged_q)

endmodule
