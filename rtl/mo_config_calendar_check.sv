// Swap checks over one calendar bank.
// While run_i is held we push a minimum-grant step, the active bank's last
// reservation, the 32 entries and an end marker through a pipeline that turns
// bytes into a burst length, and a step stage compares each valid entry with
// the one before it. The end marker then checks the spacing across the
// period's end, from the bank's own last reservation and from the active
// bank's, the gap across the end and the reservation count. Dropping
// run_i, a restart or a change of any limit sends the walk back to the start.
module mo_config_calendar_check
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_TDMA
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            run_i,
  input  logic            restart_i,
  input  cfg_t            cfg_i,
  // the reservation-count rule is only applied while the scheduler runs
  input  logic            count_rule_i,
  input  calendar_bank_t  bank_i,
  // last reservation of the active bank, invalid when it has none
  input  calendar_entry_t prior_i,
  // result, valid while done_o is set
  output logic            done_o,
  output logic            pass_o,
  // entries that begin a block of the placement walker, and every entry past
  // the last valid one
  output cal_starts_t     block_starts_o
);

  `include "mo_assert.svh"

  localparam int unsigned PERIOD_FRAC_W = 8;
  localparam int unsigned PERIOD_W = $bits(cfg_i.cycle_period);
  localparam int unsigned MULT_W = $bits(cfg_i.coding_mult);
  localparam int unsigned MULT_HALF_W = MULT_W / 2;
  localparam int unsigned RECIP_W = $bits(cfg_i.ofdma_block_recip);
  localparam int unsigned RECIP_HALF_W = RECIP_W / 2;
  localparam int unsigned WIRE_BYTES_W = QLEN_W + 1;
  localparam int unsigned AIR_PRODUCT_W = WIRE_BYTES_W + MULT_W;
  localparam int unsigned BLOCK_PRODUCT_W = WIRE_BYTES_W + RECIP_W;
  localparam int unsigned PRODUCT_FRAC_W = 16;
  localparam int unsigned AIR_TQ_W = AIR_PRODUCT_W - PRODUCT_FRAC_W + 1;
  localparam int unsigned BLOCKS_W = BLOCK_PRODUCT_W - PRODUCT_FRAC_W + 1;
  localparam int unsigned GROUP_BLOCKS_W = BLOCKS_W + CAL_INDEX_W;
  localparam int unsigned OVERHEAD_W = 10;
  localparam int unsigned FRAME_TQ_W = 24;
  localparam int unsigned LENGTH_W = 25;
  localparam int unsigned POINT_W = 27;
  localparam int unsigned WRAP_W = POINT_W + PERIOD_FRAC_W;
  localparam int unsigned RESERVATION_W = 16;
  localparam int unsigned STEP_W = CAL_INDEX_W + 2;
  localparam logic [STEP_W-1:0] PRIOR_STEP = STEP_W'(1);
  localparam logic [STEP_W-1:0] FIRST_ENTRY_STEP = STEP_W'(2);
  localparam logic [STEP_W-1:0] END_STEP = STEP_W'(CAL_ENTRIES + 2);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(CAL_ENTRIES + 3);
  localparam int unsigned MAX_RESERVATIONS = EXP_DEPTH / 2;
  localparam int unsigned MAX_GROUP_BLOCKS = NUM_BLOCKS;
  localparam int unsigned FRAME_ROUNDING_TQ = (VARIANT == VARIANT_OFDMA) ? 1 : 0;

  `MO_STATIC_ASSERT(
    AIR_TQ_W < LENGTH_W && OVERHEAD_W < LENGTH_W && FRAME_TQ_W < LENGTH_W && CAL_PHASE_W + PERIOD_FRAC_W < 32,
    "mo_config_calendar_check: length or phase widths changed")

  typedef enum logic [1:0] {
    KIND_MIN_GRANT,
    KIND_PRIOR,
    KIND_ENTRY,
    KIND_END
  } kind_e;

  // Pipeline state carried with each step
  typedef struct packed {
    logic                   active;
    kind_e                  kind;
    logic                   valid;
    logic [CAL_PHASE_W-1:0] phase;
    logic                   phase_over;
  } stage_t;

  // Limits, captured while the walk is idle
  logic            [       PERIOD_W-1:0] period_q;
  logic            [                7:0] laser_on_q;
  logic            [                7:0] laser_off_q;
  logic            [                7:0] sync_q;
  logic            [                7:0] guard_q;
  logic            [         MULT_W-1:0] coding_mult_q;
  logic            [         QLEN_W-1:0] min_grant_q;
  logic            [                8:0] release_periods_q;
  logic            [               15:0] symbol_q;
  logic            [                7:0] frame_symbols_q;
  logic            [        RECIP_W-1:0] recip_q;
  logic                                  count_rule_q;
  logic            [     OVERHEAD_W-1:0] overhead_q;
  logic            [     FRAME_TQ_W-1:0] frame_tq_q;
  logic                                  limits_changed;
  logic                                  start;

  // Walk
  logic            [         STEP_W-1:0] step_q;
  logic                                  issue;
  calendar_entry_t                       issue_entry;
  kind_e                                 issue_kind;

  // Pipeline
  stage_t                                a_q;
  logic            [         QLEN_W-1:0] a_bytes_q;
  stage_t                                b_q;
  logic            [   WIRE_BYTES_W-1:0] b_wire_bytes_q;
  stage_t                                c_q;
  logic            [  AIR_PRODUCT_W-1:0] c_air_low_q;
  logic            [  AIR_PRODUCT_W-1:0] c_air_high_q;
  logic            [BLOCK_PRODUCT_W-1:0] c_block_low_q;
  logic            [BLOCK_PRODUCT_W-1:0] c_block_high_q;
  stage_t                                d_q;
  logic            [  AIR_PRODUCT_W-1:0] d_air_q;
  logic            [BLOCK_PRODUCT_W-1:0] d_block_q;
  stage_t                                e_q;
  logic            [       AIR_TQ_W-1:0] e_air_tq_q;
  logic            [       BLOCKS_W-1:0] e_blocks_q;
  stage_t                                f_q;
  logic            [       LENGTH_W-1:0] f_length_q;
  logic            [       BLOCKS_W-1:0] f_blocks_q;
  stage_t                                g_q;
  logic            [       LENGTH_W-1:0] g_space_q;
  logic            [       LENGTH_W-1:0] g_gap_q;
  logic            [       BLOCKS_W-1:0] g_blocks_q;
  stage_t                                h_q;
  logic            [        POINT_W-1:0] h_space_point_q;
  logic            [        POINT_W-1:0] h_gap_point_q;
  logic            [       BLOCKS_W-1:0] h_blocks_q;
  logic            [       LENGTH_W-1:0] gap_need_q;

  // Step state
  logic                                  seen_invalid_q;
  logic                                  seen_valid_q;
  cal_count_t                            count_q;
  logic            [    CAL_PHASE_W-1:0] first_phase_q;
  logic            [    CAL_PHASE_W-1:0] last_phase_q;
  logic            [        POINT_W-1:0] last_space_point_q;
  logic            [        POINT_W-1:0] last_gap_point_q;
  logic                                  prior_valid_q;
  logic            [        POINT_W-1:0] prior_space_point_q;
  logic            [ GROUP_BLOCKS_W-1:0] group_blocks_q;
  logic            [ GROUP_BLOCKS_W-1:0] group_blocks;
  logic                                  gap_found_q;
  logic            [    CAL_ENTRIES-1:0] block_starts_q;
  logic                                  refused_q;
  logic                                  step_refuse;
  logic                                  step_gap;
  logic                                  same_group;

  // Wrap stages after the end marker
  logic                                  wrap_valid_q;
  logic            [         WRAP_W-1:0] wrap_point_q;
  logic            [  RESERVATION_W-1:0] reservations_q;
  logic                                  finished_q;

  assign limits_changed = cfg_i.cycle_period != period_q || cfg_i.laser_on_tq != laser_on_q ||
      cfg_i.laser_off_tq != laser_off_q || cfg_i.sync_tq != sync_q || cfg_i.guard_tq != guard_q ||
      cfg_i.coding_mult != coding_mult_q || cfg_i.min_grant_bytes != min_grant_q ||
      cfg_i.release_periods != release_periods_q || cfg_i.ofdma_symbol_tq != symbol_q ||
      cfg_i.ofdma_frame_symbols != frame_symbols_q || cfg_i.ofdma_block_recip != recip_q ||
      count_rule_i != count_rule_q;
  assign start = !run_i || restart_i || limits_changed;

  // Limit capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q          <= '0;
      laser_on_q        <= '0;
      laser_off_q       <= '0;
      sync_q            <= '0;
      guard_q           <= '0;
      coding_mult_q     <= '0;
      min_grant_q       <= '0;
      release_periods_q <= '0;
      symbol_q          <= '0;
      frame_symbols_q   <= '0;
      recip_q           <= '0;
      count_rule_q      <= 1'b0;
      overhead_q        <= '0;
      frame_tq_q        <= '0;
    end else if (start) begin
      period_q <= cfg_i.cycle_period;
      laser_on_q <= cfg_i.laser_on_tq;
      laser_off_q <= cfg_i.laser_off_tq;
      sync_q <= cfg_i.sync_tq;
      guard_q <= cfg_i.guard_tq;
      coding_mult_q <= cfg_i.coding_mult;
      min_grant_q <= cfg_i.min_grant_bytes;
      release_periods_q <= cfg_i.release_periods;
      symbol_q <= cfg_i.ofdma_symbol_tq;
      frame_symbols_q <= cfg_i.ofdma_frame_symbols;
      recip_q <= cfg_i.ofdma_block_recip;
      count_rule_q <= count_rule_i;
      overhead_q        <= OVERHEAD_W'(cfg_i.laser_on_tq) + OVERHEAD_W'(cfg_i.sync_tq) +
          OVERHEAD_W'(cfg_i.laser_off_tq);
      frame_tq_q <= FRAME_TQ_W'(cfg_i.ofdma_frame_symbols) * FRAME_TQ_W'(cfg_i.ofdma_symbol_tq);
    end
  end

  // Walk: the minimum grant, the active bank's last reservation, every entry,
  // then the end marker
  assign issue = step_q != LAST_STEP;

  always_comb begin
    issue_entry = '0;
    issue_kind  = KIND_ENTRY;
    if (step_q == '0) begin
      issue_entry.valid        = 1'b1;
      issue_entry.length_bytes = min_grant_q;
      issue_kind               = KIND_MIN_GRANT;
    end else if (step_q == PRIOR_STEP) begin
      issue_entry = prior_i;
      issue_kind  = KIND_PRIOR;
    end else if (step_q < END_STEP) begin
      issue_entry = bank_i[CAL_INDEX_W'(step_q-FIRST_ENTRY_STEP)];
    end else if (step_q == END_STEP) begin
      issue_kind = KIND_END;
    end
  end

  // Bytes to TQ and blocks, the same split multiply as the timeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      a_q    <= '0;
      b_q    <= '0;
      c_q    <= '0;
      d_q    <= '0;
      e_q    <= '0;
      f_q    <= '0;
      g_q    <= '0;
      h_q    <= '0;
    end else if (start) begin
      step_q <= '0;
      a_q    <= '0;
      b_q    <= '0;
      c_q    <= '0;
      d_q    <= '0;
      e_q    <= '0;
      f_q    <= '0;
      g_q    <= '0;
      h_q    <= '0;
    end else begin
      if (issue) begin
        step_q <= step_q + 1'b1;
      end
      a_q.active     <= issue;
      a_q.kind       <= issue_kind;
      a_q.valid      <= issue_entry.valid;
      a_q.phase      <= issue_entry.phase_tq;
      b_q            <= a_q;
      b_q.phase_over <= {a_q.phase, PERIOD_FRAC_W'(0)} >= (CAL_PHASE_W + PERIOD_FRAC_W)'(period_q);
      c_q            <= b_q;
      d_q            <= c_q;
      e_q            <= d_q;
      f_q            <= e_q;
      g_q            <= f_q;
      h_q            <= g_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_bytes_q <= issue_entry.length_bytes;
    b_wire_bytes_q <= WIRE_BYTES_W'(a_bytes_q) + WIRE_BYTES_W'(REPORT_WIRE_BYTES);

    c_air_low_q <= AIR_PRODUCT_W'(b_wire_bytes_q) * AIR_PRODUCT_W'(coding_mult_q[MULT_HALF_W-1:0]);
    c_air_high_q   <= AIR_PRODUCT_W'(b_wire_bytes_q) *
        AIR_PRODUCT_W'(coding_mult_q[MULT_W-1:MULT_HALF_W]);
    c_block_low_q <= BLOCK_PRODUCT_W'(b_wire_bytes_q) * BLOCK_PRODUCT_W'(recip_q[RECIP_HALF_W-1:0]);
    c_block_high_q <= BLOCK_PRODUCT_W'(b_wire_bytes_q) *
        BLOCK_PRODUCT_W'(recip_q[RECIP_W-1:RECIP_HALF_W]);

    d_air_q <= c_air_low_q + (c_air_high_q << MULT_HALF_W);
    d_block_q <= c_block_low_q + (c_block_high_q << RECIP_HALF_W);

    e_air_tq_q     <= AIR_TQ_W'(d_air_q[AIR_PRODUCT_W-1:PRODUCT_FRAC_W]) +
        AIR_TQ_W'(|d_air_q[PRODUCT_FRAC_W-1:0]);
    e_blocks_q     <= BLOCKS_W'(d_block_q[BLOCK_PRODUCT_W-1:PRODUCT_FRAC_W]) +
        BLOCKS_W'(|d_block_q[PRODUCT_FRAC_W-1:0]);

    // An OFDMA reservation is a whole frame, whatever its bytes
    if (VARIANT == VARIANT_OFDMA) begin
      f_length_q <= LENGTH_W'(frame_tq_q);
    end else begin
      f_length_q <= LENGTH_W'(overhead_q) + LENGTH_W'(e_air_tq_q);
    end
    f_blocks_q      <= e_blocks_q;

    g_space_q       <= f_length_q + LENGTH_W'(guard_q) + 1'b1;
    g_gap_q         <= f_length_q + gap_need_q;
    g_blocks_q      <= f_blocks_q;

    h_space_point_q <= POINT_W'(g_q.phase) + POINT_W'(g_space_q);
    h_gap_point_q   <= POINT_W'(g_q.phase) + POINT_W'(g_gap_q);
    h_blocks_q      <= g_blocks_q;
  end

  // Gap that holds a minimum grant, the rule the placement walker joins by.
  // In the OFDMA build the minimum grant is a dynamic frame, whose tail takes
  // 1 TQ more than the frame for the rounding of its members' start times.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_need_q <= '0;
    end else if (f_q.active && f_q.kind == KIND_MIN_GRANT) begin
      gap_need_q <=
        LENGTH_W'(min_grant_gap_tq(tq_t'(f_length_q) + tq_t'(FRAME_ROUNDING_TQ), guard_q));
    end
  end

  // Step: each valid entry against the last one
  assign same_group = seen_valid_q && h_q.phase == last_phase_q;
  assign group_blocks = same_group ? group_blocks_q + GROUP_BLOCKS_W'(h_blocks_q) :
      GROUP_BLOCKS_W'(h_blocks_q);

  always_comb begin
    step_refuse = 1'b0;
    step_gap    = 1'b0;
    if (h_q.active && h_q.kind == KIND_ENTRY && h_q.valid) begin
      if (seen_invalid_q || h_q.phase_over) begin
        step_refuse = 1'b1;
      end
      if (seen_valid_q) begin
        if (h_q.phase < last_phase_q) begin
          step_refuse = 1'b1;
        end else if (!(VARIANT == VARIANT_OFDMA && same_group)) begin
          if (POINT_W'(h_q.phase) < last_space_point_q) begin
            step_refuse = 1'b1;
          end
          step_gap = POINT_W'(h_q.phase) >= last_gap_point_q;
        end
      end
      if (VARIANT == VARIANT_OFDMA && group_blocks > GROUP_BLOCKS_W'(MAX_GROUP_BLOCKS)) begin
        step_refuse = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_invalid_q      <= 1'b0;
      seen_valid_q        <= 1'b0;
      count_q             <= '0;
      first_phase_q       <= '0;
      last_phase_q        <= '0;
      last_space_point_q  <= '0;
      last_gap_point_q    <= '0;
      prior_valid_q       <= 1'b0;
      prior_space_point_q <= '0;
      group_blocks_q      <= '0;
      gap_found_q         <= 1'b0;
      block_starts_q      <= '1;
      refused_q           <= 1'b0;
      wrap_valid_q        <= 1'b0;
      wrap_point_q        <= '0;
      reservations_q      <= '0;
      finished_q          <= 1'b0;
    end else if (start) begin
      seen_invalid_q <= 1'b0;
      seen_valid_q   <= 1'b0;
      count_q        <= '0;
      prior_valid_q  <= 1'b0;
      gap_found_q    <= 1'b0;
      block_starts_q <= '1;
      refused_q      <= 1'b0;
      wrap_valid_q   <= 1'b0;
      finished_q     <= 1'b0;
    end else begin
      if (step_refuse) begin
        refused_q <= 1'b1;
      end
      if (step_gap) begin
        gap_found_q <= 1'b1;
      end
      if (h_q.active && h_q.kind == KIND_PRIOR) begin
        prior_valid_q       <= h_q.valid;
        prior_space_point_q <= h_space_point_q;
      end
      if (h_q.active && h_q.kind == KIND_ENTRY) begin
        if (!h_q.valid) begin
          seen_invalid_q <= 1'b1;
        end else begin
          seen_valid_q                          <= 1'b1;
          count_q                               <= count_q + 1'b1;
          block_starts_q[CAL_INDEX_W'(count_q)] <= !seen_valid_q || step_gap;
          group_blocks_q                        <= group_blocks;
          if (!seen_valid_q) begin
            first_phase_q <= h_q.phase;
          end
          // A group member keeps the points of the first entry at its phase
          if (!(VARIANT == VARIANT_OFDMA && same_group)) begin
            last_phase_q       <= h_q.phase;
            last_space_point_q <= h_space_point_q;
            last_gap_point_q   <= h_gap_point_q;
          end
        end
      end

      // Across the period's end, the first reservation comes one period later
      wrap_valid_q <= h_q.active && h_q.kind == KIND_END;
      if (h_q.active && h_q.kind == KIND_END) begin
        wrap_point_q   <= WRAP_W'({first_phase_q, PERIOD_FRAC_W'(0)}) + WRAP_W'(period_q);
        reservations_q <= RESERVATION_W'(count_q) * (RESERVATION_W'(release_periods_q) + 1'b1);
      end
      if (wrap_valid_q) begin
        finished_q <= 1'b1;
        if (count_q != '0) begin
          if (wrap_point_q < {last_space_point_q, PERIOD_FRAC_W'(0)}) begin
            refused_q <= 1'b1;
          end
          // The first period on this bank follows one on the active bank
          if (prior_valid_q && wrap_point_q < {prior_space_point_q, PERIOD_FRAC_W'(0)}) begin
            refused_q <= 1'b1;
          end
          if (!gap_found_q && wrap_point_q < {last_gap_point_q, PERIOD_FRAC_W'(0)}) begin
            refused_q <= 1'b1;
          end
        end
        if (count_rule_q && reservations_q > RESERVATION_W'(MAX_RESERVATIONS)) begin
          refused_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = !start && finished_q;
  assign pass_o = !refused_q;
  assign block_starts_o = block_starts_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, issue_entry.llid};

  // Assertions
  `MO_ASSERT(step_in_range_a, step_q <= LAST_STEP)
  `MO_ASSERT(count_in_range_a, count_q <= cal_count_t'(CAL_ENTRIES))
  `MO_ASSERT(finish_after_end_a, finished_q |-> step_q == LAST_STEP && !h_q.active)
  `MO_ASSERT_KNOWN(result_known_a, refused_q, finished_q)

  `MO_COVER(calendar_refused_c, done_o && !pass_o)
  `MO_COVER(calendar_passed_with_entries_c, done_o && pass_o && count_q != '0)
  `MO_COVER(wrap_gap_only_c, wrap_valid_q && !gap_found_q && count_q != '0 && pass_o)
  `MO_COVER(
    swap_spacing_refused_c,
    wrap_valid_q && prior_valid_q && count_q != '0 && wrap_point_q < {prior_space_point_q, PERIOD_FRAC_W'(0)})

endmodule
