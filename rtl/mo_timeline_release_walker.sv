// Release walker of the fixed-grant calendar. It steps through the
// reservations in time order and offers each one to the timeline input once
// now + release_lead_tq reaches its scheduled arrival A*. It starts a period
// only after the placement walker has, and it takes the new bank at the
// period the placement walker recorded for it.
module mo_timeline_release_walker
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned PERIOD_NUMBER_W = 16,
  parameter int unsigned EXACT_W         = TQ_W + BOUNDARY_FRACTION_W
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  cfg_t                                 cfg_i,
  // start and stop
  input  logic                                 run_i,
  input  logic                                 start_i,
  input  logic           [        EXACT_W-1:0] start_period_i,
  // calendar
  input  calendar_bank_t [                1:0] cal_banks_i,
  input  cal_count_t     [                1:0] cal_counts_i,
  input  logic                                 cal_active_bank_i,
  output logic                                 cal_release_bank_o,
  // now + release lead
  input  time_t                                horizon_i,
  // bank hand-over from the placement walker
  input  logic           [PERIOD_NUMBER_W-1:0] place_period_i,
  input  logic                                 switch_valid_i,
  input  logic           [PERIOD_NUMBER_W-1:0] switch_period_i,
  input  logic                                 switch_bank_i,
  output logic                                 switch_taken_o,
  // releases to the timeline input
  output logic                                 release_valid_o,
  input  logic                                 release_ready_i,
  output llid_t                                release_llid_o,
  output logic           [         QLEN_W-1:0] release_bytes_o,
  output time_t                                release_arrival_o
);

  `include "mo_assert.svh"

  `MO_STATIC_ASSERT(EXACT_W == TQ_W + BOUNDARY_FRACTION_W,
                    "mo_timeline_release_walker: exact times carry the boundary fraction bits")


  typedef logic [EXACT_W-1:0] exact_t;


  // Cursor
  logic                                  started_q;
  logic                                  bank_q;
  logic            [PERIOD_NUMBER_W-1:0] number_q;
  exact_t                                next_q;
  time_t                                 period_cycle_q;
  time_t                                 next_cycle_q;
  cal_count_t                            index_q;
  cal_count_t                            count;
  calendar_entry_t                       entry;
  time_t                                 arrival;
  logic                                  held_q;
  logic                                  settled_q;
  logic                                  slot_free;
  logic                                  period_done;
  logic                                  want_step;
  logic                                  step;
  logic                                  due;
  logic                                  load;
  logic                                  takes_switch;

  assign count = cal_counts_i[bank_q];
  // The index counts to the full 32, so a full bank ends its period
  assign entry = cal_banks_i[bank_q][index_q[CAL_INDEX_W-1:0]];
  assign arrival = '{tq: period_cycle_q.tq + TQ_W'(entry.phase_tq), phase: period_cycle_q.phase};
  assign slot_free = !held_q || (release_valid_o && release_ready_i);
  assign period_done = 32'(index_q) >= 32'(count);
  assign want_step = run_i && started_q && period_done && !time_before(horizon_i, next_cycle_q);
  // The placement walker starts period n + 1 at the latest once the later of
  // the tail and now + release_lead_tq has reached the start of n, so it is
  // always there before we want to step (placement_ahead_a). The wait stays,
  // because the hand-over rests on it.
  assign step = want_step && place_period_i != number_q;
  assign due = !time_before(horizon_i, arrival);
  assign load = run_i && started_q && !period_done && due && slot_free;
  assign takes_switch = step && switch_valid_i && switch_period_i == number_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      bank_q         <= 1'b0;
      number_q       <= '0;
      next_q         <= '0;
      period_cycle_q <= '0;
      next_cycle_q   <= '0;
      index_q        <= '0;
    end else if (!run_i) begin
      started_q <= 1'b0;
      bank_q    <= cal_active_bank_i;
    end else if (start_i) begin
      started_q      <= 1'b1;
      bank_q         <= cal_active_bank_i;
      number_q       <= '0;
      next_q         <= start_period_i + EXACT_W'(cfg_i.cycle_period);
      period_cycle_q <= exact_to_time(start_period_i);
      next_cycle_q   <= exact_to_time(start_period_i + EXACT_W'(cfg_i.cycle_period));
      index_q        <= '0;
    end else if (step) begin
      number_q       <= number_q + 1'b1;
      next_q         <= next_q + EXACT_W'(cfg_i.cycle_period);
      period_cycle_q <= next_cycle_q;
      next_cycle_q   <= exact_to_time(next_q + EXACT_W'(cfg_i.cycle_period));
      index_q        <= '0;
      if (takes_switch) begin
        bank_q <= switch_bank_i;
      end
    end else if (load) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign switch_taken_o     = takes_switch;
  assign cal_release_bank_o = run_i && started_q ? bank_q : cal_active_bank_i;

  // Release held for the timeline input
  llid_t              llid_q;
  logic  [QLEN_W-1:0] bytes_q;
  time_t              arrival_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= 1'b0;
      settled_q <= 1'b0;
    end else if (!run_i) begin
      held_q    <= 1'b0;
      settled_q <= 1'b0;
    end else if (load) begin
      held_q    <= 1'b1;
      settled_q <= 1'b0;
    end else begin
      if (release_valid_o && release_ready_i) begin
        held_q <= 1'b0;
      end
      settled_q <= held_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      llid_q    <= entry.llid;
      bytes_q   <= entry.length_bytes;
      arrival_q <= arrival;
    end
  end

  assign release_valid_o   = held_q && settled_q;
  assign release_llid_o    = llid_q;
  assign release_bytes_o   = bytes_q;
  assign release_arrival_o = arrival_q;

  // Only the period is read here
  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, entry.valid};

  `MO_ASSERT_KNOWN(release_ready_known_a, release_ready_i)
  `MO_ASSERT(switch_ahead_a, switch_valid_i |-> switch_period_i != number_q || !started_q)
  `MO_ASSERT(load_order_a, load && held_q |-> release_valid_o && release_ready_i)
  `MO_ASSERT(placement_ahead_a, want_step |-> place_period_i != number_q)
  `MO_COVER(switch_taken_c, takes_switch)

endmodule
