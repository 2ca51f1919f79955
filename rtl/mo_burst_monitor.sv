// The burst monitor checks the bursts seen at the receiver against the
// expected-burst list. The oldest entries sit in a few slots with their windows already
// in port cycles, so a burst start is matched in the cycle it is seen and the
// outcome is registered for the next one. Entries are resolved in place and
// retire in list order, which is when completions, statistics and events go
// out, and the receiver reset strobe fires from the same slots. A cancel from
// the GATE builder and the resolution of its entry meet in the slot update, and
// a cancel that finds its entry already decided is refused in the next cycle.
module mo_burst_monitor
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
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
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned COMPLETION_DEPTH = 8;
  localparam int unsigned LLID_INDEX_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;

  typedef struct packed {
    logic          valid;
    grant_kind_e   kind;
    llid_t         llid;
    epoch_t        epoch;
    tag_t          tag;
    exp_index_t    index;
    cycle_t        early_open;
    cycle_t        on_time_open;
    cycle_t        on_time_close;
    cycle_t        late_close;
    cycle_t        strobe;
    logic          strobe_done;
    logic          resolved;
    burst_result_e result;
    logic          cancelled;
    logic          drop;
  } slot_t;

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

  // Expected list
  logic     landing_valid;
  logic     landing_ready;
  landing_t landing;
  logic     slot_retire;
  logic     window_retire;
  logic     cancel_listed;

  mo_burst_monitor_list #(
    .SLOTS(SLOTS)
  ) u_list (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .now_i          (now_i),
    .cfg_i          (cfg_i),
    .expect_valid_i (expect_valid_i),
    .expect_ready_o (expect_ready_o),
    .expect_i       (expect_i),
    .expect_index_o (expect_index_o),
    .cancel_valid_i (cancel_valid_i),
    .cancel_i       (cancel_i),
    .cancel_listed_o(cancel_listed),
    .landing_valid_o(landing_valid),
    .landing_ready_i(landing_ready),
    .landing_o      (landing),
    .slot_retire_i  (slot_retire),
    .window_retire_i(window_retire)
  );

  // Discovery window
  logic window_idle;
  logic window_load;
  logic window_open;
  logic window_strobe;
  logic window_cancel;
  logic matched;

  assign landing_ready = landing.kind != GRANT_DISCOVERY || window_idle;
  assign window_load   = landing_valid && landing.kind == GRANT_DISCOVERY && window_idle;

  mo_burst_monitor_window u_window (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .now_cycle_i        (now_cycle_q),
    .next_cycle_i       (next_cycle_q),
    .idle_o             (window_idle),
    .load_i             (window_load),
    .entry_i            (landing),
    .cancel_valid_i     (cancel_valid_i),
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
    .damaged_fixed_o    (damaged_fixed_o)
  );

  // Slot state against now
  slot_t                    slot_q         [SLOTS];
  logic  [SLOT_COUNT_W-1:0] slot_count_q;
  logic  [       SLOTS-1:0] pending;
  logic  [       SLOTS-1:0] expired;
  logic  [       SLOTS-1:0] too_early;
  logic  [       SLOTS-1:0] early;
  logic  [       SLOTS-1:0] late;
  logic  [       SLOTS-1:0] strobe_due;
  logic  [       SLOTS-1:0] strobe_waiting;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      pending[k] = slot_q[k].valid && !slot_q[k].resolved && !slot_q[k].cancelled;
      expired[k] = cycle_before(slot_q[k].late_close, now_cycle_q);
      too_early[k] = cycle_before(now_cycle_q, slot_q[k].early_open);
      early[k] = cycle_before(now_cycle_q, slot_q[k].on_time_open);
      late[k] = cycle_before(slot_q[k].on_time_close, now_cycle_q);
      strobe_due[k] = !cycle_before(next_cycle_q, slot_q[k].strobe);
      strobe_waiting[k] = slot_q[k].valid && !slot_q[k].strobe_done && !slot_q[k].cancelled;
    end
  end

  // Burst matching
  // A start is matched against the oldest entry that is neither resolved nor
  // past its late window, which skips heads that expire in this same cycle.
  logic                             target_found;
  logic          [SLOT_INDEX_W-1:0] target;
  logic                             strobe_found;
  logic          [SLOT_INDEX_W-1:0] strobe_slot;
  burst_result_e                    target_result;
  logic                             rogue;
  logic                             discovery_burst;
  logic                             slot_strobe;

  always_comb begin
    target_found = 1'b0;
    target = '0;
    strobe_found = 1'b0;
    strobe_slot = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (pending[k] && !expired[k]) begin
        target_found = 1'b1;
        target = SLOT_INDEX_W'(k);
      end
      if (strobe_waiting[k]) begin
        strobe_found = 1'b1;
        strobe_slot  = SLOT_INDEX_W'(k);
      end
    end
  end

  always_comb begin
    if (early[target]) begin
      target_result = BURST_EARLY;
    end else if (late[target]) begin
      target_result = BURST_LATE;
    end else begin
      target_result = BURST_ON_TIME;
    end
  end

  assign matched = us_burst_start_i && target_found && !too_early[target];
  assign rogue = us_burst_start_i && !matched && !window_open;
  assign discovery_burst = us_burst_start_i && !matched && window_open;
  assign slot_strobe = strobe_found && strobe_due[strobe_slot];

  // Retirement
  // An entry resolved by a burst that came before its strobe time stays until
  // the strobe has gone out. Staleness is judged in the cycle an entry retires.
  slot_t                    front;
  logic                     front_done;
  logic                     front_stale;
  logic                     needs_completion;
  logic                     completion_push_ready;
  logic  [LLID_INDEX_W-1:0] front_llid_index;

  assign front = slot_q[0];
  assign front_llid_index = LLID_INDEX_W'(front.llid);
  assign front_done = front.valid && (front.cancelled || (front.resolved && front.strobe_done));
  assign front_stale = 32'(front.llid) >= NUM_LLIDS || epoch_i[front_llid_index] != front.epoch;
  assign needs_completion = front.cancelled ? front.drop : !front_stale;
  assign slot_retire = front_done && (!needs_completion || completion_push_ready);

  // Cancels
  // A slot takes a cancel only while it has no result and none arrives in this
  // cycle. Otherwise the burst or the expiry has decided the entry first, and
  // the builder learns from the refusal that its move must not happen.
  logic [SLOTS-1:0] slot_cancel;
  logic             cancel_taken;
  logic             cancel_refused_q;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_cancel[k] = cancel_valid_i && slot_q[k].valid && !slot_q[k].resolved &&
                       cancel_i.index == slot_q[k].index && !(pending[k] && expired[k]) &&
                       !(matched && target == SLOT_INDEX_W'(k));
    end
  end

  assign cancel_taken = cancel_listed || window_cancel || |slot_cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_refused_q <= 1'b0;
    end else begin
      cancel_refused_q <= cancel_valid_i && !cancel_taken;
    end
  end

  assign cancel_refused_o = cancel_refused_q;

  // Slot updates
  slot_t                    slot_updated  [SLOTS];
  slot_t                    slot_d        [SLOTS];
  slot_t                    landed;
  logic                     land;
  logic  [SLOT_COUNT_W-1:0] land_position;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_updated[k] = slot_q[k];
      if (pending[k] && expired[k]) begin
        slot_updated[k].resolved = 1'b1;
        slot_updated[k].result   = BURST_MISSING;
      end else if (matched && target == SLOT_INDEX_W'(k)) begin
        slot_updated[k].resolved = 1'b1;
        slot_updated[k].result   = target_result;
      end else if (slot_cancel[k]) begin
        slot_updated[k].cancelled = 1'b1;
        slot_updated[k].drop = cancel_i.drop;
      end
      if (slot_strobe && strobe_slot == SLOT_INDEX_W'(k)) begin
        slot_updated[k].strobe_done = 1'b1;
      end
    end
  end

  always_comb begin
    landed.valid = 1'b1;
    landed.kind = landing.kind;
    landed.llid = landing.llid;
    landed.epoch = landing.epoch;
    landed.tag = landing.tag;
    landed.index = landing.index;
    landed.early_open = landing.early_open;
    landed.on_time_open = landing.on_time_open;
    landed.on_time_close = landing.on_time_close;
    landed.late_close = landing.late_close;
    landed.strobe = landing.strobe;
    landed.strobe_done = 1'b0;
    landed.resolved = 1'b0;
    landed.result = BURST_ON_TIME;
    landed.cancelled = landing.cancelled;
    landed.drop = landing.drop;
  end

  assign land = landing_valid && landing.kind != GRANT_DISCOVERY;
  assign land_position = slot_count_q - SLOT_COUNT_W'(slot_retire);

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      if (!slot_retire) begin
        slot_d[k] = slot_updated[k];
      end else if (k < SLOTS - 1) begin
        slot_d[k] = slot_updated[k+1];
      end else begin
        slot_d[k] = '0;
      end
      if (land && land_position == SLOT_COUNT_W'(k)) begin
        slot_d[k] = landed;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < SLOTS; k++) begin
        slot_q[k] <= '0;
      end
      slot_count_q <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        slot_q[k] <= slot_d[k];
      end
      slot_count_q <= land_position + SLOT_COUNT_W'(land);
    end
  end

  // Completions
  completion_t                                  completion;
  logic        [$clog2(COMPLETION_DEPTH+1)-1:0] completion_count;

  always_comb begin
    completion.kind = front.kind;
    completion.llid = front.llid;
    completion.epoch = front.epoch;
    completion.tag = front.tag;
    completion.result = front.cancelled ? BURST_DROPPED : front.result;
  end

  mo_fifo #(
    .WIDTH($bits(completion_t)),
    .DEPTH(COMPLETION_DEPTH)
  ) u_completions (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(slot_retire && needs_completion),
    .push_ready_o(completion_push_ready),
    .push_data_i (completion),
    .pop_valid_o (completion_valid_o),
    .pop_ready_i (completion_ready_i),
    .pop_data_o  (completion_o),
    .count_o     (completion_count)
  );

  // Statistics and events
  logic        counted;
  logic        front_bad;
  logic        brx_reset_q;
  logic        rogue_q;
  logic        stat_valid_q;
  stat_event_t stat_q;
  logic        stale_burst_q;
  logic        missing_burst_q;
  logic        early_late_burst_q;

  // A dropped entry counts as a bad burst, and one cancelled for a move is not
  // counted because its grant completes again from the later entry
  assign counted   = slot_retire && !front_stale && (!front.cancelled || front.drop);
  assign front_bad = front.cancelled || front.result != BURST_ON_TIME;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      brx_reset_q <= 1'b0;
      rogue_q <= 1'b0;
      stat_valid_q <= 1'b0;
      stat_q <= '0;
      stale_burst_q <= 1'b0;
      missing_burst_q <= 1'b0;
      early_late_burst_q <= 1'b0;
    end else begin
      brx_reset_q <= slot_strobe || window_strobe;
      rogue_q <= rogue;
      stat_valid_q <= counted;
      if (counted) begin
        stat_q.llid <= front.llid;
        stat_q.counter <= front_bad ? STAT_BURSTS_BAD : STAT_BURSTS_OK;
        stat_q.amount <= STAT_AMOUNT_W'(1);
      end
      stale_burst_q <= slot_retire && !front.cancelled && front_stale &&
                       front.result != BURST_MISSING;
      missing_burst_q <= counted && !front.cancelled && front.result == BURST_MISSING;
      early_late_burst_q <= counted && !front.cancelled &&
                            front.result inside {BURST_EARLY, BURST_LATE};
    end
  end

  assign brx_reset_o = brx_reset_q;
  assign rogue_burst_o = rogue_q;
  assign stat_valid_o = stat_valid_q;
  assign stat_o = stat_q;
  assign stale_burst_o = stale_burst_q;
  assign missing_burst_o = missing_burst_q;
  assign early_late_burst_o = early_late_burst_q;

  // Staleness is decided by the epoch alone, because REGISTER_ACK entries
  // belong to LLIDs that are not active yet
  logic unused_active;
  logic unused_front;
  logic unused_completion_count;
  assign unused_active = ^active_i;
  assign unused_front = ^{front.index, front.early_open, front.on_time_open, front.on_time_close,
                          front.late_close, front.strobe};
  assign unused_completion_count = ^completion_count;

  // Assertions
  `MO_ASSERT_KNOWN(burst_known_a, {us_burst_start_i, us_burst_end_i, frame_valid_i})
  `MO_ASSERT_KNOWN(cancel_valid_known_a, cancel_valid_i)
  `MO_ASSERT_KNOWN(completion_ready_known_a, completion_ready_i)
  `MO_ASSERT(rogue_after_start_a, rogue_burst_o |-> $past(us_burst_start_i))
  `MO_ASSERT(slot_strobe_exact_a, slot_strobe |-> next_cycle_q == slot_q[strobe_slot].strobe)
  `MO_ASSERT(slot_room_a, land |-> land_position < SLOT_COUNT_W'(SLOTS))
  `MO_ASSERT(slot_count_a, slot_count_q <= SLOT_COUNT_W'(SLOTS))
  `MO_ASSERT(one_result_per_start_a, us_burst_start_i |-> $onehot({matched, rogue, discovery_burst}
                                                                   ))

  // Valid slots stay packed at the front, in arrival order
  for (genvar k = 1; k < SLOTS; k++) begin : g_slot_order
    `MO_ASSERT(slots_packed_a, slot_q[k].valid |-> slot_q[k-1].valid)
    `MO_ASSERT(slots_in_order_a,
               slot_q[k].valid |-> !cycle_before(slot_q[k].strobe, slot_q[k-1].strobe))
  end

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
  logic                   completion_push;
  logic                   grant_completion;
  logic                   repeated_tag;

  assign completion_push = slot_retire && needs_completion;
  assign grant_completion = completion_push && front.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
                            32'(front.llid) < NUM_LLIDS;
  assign repeated_tag = completed_q[front_llid_index] &&
                        completed_epoch_q[front_llid_index] == front.epoch &&
                        completed_tag_q[front_llid_index] == front.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      discovery_q <= '0;
      completed_q <= '0;
    end else begin
      for (int k = 0; k < SLOTS; k++) begin
        if (slot_q[k].valid && !slot_q[k].resolved && slot_updated[k].resolved) begin
          open_q[slot_q[k].index] <= 1'b0;
        end
      end
      if (slot_retire) begin
        open_q[front.index] <= 1'b0;
      end
      if (expect_valid_i && expect_ready_o) begin
        open_q[expect_index_o] <= 1'b1;
        discovery_q[expect_index_o] <= expect_i.kind == GRANT_DISCOVERY;
      end
      if (grant_completion) begin
        completed_q[front_llid_index] <= 1'b1;
        completed_epoch_q[front_llid_index] <= front.epoch;
        completed_tag_q[front_llid_index] <= front.tag;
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
             cancel_valid_i && !cancel_taken && !discovery_q[cancel_i.index] |=> !open_q[$past
             (cancel_i.index)])
`endif

  `MO_COVER(cancel_refused_c, cancel_refused_o)
  `MO_COVER(cancel_meets_burst_c,
            cancel_valid_i && matched && slot_q[target].index == cancel_i.index)
  `MO_COVER(cancel_meets_expiry_c, cancel_valid_i && |(pending & expired) && !cancel_taken)

  `MO_COVER(early_before_strobe_c, front.resolved && !front.strobe_done)
  `MO_COVER(completion_blocked_c, front_done && needs_completion && !completion_push_ready)
  `MO_COVER(expire_and_match_c, matched && |(pending & expired))

endmodule
