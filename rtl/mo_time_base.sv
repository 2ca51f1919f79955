// MPCP clock and service-cycle boundary.
// now counts cycles as a TQ count and a phase (0 to 4). Software may load the
// TQ count only while the scheduler is disabled, and the load also restarts
// the boundary accumulator. The accumulator works in cycles with 8 fractional
// bits, so boundary k is pulsed in cycle floor(k x period x 5) after the origin,
// where the origin is the first cycle after reset or after a load. We also
// keep the exact time of the last boundary in TQ with 8 fraction bits, from
// which the calendar walkers compute later boundaries the same way.
module mo_time_base
  import mo_pkg::*;
  import mo_reg_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  cfg_t               cfg_i,
  input  logic               time_load_i,
  input  tq_t                time_load_value_i,
  output time_t              now_o,
  output logic               cycle_boundary_o,
  output logic  [TQ_W+BOUNDARY_FRACTION_W-1:0] last_boundary_o
);

  `include "mo_assert.svh"

  localparam int unsigned PERIOD_W = $bits(cfg_i.cycle_period);
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned ACC_W = PERIOD_W + 4;
  localparam logic [ACC_W-1:0] ONE_CYCLE = ACC_W'(1) << FRACTION_W;
  localparam logic [ACC_W-1:0] ORIGIN_ELAPSED = ACC_W'(2) << FRACTION_W;

  // Periods under one cycle are raised to one cycle, so the accumulator
  // cannot run away when software programs a tiny period.
  localparam logic [PERIOD_W-1:0] MIN_PERIOD = PERIOD_W'(52);

  // MPCP clock
  time_t now_q;
  time_t now_d;
  logic  load;

  assign load = time_load_i && !cfg_i.sched_enable;

  always_comb begin
    now_d = now_q;
    if (load) begin
      now_d.tq    = time_load_value_i;
      now_d.phase = '0;
    end else if (now_q.phase == LAST_PHASE) begin
      now_d.tq    = now_q.tq + 1'b1;
      now_d.phase = '0;
    end else begin
      now_d.phase = now_q.phase + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_d;
    end
  end

  assign now_o = now_q;

  // Period in cycles
  logic [ACC_W-1:0] period_cycles_d;
  logic [ACC_W-1:0] period_cycles_q;
  logic [ACC_W-1:0] step_after_boundary_q;

  always_comb begin
    if (cfg_i.cycle_period < MIN_PERIOD) begin
      period_cycles_d = ONE_CYCLE;
    end else begin
      period_cycles_d = (ACC_W'(cfg_i.cycle_period) << 2) + ACC_W'(cfg_i.cycle_period);
    end
  end

  // Boundary accumulator
  // elapsed_q holds (cycles since origin + 2) - (boundaries so far) x period.
  // It runs one cycle ahead so that the registered pulse lands on the due cycle.
  logic [ACC_W-1:0] elapsed_q;
  logic [ACC_W-1:0] elapsed_d;
  logic             boundary;
  logic             boundary_q;

  assign boundary = elapsed_q > period_cycles_q;

  always_comb begin
    if (load) begin
      elapsed_d = ORIGIN_ELAPSED;
    end else if (boundary) begin
      elapsed_d = elapsed_q + step_after_boundary_q;
    end else begin
      elapsed_d = elapsed_q + ONE_CYCLE;
    end
  end

  // The reset period is the largest, so no boundary falls before the
  // configured period has reached the compare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_cycles_q       <= '1;
      step_after_boundary_q <= '0;
      elapsed_q             <= ORIGIN_ELAPSED;
      boundary_q            <= 1'b0;
    end else begin
      period_cycles_q       <= period_cycles_d;
      step_after_boundary_q <= ONE_CYCLE - period_cycles_q;
      elapsed_q             <= elapsed_d;
      boundary_q            <= boundary && !load;
    end
  end

  assign cycle_boundary_o = boundary_q;

  // Exact time of the last boundary
  // It steps by the period of two cycles back, which is the one the
  // accumulator's step holds, so the two agree even across a period change.
  localparam int unsigned EXACT_W = TQ_W + FRACTION_W;

  logic [ EXACT_W-1:0] last_boundary_q;
  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W-1:0] period_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_boundary_q <= '0;
      period_q        <= '0;
      period_step_q   <= '0;
    end else begin
      period_q      <= cfg_i.cycle_period;
      period_step_q <= period_q;
      if (load) begin
        last_boundary_q <= {time_load_value_i, FRACTION_W'(0)};
      end else if (boundary) begin
        last_boundary_q <= last_boundary_q + EXACT_W'(period_step_q);
      end
    end
  end

  assign last_boundary_o = last_boundary_q;

  // Only the enable and the period are read here
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // Assertions
  tq_t next_tq;

  assign next_tq = now_q.tq + TQ_W'(now_q.phase == LAST_PHASE);

  `MO_ASSERT_KNOWN(load_known_a, time_load_i)
  `MO_ASSERT(phase_range_a, now_q.phase <= LAST_PHASE)
  `MO_ASSERT(load_applied_a, load |=> now_q.tq == $past(time_load_value_i) && now_q.phase == '0)
  `MO_ASSERT(load_ignored_a, time_load_i && cfg_i.sched_enable |=> now_q.tq == $past(next_tq))
  // The pulse falls in the cycle of the exact boundary while the period holds
  logic   [FRACTION_W-1:0] boundary_fraction;
  phase_t                  boundary_phase;
  logic                    period_steady;

  assign boundary_fraction = last_boundary_q[FRACTION_W-1:0];
  assign boundary_phase = phase_t'(boundary_fraction >= 8'd52) +
                          phase_t'(boundary_fraction >= 8'd103) +
                          phase_t'(boundary_fraction >= 8'd154) +
                          phase_t'(boundary_fraction >= 8'd205);
  assign period_steady  = period_q == period_step_q && period_q == cfg_i.cycle_period &&
                          period_q >= MIN_PERIOD;

  `MO_ASSERT(
    boundary_exact_a,
    boundary && !load && period_steady |=> now_q.tq == last_boundary_q[EXACT_W-1:FRACTION_W] && now_q.phase == boundary_phase)
  `MO_COVER(boundary_c, boundary_q)

endmodule
