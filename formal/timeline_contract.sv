// Contract of the calendar walkers' block stream, as seen by the placement
// stage. The walker proof asserts it, the placement proof assumes it.
module mo_timeline_contract
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter bit GUARANTEE = 1'b1
) (
  input logic              clk_i,
  input logic              rst_ni,
  input cfg_t              cfg_i,
  input time_t             now_i,
  input time_t             tail_i,
  input logic              tail_valid_i,
  input logic              walkers_start_i,
  input logic              head_valid_i,
  input logic              head_frontier_i,
  input time_t             head_start_i,
  input time_t             head_end_i,
  input logic              release_valid_i,
  input logic              release_ready_i,
  input llid_t             release_llid_i,
  input logic [QLEN_W-1:0] release_bytes_i,
  input time_t             release_arrival_i,
  // watched reservation, held from reset
  input time_t             watch_arrival_i,
  input logic [QLEN_W-1:0] watch_bytes_i
);

  `include "mo_assert.svh"

  localparam int unsigned NEAR_TQ = 1 << 30;
  localparam int unsigned EXPIRY_TQ = 1 << 24;
  localparam int unsigned LEAD_BOUND_TQ = 1 << 21;
  localparam int unsigned LATE_BOUND_TQ = 1 << 22;
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};
  localparam time_t FOUR_CYCLES = '{tq: '0, phase: 3'd4};

  function automatic logic [DUR_TQ_W-1:0] burst_length(cfg_t cfg, logic [QLEN_W-1:0] bytes);
    logic [BYTES_W+18:0] product;
    logic [        24:0] length;
    product = (BYTES_W + 19)'(BYTES_W'(bytes) + REPORT_WIRE_BYTES) *
        (BYTES_W + 19)'(cfg.coding_mult);
    length = 25'((product + 'hFFFF) >> 16) + 25'(cfg.laser_on_tq) + 25'(cfg.sync_tq) +
             25'(cfg.laser_off_tq);
    return length > 25'(16'hFFFF) ? 16'hFFFF : 16'(length);
  endfunction

  // Extent of a reservation at the receiver, A* - 2 cycles to A* + L + guard
  // + 2 cycles, as the walkers build their blocks
  function automatic time_t extent_end(cfg_t cfg, time_t arrival, logic [QLEN_W-1:0] bytes);
    return time_add(arrival, '{tq: TQ_W'(burst_length(cfg, bytes)) + TQ_W'(cfg.guard_tq),
                               phase: TWO_CYCLES.phase});
  endfunction

  function automatic logic behind(time_t value, time_t tail, logic tail_valid, time_t now);
    if (tail_valid) begin
      return !time_before(tail, value);
    end
    return time_before(value, now);
  endfunction

  function automatic logic shortly_before(time_t value, time_t reference);
    return time_before(value, reference) && time_sub(reference, value).tq < NEAR_TQ;
  endfunction

  // Watched reservation of the previous cycle
  time_t             watch_arrival_q;
  logic [QLEN_W-1:0] watch_bytes_q;

  always_ff @(posedge clk_i) begin
    watch_arrival_q <= watch_arrival_i;
    watch_bytes_q   <= watch_bytes_i;
  end

  // Walkers started
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (walkers_start_i) begin
      started_q <= 1'b1;
    end
  end

  // Release order
  // A reservation is released after the end of the one before it plus
  // 4 cycles, which the calendar's spacing of length + guard + 1 TQ leaves
  // after the period starts are rounded to cycles.
  logic  release_take;
  logic  last_valid_q;
  time_t last_end_q;
  logic  release_in_order;

  assign release_take = release_valid_i && release_ready_i;
  assign release_in_order = !last_valid_q || !shortly_before(release_arrival_i, last_end_q);

  // A reservation is released no later than release_lead_tq before its A*,
  // which is below 2^20 TQ, and a release that has waited is still recent
  logic release_near;

  assign release_near = !release_valid_i || (time_before(
      release_arrival_i, time_add(now_i, tq_to_time(LEAD_BOUND_TQ))
  ) && (!time_before(release_arrival_i, now_i) ||
        time_sub(now_i, release_arrival_i).tq < LATE_BOUND_TQ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_end_q   <= '0;
    end else if (release_take) begin
      last_valid_q <= 1'b1;
      last_end_q <= time_add(extent_end(cfg_i, release_arrival_i, release_bytes_i), TWO_CYCLES);
    end
  end

  // Offer held until taken
  logic              waiting_q;
  llid_t             llid_q;
  logic [QLEN_W-1:0] bytes_q;
  time_t             arrival_q;
  logic              release_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= release_valid_i && !release_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    llid_q    <= release_llid_i;
    bytes_q   <= release_bytes_i;
    arrival_q <= release_arrival_i;
  end

  assign release_held = !waiting_q || (release_valid_i && release_llid_i == llid_q &&
                                       release_bytes_i == bytes_q &&
                                       release_arrival_i == arrival_q);

  // Blocks

  // A block ends ahead of the tail, and within 2^21 TQ of the later of the
  // tail and now, since the placement walker starts no period 2^19 TQ or
  // more beyond the later of the tail and now + release_lead_tq
  time_t reach;
  logic  block_ahead;

  assign reach = tail_valid_i && time_before(now_i, tail_i) ? tail_i : now_i;
  assign block_ahead = !head_valid_i || head_frontier_i ||
      (!behind(head_end_i, tail_i, tail_valid_i, now_i) && !time_before(head_end_i, head_start_i) &&
       time_before(head_end_i, time_add(reach, tq_to_time(LEAD_BOUND_TQ))));

  // Watched reservation
  // Until the tail or now has passed it, every head starts at or before it,
  // and a block either ends before it or holds it whole. A reservation the
  // walkers release must have been treated so all along, which covers every
  // placement made before its release too. The solver picks the reservation
  // at reset, so the rule binds every reservation that is ever released.
  time_t watch_start;
  time_t watch_end;
  logic  watch_near;
  logic  covered_q;
  logic  covered;
  logic  head_legal;
  logic  violated_q;
  logic  early;
  logic  violated;
  logic  released_q;
  logic  released;
  logic  watch_release;

  assign watch_start = time_sub(watch_arrival_i, TWO_CYCLES);
  assign watch_end = extent_end(cfg_i, watch_arrival_i, watch_bytes_i);
  assign watch_near = time_before(watch_start, time_add(now_i, tq_to_time(NEAR_TQ)));
  assign covered = covered_q || (tail_valid_i && !time_before(tail_i, watch_end)) ||
      !time_before(now_i, watch_end);
  assign head_legal = !head_valid_i || (!time_before(watch_start, head_start_i) &&
      (head_frontier_i || !time_before(watch_start, head_end_i) ||
       !time_before(head_end_i, watch_end)));
  // A reservation that starts before the tail or now at the walkers' start
  // lies in the time the walkers skipped, so it must never be released
  assign early = walkers_start_i && ((tail_valid_i && shortly_before(watch_start, tail_i)) ||
                                     shortly_before(watch_start, now_i));
  assign violated = violated_q || early || (watch_near && !covered && !head_legal);
  assign watch_release = release_take && release_arrival_i == watch_arrival_i &&
      release_bytes_i == watch_bytes_i;
  assign released = released_q || watch_release;

  // A reservation lapses 2^24 TQ after its end, well inside the compare
  // range, and the placement proof does not check a later release of it
  logic expired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      covered_q  <= 1'b0;
      violated_q <= 1'b0;
      released_q <= 1'b0;
      expired_q  <= 1'b0;
    end else begin
      covered_q  <= covered;
      violated_q <= violated;
      released_q <= released;
      expired_q  <= expired_q || (!time_before(now_i, watch_end) &&
                                  time_sub(now_i, watch_end).tq >= EXPIRY_TQ);
    end
  end

  // Every time offered is a legal cycle of a TQ
  logic times_legal;

  assign times_legal = (!release_valid_i || release_arrival_i.phase <= LAST_PHASE) &&
      (!head_valid_i || (head_start_i.phase <= LAST_PHASE &&
                         (head_frontier_i || head_end_i.phase <= LAST_PHASE)));

  logic idle;
  logic seen;

  assign idle = started_q || (!head_valid_i && !release_valid_i);
  assign seen = !released || !violated;

`ifdef FORMAL
  if (GUARANTEE) begin : g_guarantee
    walkers_idle_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) idle);
    block_ahead_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) block_ahead);
    release_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_held);
    release_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !release_take || release_in_order);
    release_near_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_near);
    times_legal_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) times_legal);
    reservation_seen_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) seen);
  end else begin : g_assumption
    walkers_idle_m :
    assume property (@(posedge clk_i) !rst_ni || idle);
    block_ahead_m :
    assume property (@(posedge clk_i) !rst_ni || block_ahead);
    release_held_m :
    assume property (@(posedge clk_i) !rst_ni || release_held);
    release_order_m :
    assume property (@(posedge clk_i) !rst_ni || !release_take || release_in_order);
    release_near_m :
    assume property (@(posedge clk_i) !rst_ni || release_near);
    times_legal_m :
    assume property (@(posedge clk_i) !rst_ni || times_legal);
    reservation_seen_m :
    assume property (@(posedge clk_i) !rst_ni || seen);
  end

  watch_held_m :
  assume property (@(posedge clk_i) !rst_ni || (watch_arrival_i == watch_arrival_q &&
                                                watch_bytes_i == watch_bytes_q));
`else
  // Both roles check the real walkers in Verilator
  `MO_ASSERT(walkers_idle_a, idle)
  `MO_ASSERT(block_ahead_a, block_ahead)
  `MO_ASSERT(release_held_a, release_held)
  `MO_ASSERT(release_order_a, release_take |-> release_in_order)
  `MO_ASSERT(release_near_a, release_near)
  `MO_ASSERT(times_legal_a, times_legal)
  `MO_ASSERT(reservation_seen_a, seen)
`endif

endmodule
