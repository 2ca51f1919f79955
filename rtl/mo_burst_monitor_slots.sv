// The oldest entries of one expected-burst list, held in a few slots with
// their arrivals in port cycles. The monitor gives us the window edges of the
// current cycle as arrivals, so every check is one compare of a slot's
// arrival. Each cycle we offer the oldest entry that is still waiting as the
// candidate for a burst start, and the monitor tells us whether the start went
// to it. Entries are resolved in place, fire their receiver strobe, and leave
// from the front when the monitor retires them.
module mo_burst_monitor_slots
  import mo_pkg::*;
  import mo_burst_monitor_pkg::*;
#(
  parameter int unsigned SLOTS = 4,
  parameter logic        LIST  = LIST_MAIN
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  edges_t                 edges_i,
  // entries from the list
  input  logic                   land_i,
  input  landing_t               landing_i,
  // burst matching
  output logic                   candidate_o,
  output logic                   candidate_on_time_o,
  output cycle_t                 candidate_arrival_o,
  output llid_t                  candidate_llid_o,
  output epoch_t                 candidate_epoch_o,
  input  logic                   match_i,
  // cancels from GATE builder
  input  logic                   cancel_valid_i,
  input  cancel_t                cancel_i,
  output logic                   cancel_taken_o,
  // receiver strobe
  output logic                   strobe_o,
  // front entry
  output slot_t                  front_o,
  output logic                   front_done_o,
  input  logic                   retire_i,
  // entry bookkeeping for the monitor's checks
  output exp_index_t [SLOTS-1:0] slot_index_o,
  output logic       [SLOTS-1:0] resolving_o
);

  `include "mo_assert.svh"

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  // Slot state
  slot_t                    slot_q         [SLOTS];
  logic  [SLOT_COUNT_W-1:0] slot_count_q;
  logic  [       SLOTS-1:0] pending;
  logic  [       SLOTS-1:0] expired;
  logic  [       SLOTS-1:0] strobe_waiting;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      pending[k] = slot_q[k].valid && !slot_q[k].resolved && !slot_q[k].cancelled;
      expired[k] = cycle_before(slot_q[k].arrival, edges_i.late_close);
      strobe_waiting[k] = slot_q[k].valid && !slot_q[k].strobe_done && !slot_q[k].cancelled;
    end
  end

  // Candidate for a burst start
  // The oldest entry that is neither resolved nor past its late window, which
  // skips heads that expire in this same cycle. It is offered once its early
  // window has opened. Only the candidate and the oldest entry waiting for its
  // strobe are compared with the other edges.
  logic                             target_found;
  logic          [SLOT_INDEX_W-1:0] target;
  logic                             strobe_found;
  logic          [SLOT_INDEX_W-1:0] strobe_slot;
  cycle_t                           target_arrival;
  cycle_t                           strobe_arrival;
  logic                             too_early;
  logic                             early;
  logic                             late;
  logic                             matched;
  burst_result_e                    target_result;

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

  assign target_arrival = slot_q[target].arrival;
  assign strobe_arrival = slot_q[strobe_slot].arrival;
  assign too_early = cycle_before(edges_i.early_open, target_arrival);
  assign early = cycle_before(edges_i.on_time_open, target_arrival);
  assign late = cycle_before(target_arrival, edges_i.on_time_close);

  always_comb begin
    if (early) begin
      target_result = BURST_EARLY;
    end else if (late) begin
      target_result = BURST_LATE;
    end else begin
      target_result = BURST_ON_TIME;
    end
  end

  assign candidate_o = target_found && !too_early;
  assign candidate_on_time_o = !early && !late;
  assign candidate_arrival_o = target_arrival;
  assign candidate_llid_o = slot_q[target].llid;
  assign candidate_epoch_o = slot_q[target].epoch;
  assign matched = match_i && candidate_o;
  assign strobe_o = strobe_found && !cycle_before(edges_i.strobe, strobe_arrival);

  // Cancels
  // A slot takes a cancel only while it has no result and none arrives in this
  // cycle. Otherwise the burst or the expiry has decided the entry first.
  logic [SLOTS-1:0] slot_cancel;
  logic [SLOTS-1:0] slot_decided;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_decided[k] = slot_q[k].resolved || (pending[k] && expired[k]) ||
                        (matched && target == SLOT_INDEX_W'(k));
      slot_cancel[k] = cancel_valid_i && slot_q[k].valid &&
                       cancel_i.index == {LIST, slot_q[k].entry} && !slot_decided[k];
    end
  end

  assign cancel_taken_o = |slot_cancel;

  // Slot updates
  slot_t                    slot_updated  [SLOTS];
  slot_t                    slot_d        [SLOTS];
  slot_t                    landed;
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
      if (strobe_o && strobe_slot == SLOT_INDEX_W'(k)) begin
        slot_updated[k].strobe_done = 1'b1;
      end
    end
  end

  always_comb begin
    landed.valid = 1'b1;
    landed.kind = landing_i.kind;
    landed.llid = landing_i.llid;
    landed.epoch = landing_i.epoch;
    landed.tag = landing_i.tag;
    landed.entry = landing_i.index[LIST_INDEX_W-1:0];
    landed.arrival = landing_i.arrival;
    landed.strobe_done = 1'b0;
    landed.resolved = 1'b0;
    landed.result = BURST_ON_TIME;
    landed.cancelled = landing_i.cancelled;
    landed.drop = landing_i.drop;
  end

  assign land_position = slot_count_q - SLOT_COUNT_W'(retire_i);

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      if (!retire_i) begin
        slot_d[k] = slot_updated[k];
      end else if (k < SLOTS - 1) begin
        slot_d[k] = slot_updated[k+1];
      end else begin
        slot_d[k] = '0;
      end
      if (land_i && land_position == SLOT_COUNT_W'(k)) begin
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
      slot_count_q <= land_position + SLOT_COUNT_W'(land_i);
    end
  end

  // Front entry
  // An entry resolved by a burst that came before its strobe time stays until
  // the strobe has gone out.
  assign front_o = slot_q[0];
  assign front_done_o = slot_q[0].valid &&
                        (slot_q[0].cancelled || (slot_q[0].resolved && slot_q[0].strobe_done));

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_index_o[k] = {LIST, slot_q[k].entry};
      resolving_o[k]  = slot_q[k].valid && !slot_q[k].resolved && slot_updated[k].resolved;
    end
  end

  // Fields kept for the discovery window only
  logic unused_landing;
  assign unused_landing = ^{landing_i.index[LIST_INDEX_W], landing_i.window_close,
                            landing_i.strobe};

  // Only member cancels of the OFDMA allocator carry a generation
  logic unused_generation;
  assign unused_generation = ^cancel_i.generation;

  // Assertions
  `MO_ASSERT(strobe_exact_a, strobe_o |-> edges_i.strobe == strobe_arrival)
  `MO_ASSERT(landing_list_a, land_i |-> landing_i.index[LIST_INDEX_W] == LIST)
  `MO_ASSERT(slot_room_a, land_i |-> land_position < SLOT_COUNT_W'(SLOTS))
  `MO_ASSERT(slot_count_a, slot_count_q <= SLOT_COUNT_W'(SLOTS))
  `MO_ASSERT(retire_front_done_a, retire_i |-> front_done_o)
  `MO_ASSERT(match_candidate_a, match_i |-> candidate_o)

  // Valid slots stay packed at the front, in arrival order
  for (genvar k = 1; k < SLOTS; k++) begin : g_slot_order
    `MO_ASSERT(slots_packed_a, slot_q[k].valid |-> slot_q[k-1].valid)
    `MO_ASSERT(slots_in_order_a,
               slot_q[k].valid |-> !cycle_before(slot_q[k].arrival, slot_q[k-1].arrival))
  end

  `MO_COVER(cancel_meets_burst_c,
            cancel_valid_i && matched && {LIST, slot_q[target].entry} == cancel_i.index)
  `MO_COVER(cancel_meets_expiry_c, cancel_valid_i && |(pending & expired) && !cancel_taken_o)
  `MO_COVER(early_before_strobe_c, slot_q[0].resolved && !slot_q[0].strobe_done)
  `MO_COVER(expire_and_match_c, matched && |(pending & expired))

endmodule
