// Placement walker of the fixed-grant calendar. It steps through the
// reservations in time order, one a cycle, and merges reservations whose gap
// cannot hold a minimum grant into blocks. The next block the tail has not
// passed goes to the placement stage, or else the frontier, how far the
// walker has looked. Periods behind the tail are skipped one or four a cycle,
// entries behind it are passed over in one jump, and a block is read from its
// first entry straight to its last with the block ends the calendar check
// found. The next period, which takes the active bank, is started once the
// later of the tail and now + release_lead_tq has reached the current one,
// or earlier while a request waits for the frontier to reach its end. In
// the OFDMA build every reservation is a frame.
module mo_timeline_place_walker
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_timeline_pkg::*;
#(
  parameter int unsigned PERIOD_NUMBER_W = 16,
  parameter int unsigned EXACT_W         = TQ_W + BOUNDARY_FRACTION_W,
  parameter variant_e    VARIANT         = VARIANT_TDMA
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  cfg_t                                 cfg_i,
  input  time_t                                now_i,
  // start and stop
  input  logic                                 run_i,
  input  logic                                 start_i,
  input  logic           [        EXACT_W-1:0] start_period_i,
  // calendar
  input  calendar_bank_t [                1:0] cal_banks_i,
  input  cal_count_t     [                1:0] cal_counts_i,
  input  cal_starts_t    [                1:0] cal_block_starts_i,
  input  logic                                 cal_active_bank_i,
  // timeline state
  input  time_t                                tail_i,
  input  logic                                 tail_valid_i,
  input  time_t                                horizon_i,
  input  logic                                 frontier_wait_i,
  input  time_t                                frontier_need_i,
  input  logic           [       DUR_TQ_W-1:0] min_length_tq_i,
  input  logic           [       DUR_TQ_W-1:0] frame_length_tq_i,
  // next block
  output logic                                 head_valid_o,
  output logic                                 head_frontier_o,
  output time_t                                head_start_o,
  output time_t                                head_end_o,
  // bank hand-over
  output logic           [PERIOD_NUMBER_W-1:0] period_o,
  output logic                                 switch_valid_o,
  output logic           [PERIOD_NUMBER_W-1:0] switch_period_o,
  output logic                                 switch_bank_o,
  input  logic                                 switch_taken_i
);

  `include "mo_assert.svh"

  `MO_STATIC_ASSERT(EXACT_W == TQ_W + BOUNDARY_FRACTION_W,
                    "mo_timeline_place_walker: exact times carry the boundary fraction bits")

  localparam int unsigned BLOCK_DEPTH = 8;
  localparam int unsigned BLOCK_INDEX_W = $clog2(BLOCK_DEPTH);
  localparam int unsigned BLOCK_COUNT_W = BLOCK_INDEX_W + 1;
  localparam int unsigned BLOCK_TARGET = 2;
  localparam int unsigned IN_FLIGHT_W = 3;
  localparam int unsigned FAR_PERIODS = 4;
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  typedef logic [EXACT_W-1:0] exact_t;

  // A forced item joins the open block whatever its start
  typedef struct packed {
    logic  marker;
    logic  forced;
    time_t arrival;
  } item_tag_t;

  typedef struct packed {
    time_t start;
    time_t finish;
  } block_t;


  function automatic time_t plus_tq(time_t base, tq_t offset);
    time_t result;
    result.tq = base.tq + offset;
    result.phase = base.phase;
    return result;
  endfunction

  // A time the timeline has already covered cannot hold a block
  function automatic logic behind(time_t value, time_t tail, logic tail_valid, time_t now);
    if (tail_valid) begin
      return !time_before(tail, value);
    end
    return time_before(value, now);
  endfunction

  // Cursor
  logic                                  started_q;
  logic                                  bank_q;
  logic            [PERIOD_NUMBER_W-1:0] number_q;
  exact_t                                next_q;
  exact_t                                far_q;
  time_t                                 period_cycle_q;
  time_t                                 next_cycle_q;
  time_t                                 far_cycle_q;
  cal_count_t                            index_q;
  tq_t                                   first_phase;
  time_t                                 far_first;
  logic                                  skip_far;
  exact_t                                far_span;
  logic                                  force_q;
  logic                                  learned_skip;
  logic            [    CAL_INDEX_W-1:0] learned_last;
  cal_count_t                            count;
  calendar_entry_t                       entry;
  calendar_entry_t                       first;
  time_t                                 arrival;
  time_t                                 next_first;
  logic                                  credit;
  logic                                  reached_current;
  logic                                  period_done;
  logic                                  ended_q;
  logic                                  jump;
  logic                                  step_skip;
  logic                                  step_next;
  logic                                  emit_entry;
  logic                                  emit_end;
  logic                                  step;
  logic                                  emit;
  logic            [    IN_FLIGHT_W-1:0] in_flight_q;
  logic            [  BLOCK_COUNT_W-1:0] block_count_q;
  logic                                  former_busy;

  assign count = cal_counts_i[bank_q];
  assign entry = cal_banks_i[bank_q][index_q[CAL_INDEX_W-1:0]];
  assign first = cal_banks_i[bank_q][0];
  assign arrival = plus_tq(period_cycle_q, TQ_W'(entry.phase_tq));
  // An empty bank is skipped like a period whose reservations are all behind
  assign first_phase = count != '0 ? TQ_W'(first.phase_tq) : '0;
  assign next_first = plus_tq(next_cycle_q, first_phase);
  assign far_first = plus_tq(far_cycle_q, first_phase);
  assign far_span = EXACT_W'(cfg_i.cycle_period) << $clog2(FAR_PERIODS);
  // Every item on its way can close one block, so the queue keeps room for
  // all of them
  assign credit = 32'(block_count_q) < BLOCK_TARGET &&
                  32'(block_count_q) + 32'(in_flight_q) + 32'(former_busy) < BLOCK_DEPTH - 1;
  assign reached_current = !time_before(
    horizon_i, period_cycle_q
  ) || (tail_valid_i && !time_before(
    tail_i, period_cycle_q
  ));
  assign period_done = 32'(index_q) >= 32'(count);

  // Run ahead for a waiting request
  // A request placed from now + RTT + lead moves on with now, and so does
  // the reach, so a request whose burst and guard are longer than the
  // distance between them would never fit before the frontier. While such
  // a request waits, the next period is started early, as long as the
  // frontier after it, 2 cycles before its end, lies before the request's
  // end. The flag is registered. It is read only with ended_q set, which a
  // step clears and only a later cycle sets again, so it is never older than
  // the period it was computed for. The request's end only grows while it
  // waits, so a stale end starts no period it does not need.
  logic  ahead_q;
  time_t next_frontier;
  logic  ahead_room;

  assign next_frontier = time_sub(next_cycle_q, TWO_CYCLES);
  assign ahead_room = time_before(
    next_cycle_q, plus_tq(horizon_i, AHEAD_LIMIT_TQ)
  ) || (tail_valid_i && time_before(
    next_cycle_q, plus_tq(tail_i, AHEAD_LIMIT_TQ)
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= 1'b0;
    end else begin
      ahead_q <= run_i && frontier_wait_i && ahead_room &&
        time_before(next_frontier, frontier_need_i);
    end
  end

  // Reading a period and starting the next are separate steps. The entries
  // and the end marker go out as credit allows, but the next period, whose
  // bank a swap may still change, is started only once the tail or
  // now + release_lead_tq has reached the current one, or a request waiting
  // on the frontier needs it.
  assign step_skip = run_i && started_q && credit && behind(
    next_first, tail_i, tail_valid_i, now_i
  );
  assign skip_far = step_skip && behind(far_first, tail_i, tail_valid_i, now_i);
  assign emit_entry = run_i && started_q && !period_done && credit && !step_skip && !jump;
  assign emit_end = run_i && started_q && period_done && !ended_q && credit && !step_skip;
  assign step_next = run_i && started_q && period_done && ended_q &&
                     (reached_current || ahead_q) && !step_skip;
  assign step = step_skip || step_next;
  assign emit = step_skip || emit_entry || emit_end;

  // Entries behind the tail
  // Every entry before the first one whose successor starts after the tail
  // is passed over in one jump. The offset of the tail in the period is
  // compared with every phase at once, and the result is used only in the
  // period it was computed for. The tail never moves back, so a result from
  // an older tail skips too little rather than too much. The blocks ahead of
  // the tail are the same as if every entry had been read.
  logic                       offset_valid_q;
  logic [PERIOD_NUMBER_W-1:0] offset_number_q;
  tq_t                        offset_q;
  logic                       behind_valid_q;
  logic [PERIOD_NUMBER_W-1:0] behind_number_q;
  logic [    CAL_ENTRIES-2:0] behind_q;
  logic                       jump_valid_q;
  logic [PERIOD_NUMBER_W-1:0] jump_number_q;
  logic [    CAL_INDEX_W-1:0] jump_index_q;
  tq_t                        tail_offset;
  logic [    CAL_INDEX_W-1:0] behind_count;

  assign tail_offset = time_sub(time_add(tail_i, TWO_CYCLES), period_cycle_q).tq;

  always_comb begin
    behind_count = '0;
    for (int index = 0; index < CAL_ENTRIES - 1; index++) begin
      behind_count = behind_count + CAL_INDEX_W'(behind_q[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
      behind_valid_q <= 1'b0;
      jump_valid_q   <= 1'b0;
    end else begin
      offset_valid_q <= run_i && started_q && tail_valid_i && !time_before(
        time_add(tail_i, TWO_CYCLES), period_cycle_q
      );
      behind_valid_q <= offset_valid_q;
      jump_valid_q <= behind_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    offset_number_q <= number_q;
    offset_q        <= tail_offset;
    behind_number_q <= offset_number_q;
    for (int index = 0; index < CAL_ENTRIES - 1; index++) begin
      behind_q[index] <= index + 1 < int'(count) &&
                         TQ_W'(cal_banks_i[bank_q][index+1].phase_tq) <= offset_q;
    end
    jump_number_q <= behind_number_q;
    jump_index_q  <= behind_count;
  end

  assign jump = run_i && started_q && !period_done && !step_skip && jump_valid_q &&
                jump_number_q == number_q && cal_count_t'(jump_index_q) > index_q;

  // Bank hand-over record, kept until the release walker takes it
  logic                       switch_valid_q;
  logic [PERIOD_NUMBER_W-1:0] switch_period_q;
  logic                       switch_bank_q;
  logic                       bank_changes;

  assign bank_changes = step && cal_active_bank_i != bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      bank_q          <= 1'b0;
      number_q        <= '0;
      next_q          <= '0;
      far_q           <= '0;
      period_cycle_q  <= '0;
      next_cycle_q    <= '0;
      far_cycle_q     <= '0;
      index_q         <= '0;
      ended_q         <= 1'b0;
      force_q         <= 1'b0;
      switch_valid_q  <= 1'b0;
      switch_period_q <= '0;
      switch_bank_q   <= 1'b0;
    end else if (!run_i) begin
      started_q      <= 1'b0;
      switch_valid_q <= 1'b0;
      bank_q         <= cal_active_bank_i;
    end else if (start_i) begin
      started_q      <= 1'b1;
      bank_q         <= cal_active_bank_i;
      number_q       <= '0;
      next_q         <= start_period_i + EXACT_W'(cfg_i.cycle_period);
      far_q          <= start_period_i + far_span;
      period_cycle_q <= exact_to_time(start_period_i);
      next_cycle_q   <= exact_to_time(start_period_i + EXACT_W'(cfg_i.cycle_period));
      far_cycle_q    <= exact_to_time(start_period_i + far_span);
      index_q        <= '0;
      ended_q        <= 1'b0;
      force_q        <= 1'b0;
      switch_valid_q <= 1'b0;
    end else begin
      if (switch_taken_i) begin
        switch_valid_q <= 1'b0;
      end
      if (skip_far) begin
        number_q       <= number_q + PERIOD_NUMBER_W'(FAR_PERIODS);
        next_q         <= far_q + EXACT_W'(cfg_i.cycle_period);
        far_q          <= far_q + far_span;
        period_cycle_q <= far_cycle_q;
        next_cycle_q   <= exact_to_time(far_q + EXACT_W'(cfg_i.cycle_period));
        far_cycle_q    <= exact_to_time(far_q + far_span);
      end else if (step) begin
        number_q       <= number_q + 1'b1;
        next_q         <= next_q + EXACT_W'(cfg_i.cycle_period);
        far_q          <= far_q + EXACT_W'(cfg_i.cycle_period);
        period_cycle_q <= next_cycle_q;
        next_cycle_q   <= exact_to_time(next_q + EXACT_W'(cfg_i.cycle_period));
        far_cycle_q    <= exact_to_time(far_q + EXACT_W'(cfg_i.cycle_period));
      end
      if (step) begin
        index_q <= '0;
        ended_q <= 1'b0;
        force_q <= 1'b0;
        bank_q  <= cal_active_bank_i;
        if (bank_changes) begin
          switch_valid_q <= 1'b1;
          switch_period_q <= number_q + (skip_far ? PERIOD_NUMBER_W'(FAR_PERIODS) : PERIOD_NUMBER_W'(1));
          switch_bank_q <= cal_active_bank_i;
        end
      end else if (jump) begin
        index_q <= cal_count_t'(jump_index_q);
        force_q <= 1'b0;
      end else if (emit_entry) begin
        index_q <= learned_skip ? cal_count_t'(learned_last) : index_q + 1'b1;
        force_q <= learned_skip;
      end else if (emit_end) begin
        ended_q <= 1'b1;
      end
    end
  end

  assign period_o        = number_q;
  assign switch_valid_o  = switch_valid_q;
  assign switch_period_o = switch_period_q;
  assign switch_bank_o   = switch_bank_q;

  // Reservation lengths
  // A skip sends a marker instead, which carries the start of the period it
  // enters, and the end of a period sends one that carries the earliest start
  // a reservation of the next period can have. The next period may be on
  // another bank, so nothing later is known.
  item_tag_t                emit_tag;
  logic                     length_valid;
  logic      [DUR_TQ_W-1:0] length_tq;
  item_tag_t                length_tag;

  always_comb begin
    emit_tag.marker = !emit_entry;
    emit_tag.forced = force_q && emit_entry;
    if (skip_far) begin
      emit_tag.arrival = far_cycle_q;
    end else if (step_skip) begin
      emit_tag.arrival = next_cycle_q;
    end else if (emit_end) begin
      emit_tag.arrival = time_sub(next_cycle_q, TWO_CYCLES);
    end else begin
      emit_tag.arrival = arrival;
    end
  end

  mo_timeline_length #(
    .TAG_WIDTH($bits(item_tag_t))
  ) u_length (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (cfg_i),
    .valid_i    (emit),
    .bytes_i    (bytes_t'(entry.length_bytes)),
    .tag_i      (emit_tag),
    .valid_o    (length_valid),
    .length_tq_o(length_tq),
    .tag_o      (length_tag)
  );

  // Reservation extent
  // A reservation occupies A* - 2 to A* + L + 2 cycles. The next reservation
  // joins its block unless its A* leaves a gap that holds a minimum grant
  // (min_grant_gap_tq), the rule the swap check counts gaps by. The limit is
  // compared with the next start, 2 cycles ahead of its A*, so it is 2 cycles
  // short of A* + L + gap. An OFDMA reservation is a whole frame, whose
  // members arrive within two cycles of A* like a TDMA fixed burst, and its
  // minimum grant is a dynamic frame of one frame plus 1 TQ.
  tq_t   guard_q;
  tq_t   merge_span_q;
  tq_t   frame_span_q;
  tq_t   item_length;
  logic  item_valid_q;
  logic  item_marker_q;
  logic  item_forced_q;
  time_t item_start_q;
  time_t item_finish_q;
  time_t item_limit_q;

  assign former_busy = item_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q      <= '0;
      merge_span_q <= '0;
      frame_span_q <= '0;
      item_valid_q <= 1'b0;
      in_flight_q  <= '0;
    end else begin
      guard_q      <= TQ_W'(cfg_i.guard_tq);
      merge_span_q <= min_grant_gap_tq(TQ_W'(min_length_tq_i) + TQ_W'(OFDMA), cfg_i.guard_tq);
      frame_span_q <= TQ_W'(frame_length_tq_i);
      item_valid_q <= length_valid && run_i && !start_i;
      if (!run_i || start_i) begin
        in_flight_q <= '0;
      end else begin
        in_flight_q <= in_flight_q + IN_FLIGHT_W'(emit) - IN_FLIGHT_W'(length_valid);
      end
    end
  end

  assign item_length = OFDMA ? frame_span_q : TQ_W'(length_tq);

  always_ff @(posedge clk_i) begin
    item_marker_q <= length_tag.marker;
    item_forced_q <= length_tag.forced;
    if (length_tag.marker) begin
      item_start_q <= length_tag.arrival;
    end else begin
      item_start_q <= time_sub(length_tag.arrival, TWO_CYCLES);
    end
    item_finish_q <= time_add(length_tag.arrival, '{tq: item_length + guard_q, phase: 3'd2});
    item_limit_q <= time_add(
      length_tag.arrival, '{tq: item_length + merge_span_q - 1, phase: 3'd3}
    );
  end

  // Block former and the queue of closed blocks
  logic                       open_valid_q;
  block_t                     open_q;
  time_t                      open_limit_q;
  time_t                      frontier_q;
  block_t [  BLOCK_DEPTH-1:0] blocks_q;
  logic   [BLOCK_INDEX_W-1:0] read_q;
  logic   [BLOCK_INDEX_W-1:0] write_q;
  logic                       joins;
  logic                       closes;
  logic                       open_behind;
  logic                       push;
  logic                       pop;
  block_t                     head;
  logic                       head_behind;

  // Every marker closes the open block, so a block never reaches into a
  // period the walker has not started
  assign joins = item_valid_q && !item_marker_q && open_valid_q && (item_forced_q || time_before(
    item_start_q, open_limit_q
  ));
  assign closes = item_valid_q && open_valid_q && !joins;
  assign open_behind = behind(open_q.finish, tail_i, tail_valid_i, now_i);
  assign push = closes && !open_behind;
  assign head = blocks_q[read_q];
  assign head_behind = behind(head.finish, tail_i, tail_valid_i, now_i);
  assign pop = block_count_q != '0 && head_behind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q  <= 1'b0;
      read_q        <= '0;
      write_q       <= '0;
      block_count_q <= '0;
    end else if (!run_i || start_i) begin
      open_valid_q  <= 1'b0;
      read_q        <= '0;
      write_q       <= '0;
      block_count_q <= '0;
    end else begin
      if (item_valid_q && !item_marker_q && !joins) begin
        open_valid_q <= 1'b1;
      end else if (closes) begin
        open_valid_q <= 1'b0;
      end
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      block_count_q <= block_count_q + BLOCK_COUNT_W'(push) - BLOCK_COUNT_W'(pop);
    end
  end

  // Block ends
  // Whenever the walker takes a bank, at the start and at a bank change, it
  // loads the bank's block ends from the block starts that the bank's last
  // check found. A block under the tail is therefore read from its first
  // entry straight to its last from the first period of a bank on. The check
  // splits blocks by the walker's gap rule within one period, so for every
  // calendar it accepts its blocks are the walker's. A wrong end only costs
  // time: the forced last entry covers the ones skipped, a read goes on past
  // an end too early, and an end past the last valid entry is not used.
  logic [CAL_ENTRIES-1:0][CAL_INDEX_W-1:0] last_of_q;
  logic [CAL_ENTRIES-1:0][CAL_INDEX_W-1:0] taken_last_of;

  always_comb begin
    taken_last_of[CAL_ENTRIES-1] = CAL_INDEX_W'(CAL_ENTRIES - 1);
    for (int index = CAL_ENTRIES - 2; index >= 0; index--) begin
      taken_last_of[index] = cal_block_starts_i[cal_active_bank_i][index+1] ?
          CAL_INDEX_W'(index) : taken_last_of[index+1];
    end
  end

  assign learned_last = last_of_q[index_q[CAL_INDEX_W-1:0]];
  assign learned_skip = 32'(learned_last) > 32'(index_q) + 1 && 32'(learned_last) < 32'(count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_of_q <= '0;
    end else if (run_i && (start_i || bank_changes)) begin
      last_of_q <= taken_last_of;
    end
  end

  always_ff @(posedge clk_i) begin
    // A reservation at phase 0 of the first period can start 2 cycles ahead
    // of its boundary, so the first frontier lies there
    if (start_i) begin
      frontier_q <= time_sub(exact_to_time(start_period_i), TWO_CYCLES);
    end else if (item_valid_q) begin
      frontier_q <= item_start_q;
    end
    if (joins) begin
      open_q.finish <= item_finish_q;
      open_limit_q  <= item_limit_q;
    end else if (item_valid_q && !item_marker_q) begin
      open_q.start  <= item_start_q;
      open_q.finish <= item_finish_q;
      open_limit_q  <= item_limit_q;
    end
    if (push) begin
      blocks_q[write_q] <= open_q;
    end
  end

  // Head: the oldest block still ahead of the tail, or else the frontier once
  // nothing is on its way to the former
  logic frontier_ready;

  assign frontier_ready = block_count_q == '0 && in_flight_q == '0 && !item_valid_q;
  assign head_valid_o    = run_i && started_q && !start_i &&
                           ((block_count_q != '0 && !head_behind) || frontier_ready);
  assign head_frontier_o = block_count_q == '0;
  assign head_start_o = block_count_q != '0 ? head.start : open_valid_q ? open_q.start : frontier_q;
  assign head_end_o = head.finish;

  logic unused_entries;

  assign unused_entries = ^{entry.valid, entry.llid, first.valid, first.llid, first.length_bytes};

  // Period bound
  // Every period is started less than AHEAD_LIMIT_TQ beyond the later of the
  // tail and now + release_lead_tq, and only once that has reached the one
  // before it unless a waiting request runs the walker ahead.
  time_t reach;
  time_t entered;

  assign reach   = tail_valid_i && time_before(horizon_i, tail_i) ? tail_i : horizon_i;
  assign entered = skip_far ? far_cycle_q : next_cycle_q;

  `MO_ASSERT_KNOWN(run_known_a, {run_i, start_i})
  `MO_ASSERT(period_bound_a, step |-> time_before(entered, plus_tq(reach, AHEAD_LIMIT_TQ)))
  `MO_ASSERT(period_reached_a, step && !ahead_q |-> !time_before(reach, period_cycle_q))
  `MO_ASSERT(jump_forward_a, jump |-> 32'(jump_index_q) < 32'(count))
  `MO_ASSERT(learned_range_a, emit_entry && learned_skip |-> 32'(learned_last) < 32'(count))
  `MO_ASSERT(forced_joins_a, item_valid_q && item_forced_q |-> joins)
  `MO_ASSERT(block_room_a, push |-> block_count_q < BLOCK_COUNT_W'(BLOCK_DEPTH) || pop)
  `MO_ASSERT(one_switch_a, bank_changes |-> !switch_valid_q || switch_taken_i)
  `MO_ASSERT(blocks_in_order_a, push && block_count_q != '0 |-> !time_before(open_q.start,
                                                                             head.start))
  `MO_ASSERT(count_range_a, run_i && started_q |-> count <= cal_count_t'(CAL_ENTRIES))
  `MO_COVER(skip_c, step_skip)
  `MO_COVER(empty_step_c, step_next && count == '0)
  `MO_COVER(jump_c, jump)
  `MO_COVER(far_skip_c, skip_far)
  `MO_COVER(learned_skip_c, emit_entry && learned_skip)
  `MO_COVER(frontier_wait_c, frontier_wait_i)
  `MO_COVER(run_ahead_c, step_next && !reached_current)
  `MO_COVER(merge_c, joins)
  `MO_COVER(bank_switch_c, bank_changes)

endmodule
