// One expected-burst list, a FIFO in a one-port RAM with one cancel bit and one
// drop bit per entry in flops. The monitor has two of them, and the LIST
// parameter is bit 8 of every index this one hands out or answers to. Entries are read ahead into a short pipeline
// that rebuilds the arrival against now and works out every window edge in
// port cycles, one add per stage. A push owns the RAM port in its cycle and
// reads take the cycles between pushes, so ready drops for one cycle after
// every push.
module mo_burst_monitor_list
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_burst_monitor_pkg::*;
#(
  parameter int unsigned SLOTS = 4,
  parameter logic        LIST  = LIST_MAIN
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  time_t      now_i,
  input  cfg_t       cfg_i,
  // pushes from timeline
  input  logic       expect_valid_i,
  output logic       expect_ready_o,
  input  expect_t    expect_i,
  output exp_index_t expect_index_o,
  // cancels from GATE builder
  input  logic       cancel_valid_i,
  input  cancel_t    cancel_i,
  output logic       cancel_listed_o,
  // entries with their windows, to the slots or the discovery window
  output logic       landing_valid_o,
  input  logic       landing_ready_i,
  output landing_t   landing_o,
  // entries leaving the monitor
  input  logic       slot_retire_i,
  input  logic       window_retire_i
);

  `include "mo_assert.svh"

  localparam int unsigned COUNT_W = LIST_INDEX_W + 1;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(LIST_DEPTH);
  localparam int unsigned LENGTH_CYCLES_W = DUR_TQ_W + 3;
  localparam int unsigned OFFSET_W = 6;
  localparam logic [OFFSET_W-1:0] RX_LATENCY = OFFSET_W'(PCS_RX_LATENCY_CYCLES);

  // Pointers and counts
  list_index_t write_ptr_q;
  list_index_t read_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] live_q;
  logic [COUNT_W-1:0] live_d;
  logic [CREDIT_W-1:0] credits_q;
  logic ready_q;
  logic push;
  logic read;
  logic hold;
  logic discovery_landed;
  logic landed;

  assign push = expect_valid_i && ready_q;
  assign hold = landing_valid_o && !landing_ready_i;
  assign read = !push && !hold && stored_q != '0 && credits_q != '0;
  assign landed = landing_valid_o && landing_ready_i;
  assign discovery_landed = landed && landing_o.kind == GRANT_DISCOVERY;

  always_comb begin
    live_d = live_q + COUNT_W'(push) - COUNT_W'(slot_retire_i) - COUNT_W'(window_retire_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      live_q <= '0;
      credits_q <= CREDIT_W'(SLOTS);
      ready_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_q + LIST_INDEX_W'(push);
      read_ptr_q <= read_ptr_q + LIST_INDEX_W'(read);
      stored_q <= stored_q + COUNT_W'(push) - COUNT_W'(read);
      live_q <= live_d;
      credits_q <= credits_q - CREDIT_W'(read) + CREDIT_W'(slot_retire_i) +
                   CREDIT_W'(discovery_landed);
      ready_q <= !push && live_d != FULL_COUNT;
    end
  end

  assign expect_ready_o = ready_q;
  assign expect_index_o = {LIST, write_ptr_q};

  // Entries not landed yet
  // They sit in the RAM or the read-ahead pipeline, in index order from
  // land_ptr_q, and none of them can have a result yet.
  list_index_t               land_ptr_q;
  logic        [COUNT_W-1:0] queued_q;
  list_index_t               cancel_offset;
  logic                      cancel_here;
  list_index_t               cancel_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_ptr_q <= '0;
      queued_q   <= '0;
    end else begin
      land_ptr_q <= land_ptr_q + LIST_INDEX_W'(landed);
      queued_q   <= queued_q + COUNT_W'(push) - COUNT_W'(landed);
    end
  end

  assign cancel_here = cancel_valid_i && cancel_i.index[LIST_INDEX_W] == LIST;
  assign cancel_entry = cancel_i.index[LIST_INDEX_W-1:0];
  assign cancel_offset = cancel_entry - land_ptr_q;
  assign cancel_listed_o = cancel_here && COUNT_W'(cancel_offset) < queued_q;

  // Cancel bits, cleared when the index is pushed again
  logic [LIST_DEPTH-1:0] cancelled_q;
  logic [LIST_DEPTH-1:0] drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancelled_q <= '0;
      drop_q <= '0;
    end else begin
      if (cancel_here) begin
        cancelled_q[cancel_entry] <= 1'b1;
        drop_q[cancel_entry] <= cancel_i.drop;
      end
      if (push) begin
        cancelled_q[write_ptr_q] <= 1'b0;
        drop_q[write_ptr_q] <= 1'b0;
      end
    end
  end

  // List RAM
  list_word_t push_word;
  list_word_t read_word;

  always_comb begin
    push_word.kind = expect_i.kind;
    push_word.llid = expect_i.llid;
    push_word.epoch = expect_i.epoch;
    push_word.tag = expect_i.tag;
    push_word.arrival_tq = expect_i.arrival.tq[STORED_TQ_W-1:0];
    push_word.arrival_phase = expect_i.arrival.phase;
    push_word.length_tq = expect_i.length_tq;
  end

  mo_ram_sp #(
    .DEPTH(LIST_DEPTH),
    .WIDTH(LIST_WORD_W)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (push || read),
    .we_i   (push),
    .addr_i (push ? write_ptr_q : read_ptr_q),
    .wdata_i(push_word),
    .rdata_o(read_word)
  );

  // Read-ahead pipeline
  // The index of the entry in the last stage is land_ptr_q, so it is not
  // carried. The reservation list holds fixed entries only, and only discovery
  // entries use the length, so both are constants there.
  typedef struct packed {
    grant_kind_e kind;
    llid_t       llid;
    epoch_t      epoch;
    tag_t        tag;
  } fields_t;

  logic                               read_valid_q;
  logic                               rebuilt_valid_q;
  fields_t                            rebuilt_fields_q;
  tq_t                                rebuilt_tq_q;
  phase_t                             rebuilt_phase_q;
  logic        [        DUR_TQ_W-1:0] rebuilt_length_q;
  logic                               scaled_valid_q;
  fields_t                            scaled_fields_q;
  cycle_t                             scaled_tq_q;
  logic        [        OFFSET_W-1:0] scaled_offset_q;
  logic        [ LENGTH_CYCLES_W-1:0] scaled_length_q;
  logic                               port_valid_q;
  fields_t                            port_fields_q;
  cycle_t                             port_arrival_q;
  logic        [ LENGTH_CYCLES_W-1:0] port_length_q;
  logic                               landing_valid_q;
  fields_t                            landing_fields_q;
  cycle_t                             landing_arrival_q;
  cycle_t                             landing_close_q;
  cycle_t                             landing_strobe_q;

  // Upper TQ bits rebuilt from now (stage 1)
  logic        [       STORED_TQ_W:0] low_difference;
  logic                               wrapped_forward;
  logic                               wrapped_back;
  logic        [TQ_W-STORED_TQ_W-1:0] upper_tq;
  fields_t                            read_fields;
  logic        [        DUR_TQ_W-1:0] read_length;

  always_comb begin
    low_difference = {1'b0, read_word.arrival_tq} - {1'b0, now_i.tq[STORED_TQ_W-1:0]};
    // Ahead of now but numerically below it, or behind now but above it
    wrapped_forward = !low_difference[STORED_TQ_W-1] && low_difference[STORED_TQ_W];
    wrapped_back = low_difference[STORED_TQ_W-1] && !low_difference[STORED_TQ_W];
    upper_tq = now_i.tq[TQ_W-1:STORED_TQ_W];
    if (wrapped_forward) begin
      upper_tq = upper_tq + 1'b1;
    end else if (wrapped_back) begin
      upper_tq = upper_tq - 1'b1;
    end
    read_fields.kind  = LIST == LIST_RESERVATION ? GRANT_FIXED : read_word.kind;
    read_fields.llid  = read_word.llid;
    read_fields.epoch = read_word.epoch;
    read_fields.tag   = read_word.tag;
    read_length = LIST == LIST_RESERVATION ? '0 : read_word.length_tq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      rebuilt_valid_q <= 1'b0;
      scaled_valid_q <= 1'b0;
      port_valid_q <= 1'b0;
      landing_valid_q <= 1'b0;
    end else if (!hold) begin
      read_valid_q <= read;
      rebuilt_valid_q <= read_valid_q;
      scaled_valid_q <= rebuilt_valid_q;
      port_valid_q <= scaled_valid_q;
      landing_valid_q <= port_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold) begin
      rebuilt_fields_q <= read_fields;
      rebuilt_tq_q <= {upper_tq, read_word.arrival_tq};
      rebuilt_phase_q <= read_word.arrival_phase;
      rebuilt_length_q <= read_length;

      // TQ and length in cycles (stage 2)
      scaled_fields_q <= rebuilt_fields_q;
      scaled_tq_q <= {rebuilt_tq_q[TQ_W-3:0], 2'b00} + rebuilt_tq_q;
      scaled_offset_q <= OFFSET_W'(rebuilt_phase_q) + RX_LATENCY;
      scaled_length_q <= {1'b0, rebuilt_length_q, 2'b00} + LENGTH_CYCLES_W'(rebuilt_length_q);

      // Arrival at the port, after the receive latency (stage 3)
      port_fields_q <= scaled_fields_q;
      port_arrival_q <= scaled_tq_q + CYCLE_W'(scaled_offset_q);
      port_length_q <= scaled_length_q;

      // Discovery window close and strobe (stage 4)
      landing_fields_q <= port_fields_q;
      landing_arrival_q <= port_arrival_q;
      landing_close_q <= port_arrival_q + CYCLE_W'(port_length_q);
      landing_strobe_q <= port_arrival_q - CYCLE_W'(cfg_i.brx_lead_cycles);
    end
  end

  // Cancels that reached the bits before the entry landed, or land with it
  list_index_t landing_entry;

  assign landing_entry = land_ptr_q;

  always_comb begin
    landing_o.kind = landing_fields_q.kind;
    landing_o.llid = landing_fields_q.llid;
    landing_o.epoch = landing_fields_q.epoch;
    landing_o.tag = landing_fields_q.tag;
    landing_o.index = {LIST, landing_entry};
    landing_o.arrival = landing_arrival_q;
    landing_o.window_close = LIST == LIST_MAIN ? landing_close_q : '0;
    landing_o.strobe = LIST == LIST_MAIN ? landing_strobe_q : '0;
    landing_o.cancelled = cancelled_q[landing_entry];
    landing_o.drop = drop_q[landing_entry];
    if (cancel_valid_i && cancel_i.index == landing_o.index) begin
      landing_o.cancelled = 1'b1;
      landing_o.drop = cancel_i.drop;
    end
  end

  assign landing_valid_o = landing_valid_q;

  // Fields the list does not use
  logic unused_cfg;
  logic unused_phase;
  assign unused_cfg   = ^cfg_i;
  assign unused_phase = ^now_i.phase;

  // Assertions
`ifndef SYNTHESIS
  time_t  last_push_arrival_q;
  logic   pushed_q;
  cycle_t last_landing_q;
  logic   landed_q;
  logic   push_in_order;
  logic   landing_in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
      landed_q <= 1'b0;
    end else begin
      if (push) begin
        pushed_q <= 1'b1;
        last_push_arrival_q <= expect_i.arrival;
      end
      if (landing_valid_o && landing_ready_i) begin
        landed_q <= 1'b1;
        last_landing_q <= landing_o.arrival;
      end
    end
  end

  assign push_in_order = !pushed_q || !time_before(expect_i.arrival, last_push_arrival_q);
  assign landing_in_order = !landed_q || !cycle_before(landing_o.arrival, last_landing_q);
`endif

  `MO_ASSERT_KNOWN(expect_valid_known_a, expect_valid_i)
  `MO_ASSERT_KNOWN(expect_known_a, expect_i, expect_valid_i)
  `MO_ASSERT_KNOWN(cancel_known_a, cancel_i, cancel_valid_i)
  `MO_ASSERT_HANDSHAKE(expect_handshake_a, expect_valid_i, expect_ready_o, expect_i)
  `MO_ASSERT(live_in_range_a, live_q <= FULL_COUNT && stored_q <= live_q)
  `MO_ASSERT(queued_in_range_a, stored_q <= queued_q && queued_q <= live_q)
  `MO_ASSERT(push_kind_a, push |-> (expect_i.kind == GRANT_FIXED) == (LIST == LIST_RESERVATION))
  `MO_ASSERT(push_not_full_a, push |-> live_q != FULL_COUNT)
  `MO_ASSERT(push_every_other_cycle_a, push |=> !expect_ready_o)
  `MO_ASSERT(credits_in_range_a, credits_q <= CREDIT_W'(SLOTS))
  `MO_ASSERT(retire_has_entries_a,
             live_q >= COUNT_W'(slot_retire_i) + COUNT_W'(window_retire_i) + stored_q)

  // The timeline writes the list in arrival order, and it stays that way
  `MO_ASSERT(push_in_order_a, push |-> push_in_order)
  `MO_ASSERT(landing_in_order_a, landing_valid_o && landing_ready_i |-> landing_in_order)

  `MO_COVER(list_full_c, live_q == FULL_COUNT)
  `MO_COVER(landing_held_c, hold)

endmodule
