// Global event counters, interrupt causes and the interrupt output.
// Event pulses are registered once on entry, which lines them up with the
// register file's accesses: a counter read or a cause clear of the same cycle
// as an event sees the state before that event, and the event then wins.
module mo_registers_events
  import mo_pkg::*;
  import mo_reg_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  events_t                                 events_i,
  input  logic    [     NUM_IRQ_CAUSES-1:0]       cause_clear_i,
  input  logic    [     NUM_IRQ_CAUSES-1:0]       irq_mask_i,
  output logic    [NUM_GLOBAL_COUNTERS-1:0][31:0] count_o,
  output logic    [     NUM_IRQ_CAUSES-1:0]       cause_o,
  output logic                                    irq_o
);

  `include "mo_assert.svh"

  events_t                                 events_q;
  logic    [NUM_GLOBAL_COUNTERS-1:0]       count_event;
  logic    [NUM_GLOBAL_COUNTERS-1:0][31:0] count_q;
  logic    [     NUM_IRQ_CAUSES-1:0]       cause_event;
  logic    [     NUM_IRQ_CAUSES-1:0]       cause_q;
  logic    [     NUM_IRQ_CAUSES-1:0]       cause_d;
  logic                                    irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  // Events to counters
  always_comb begin
    count_event                           = '0;
    count_event[COUNT_DROP_FCS]           = events_q.drop[DROP_FCS];
    count_event[COUNT_DROP_LENGTH]        = events_q.drop[DROP_LENGTH];
    count_event[COUNT_DROP_TRUNCATED]     = events_q.drop[DROP_TRUNCATED];
    count_event[COUNT_DROP_OPCODE]        = events_q.drop[DROP_OPCODE];
    count_event[COUNT_DROP_FIELDS]        = events_q.drop[DROP_FIELDS];
    count_event[COUNT_DROP_LLID]          = events_q.drop[DROP_LLID];
    count_event[COUNT_UNREGISTERED]       = events_q.unregistered;
    count_event[COUNT_REQ_OUTSIDE_WINDOW] = events_q.req_outside_window;
    count_event[COUNT_REGISTER_REFUSALS]  = events_q.register_refusal;
    count_event[COUNT_COLLISIONS]         = events_q.collision;
    count_event[COUNT_ROGUE_BURSTS]       = events_q.rogue_burst;
    count_event[COUNT_STALE_BURSTS]       = events_q.stale_burst;
    count_event[COUNT_GATE_MOVES]         = events_q.gate_move;
    count_event[COUNT_FIXED_GATE_DROPS]   = events_q.fixed_gate_drop;
    count_event[COUNT_DRIFT_ALARMS]       = events_q.drift_alarm;
    count_event[COUNT_DEREGISTRATIONS]    = events_q.deregistration;
    count_event[COUNT_REGISTRATIONS]      = events_q.registration;
    count_event[COUNT_MISSING_BURSTS]     = events_q.missing_burst;
    count_event[COUNT_DAMAGED_FIXED]      = events_q.damaged_fixed;
    count_event[COUNT_STALE_MPCPDUS]      = events_q.stale_mpcpdu;
    count_event[COUNT_LATE_GATE_DROPS]    = events_q.late_gate_drop;
    count_event[COUNT_STALE_CANCELS]      = events_q.stale_cancel;
  end

  // Events to interrupt causes
  always_comb begin
    cause_event = '0;
    cause_event[IRQ_ROGUE_BURST] = events_q.rogue_burst;
    cause_event[IRQ_DRIFT] = events_q.drift_alarm;
    cause_event[IRQ_MISSING_BURST] = events_q.missing_burst;
    cause_event[IRQ_EARLY_LATE] = events_q.early_late_burst;
    cause_event[IRQ_DEREGISTERED] = events_q.deregistration;
    cause_event[IRQ_REGISTERED] = events_q.registration;
    cause_event[IRQ_CONFIG_ERROR] = events_q.config_error;
    cause_event[IRQ_COLLISION] = events_q.collision;
    cause_event[IRQ_MALFORMED] = |events_q.drop;
    cause_event[IRQ_GATE_LATE]     = events_q.gate_move || events_q.fixed_gate_drop ||
                                     events_q.late_gate_drop;
    cause_event[IRQ_POOL_EMPTY] = events_q.register_refusal;
    cause_event[IRQ_STALE_BURST] = events_q.stale_burst;
  end

  // Write-one-to-clear, an event in the same cycle wins
  assign cause_d = (cause_q & ~cause_clear_i) | cause_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      cause_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      for (int unsigned counter = 0; counter < NUM_GLOBAL_COUNTERS; counter++) begin
        if (count_event[counter]) begin
          count_q[counter] <= count_q[counter] + 1'b1;
        end
      end
      cause_q <= cause_d;
      irq_q   <= |(cause_q & irq_mask_i);
    end
  end

  assign count_o = count_q;
  assign cause_o = cause_q;
  assign irq_o   = irq_q;

  // Assertions
  `MO_ASSERT(event_sets_cause_a, (cause_d & cause_event) == cause_event)
  `MO_ASSERT(cause_rises_on_event_a, (cause_d & ~cause_q & ~cause_event) == '0)
  `MO_ASSERT_KNOWN(events_known_a, events_i)
  `MO_ASSERT_KNOWN(irq_known_a, irq_o)

  `MO_COVER(clear_with_event_c, |(cause_clear_i & cause_event & cause_q))

endmodule
