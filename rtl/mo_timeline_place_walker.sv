// Placement walker of the fixed-grant calendar. It steps through the
// reservations in time order, one a cycle, from the period it was started at,
// and merges reservations closer than a minimum grant into blocks. The next
// block that the tail has not passed is presented to the placement stage, and
// when no block is ready the walker presents how far it has looked (the
// frontier). A period behind the tail is skipped in one cycle, and the walker
// stays within one period of the later of the tail and now + release_lead_tq.
// It takes the active bank whenever it starts a period, and records the number
// of the period at which the bank changed for the release walker. In the
// OFDMA build every reservation is a frame.
module mo_timeline_place_walker
  import mo_pkg::*;
  import mo_reg_pkg::*;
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
  input  logic                                 cal_active_bank_i,
  // timeline state
  input  time_t                                tail_i,
  input  logic                                 tail_valid_i,
  input  time_t                                horizon_i,
  input  logic                                 frontier_wait_i,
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
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  typedef logic [EXACT_W-1:0] exact_t;

  typedef struct packed {
    logic  marker;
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
  time_t                                 period_cycle_q;
  time_t                                 next_cycle_q;
  logic            [    CAL_INDEX_W-1:0] index_q;
  cal_count_t                            count;
  calendar_entry_t                       entry;
  calendar_entry_t                       first;
  time_t                                 arrival;
  time_t                                 next_first;
  logic                                  credit;
  logic                                  reached_next;
  logic                                  reached_current;
  logic                                  step_empty;
  logic                                  step_skip;
  logic                                  emit_entry;
  logic                                  last_entry;
  logic                                  step;
  logic                                  emit;
  logic            [    IN_FLIGHT_W-1:0] in_flight_q;
  logic            [  BLOCK_COUNT_W-1:0] block_count_q;
  logic                                  former_busy;

  assign count = cal_counts_i[bank_q];
  assign entry = cal_banks_i[bank_q][index_q];
  assign first = cal_banks_i[bank_q][0];
  assign arrival = plus_tq(period_cycle_q, TQ_W'(entry.phase_tq));
  assign next_first = plus_tq(next_cycle_q, TQ_W'(first.phase_tq));
  // Every item on its way can close one block, so the queue keeps room for
  // all of them
  assign credit = 32'(block_count_q) < BLOCK_TARGET &&
                  32'(block_count_q) + 32'(in_flight_q) + 32'(former_busy) < BLOCK_DEPTH - 1;
  assign reached_next = !time_before(
    horizon_i, next_cycle_q
  ) || (tail_valid_i && !time_before(
    tail_i, next_cycle_q
  ));
  assign reached_current = !time_before(
    horizon_i, period_cycle_q
  ) || (tail_valid_i && !time_before(
    tail_i, period_cycle_q
  ));
  assign last_entry = 32'(index_q) + 1 >= 32'(count);

  assign step_empty   = run_i && started_q && count == '0 && credit &&
                        (reached_next || frontier_wait_i);
  assign step_skip = run_i && started_q && count != '0 && credit && behind(
    next_first, tail_i, tail_valid_i, now_i
  );
  // The last entry of a period, which starts the next one, waits until the
  // tail or now + release_lead_tq has reached the period. Credit alone lets up
  // to six items fly, which is six periods ahead on a one-entry calendar, and
  // a swap would reach the release walker that many periods late.
  assign emit_entry = run_i && started_q && count != '0 && credit && !step_skip &&
                      (!last_entry || reached_current || frontier_wait_i);
  assign step = step_empty || step_skip || (emit_entry && last_entry);
  assign emit = step_empty || step_skip || emit_entry;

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
      period_cycle_q  <= '0;
      next_cycle_q    <= '0;
      index_q         <= '0;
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
      period_cycle_q <= exact_to_time(start_period_i);
      next_cycle_q   <= exact_to_time(start_period_i + EXACT_W'(cfg_i.cycle_period));
      index_q        <= '0;
      switch_valid_q <= 1'b0;
    end else begin
      if (switch_taken_i) begin
        switch_valid_q <= 1'b0;
      end
      if (step) begin
        number_q       <= number_q + 1'b1;
        next_q         <= next_q + EXACT_W'(cfg_i.cycle_period);
        period_cycle_q <= next_cycle_q;
        next_cycle_q   <= exact_to_time(next_q + EXACT_W'(cfg_i.cycle_period));
        index_q        <= '0;
        bank_q         <= cal_active_bank_i;
        if (bank_changes) begin
          switch_valid_q  <= 1'b1;
          switch_period_q <= number_q + 1'b1;
          switch_bank_q   <= cal_active_bank_i;
        end
      end else if (emit_entry) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  assign period_o        = number_q;
  assign switch_valid_o  = switch_valid_q;
  assign switch_period_o = switch_period_q;
  assign switch_bank_o   = switch_bank_q;

  // Reservation lengths
  // A step sends a marker instead, which carries the start of the period it
  // enters. The new period may be on another bank, so nothing later is known.
  item_tag_t                emit_tag;
  logic                     length_valid;
  logic      [DUR_TQ_W-1:0] length_tq;
  item_tag_t                length_tag;

  always_comb begin
    emit_tag.marker = !emit_entry;
    if (step_empty) begin
      emit_tag.arrival = next_cycle_q;
    end else if (step_skip) begin
      emit_tag.arrival = next_cycle_q;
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
  // joins its block when it starts before the end plus a minimum grant, two
  // guard times and 2 TQ. An OFDMA reservation is a whole frame, whose members
  // arrive within two cycles of A* like a TDMA fixed burst.
  tq_t   guard_q;
  tq_t   merge_span_q;
  tq_t   frame_span_q;
  tq_t   item_length;
  logic  item_valid_q;
  logic  item_marker_q;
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
      merge_span_q <= TQ_W'(min_length_tq_i) + (guard_q << 1) + 2;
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
    if (length_tag.marker) begin
      item_start_q <= length_tag.arrival;
    end else begin
      item_start_q <= time_sub(length_tag.arrival, TWO_CYCLES);
    end
    item_finish_q <= time_add(length_tag.arrival, '{tq: item_length + guard_q, phase: 3'd2});
    item_limit_q  <= time_add(length_tag.arrival, '{tq: item_length + merge_span_q, phase: 3'd2});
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

  assign joins = item_valid_q && !item_marker_q && open_valid_q && time_before(
    item_start_q, open_limit_q
  );
  assign closes = item_valid_q && open_valid_q && !joins && (!item_marker_q || !time_before(
    item_start_q, open_limit_q
  ));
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

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      frontier_q <= exact_to_time(start_period_i);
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

  `MO_ASSERT_KNOWN(run_known_a, {run_i, start_i})
  `MO_ASSERT(block_room_a, push |-> block_count_q < BLOCK_COUNT_W'(BLOCK_DEPTH) || pop)
  `MO_ASSERT(one_switch_a, bank_changes |-> !switch_valid_q || switch_taken_i)
  `MO_ASSERT(blocks_in_order_a, push && block_count_q != '0 |-> !time_before(open_q.start,
                                                                             head.start))
  `MO_ASSERT(count_range_a, run_i && started_q |-> count <= cal_count_t'(CAL_ENTRIES))
  `MO_COVER(skip_c, step_skip)
  `MO_COVER(empty_step_c, step_empty)
  `MO_COVER(merge_c, joins)
  `MO_COVER(bank_switch_c, bank_changes)

endmodule
