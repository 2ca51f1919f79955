// One expected-burst list, a FIFO in a one-port RAM. The monitor has two of
// them, and the LIST parameter is bit 8 of every index this one hands out or
// answers to. Cancels of entries not read yet wait in a cancel RAM beside it.
// Entries are read ahead into a short pipeline that rebuilds the arrival
// against now in port cycles, one add per stage. A push owns the list RAM port
// in its cycle and reads take the cycles between pushes, so ready drops for
// one cycle after every push.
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
  // Cancels for entries still in the list RAM go to the cancel RAM and take
  // its port first. The list RAM and the cancel RAM are read together.
  list_index_t                write_ptr_q;
  list_index_t                read_ptr_q;
  logic        [ COUNT_W-1:0] stored_q;
  logic        [ COUNT_W-1:0] stored_d;
  logic        [ COUNT_W-1:0] live_q;
  logic        [ COUNT_W-1:0] live_d;
  logic        [ COUNT_W-1:0] dirty_q;
  logic        [ COUNT_W-1:0] dirty_d;
  logic        [   COUNT_W:0] taken_words;
  logic        [CREDIT_W-1:0] credits_q;
  logic                       ready_q;
  logic                       push;
  logic                       read;
  logic                       hold;
  logic                       discovery_landed;
  logic                       landed;
  logic                       cancel_here;
  list_index_t                cancel_entry;
  list_index_t                unread_offset;
  logic                       cancel_write;
  logic                       clear;

  assign cancel_here = cancel_valid_i && cancel_i.index[LIST_INDEX_W] == LIST;
  assign cancel_entry = cancel_i.index[LIST_INDEX_W-1:0];
  assign unread_offset = cancel_entry - read_ptr_q;
  assign cancel_write = cancel_here && COUNT_W'(unread_offset) < stored_q;

  assign push = expect_valid_i && ready_q;
  assign hold = landing_valid_o && !landing_ready_i;
  assign read = !push && !hold && stored_q != '0 && credits_q != '0 && !cancel_write;
  assign clear = dirty_q != '0 && !cancel_write && !read;
  assign landed = landing_valid_o && landing_ready_i;
  assign discovery_landed = landed && landing_o.kind == GRANT_DISCOVERY;

  always_comb begin
    live_d = live_q + COUNT_W'(push) - COUNT_W'(slot_retire_i) - COUNT_W'(window_retire_i);
    stored_d = stored_q + COUNT_W'(push) - COUNT_W'(read);
    dirty_d = dirty_q + COUNT_W'(read) - COUNT_W'(clear);
    taken_words = {1'b0, stored_d} + {1'b0, dirty_d};
  end

  // Every cancel word starts dirty, so the list takes its first entries as
  // the clears after reset make room, which they do one word ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      live_q <= '0;
      dirty_q <= FULL_COUNT;
      credits_q <= CREDIT_W'(SLOTS);
      ready_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_q + LIST_INDEX_W'(push);
      read_ptr_q <= read_ptr_q + LIST_INDEX_W'(read);
      stored_q <= stored_d;
      live_q <= live_d;
      dirty_q <= dirty_d;
      credits_q <= credits_q - CREDIT_W'(read) + CREDIT_W'(slot_retire_i) +
                   CREDIT_W'(discovery_landed);
      ready_q <= !push && live_d != FULL_COUNT && taken_words < (COUNT_W + 1)'(LIST_DEPTH);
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_ptr_q <= '0;
      queued_q   <= '0;
    end else begin
      land_ptr_q <= land_ptr_q + LIST_INDEX_W'(landed);
      queued_q   <= queued_q + COUNT_W'(push) - COUNT_W'(landed);
    end
  end

  assign cancel_offset   = cancel_entry - land_ptr_q;
  assign cancel_listed_o = cancel_here && COUNT_W'(cancel_offset) < queued_q;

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
    .rst_ni (rst_ni),
    .req_i  (push || read),
    .we_i   (push),
    .addr_i (push ? write_ptr_q : read_ptr_q),
    .wdata_i(push_word),
    .rdata_o(read_word)
  );

  // Cancel RAM
  // A word holds the cancel of the entry at its index until the entry is
  // read, and is cleared after the read in a cycle the port is free. The
  // words read and not cleared yet lie just behind read_ptr_q, and they count
  // against the room of the list, so an entry is always pushed onto a clear
  // word.
  cancel_word_t cancel_word;
  cancel_word_t read_cancel_word;
  list_index_t  cancel_address;

  always_comb begin
    cancel_word = '0;
    cancel_address = read_ptr_q;
    if (cancel_write) begin
      cancel_word.cancelled = 1'b1;
      cancel_word.drop = cancel_i.drop;
      cancel_address = cancel_entry;
    end else if (clear) begin
      cancel_address = read_ptr_q - LIST_INDEX_W'(dirty_q);
    end
  end

  mo_ram_sp #(
    .DEPTH(LIST_DEPTH),
    .WIDTH(CANCEL_WORD_W)
  ) u_cancel_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (cancel_write || clear || read),
    .we_i   (cancel_write || clear),
    .addr_i (cancel_address),
    .wdata_i(cancel_word),
    .rdata_o(read_cancel_word)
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

  logic                              read_valid_q;
  list_index_t                       read_index_q;
  mark_t                             read_mark_q;
  logic                              rebuilt_valid_q;
  fields_t                           rebuilt_fields_q;
  mark_t                             rebuilt_mark_q;
  tq_t                               rebuilt_tq_q;
  phase_t                            rebuilt_phase_q;
  logic        [       DUR_TQ_W-1:0] rebuilt_length_q;
  logic                              scaled_valid_q;
  fields_t                           scaled_fields_q;
  mark_t                             scaled_mark_q;
  cycle_t                            scaled_tq_q;
  logic        [       OFFSET_W-1:0] scaled_offset_q;
  logic        [LENGTH_CYCLES_W-1:0] scaled_length_q;
  logic                              port_valid_q;
  fields_t                           port_fields_q;
  mark_t                             port_mark_q;
  cycle_t                            port_arrival_q;
  logic        [LENGTH_CYCLES_W-1:0] port_length_q;
  logic                              landing_valid_q;
  fields_t                           landing_fields_q;
  mark_t                             landing_mark_q;
  cycle_t                            landing_arrival_q;
  cycle_t                            landing_close_q;
  cycle_t                            landing_strobe_q;

  // Cancels of entries in the pipeline
  // An entry read from the RAM takes its cancel word with it. A cancel that
  // comes later is marked in the stage that holds the entry, and the latest
  // cancel of an entry wins, as in the slots.
  mark_t                             read_mark;
  mark_t                             rebuilt_mark;
  mark_t                             scaled_mark;
  mark_t                             port_mark;
  mark_t                             landing_mark;

  function automatic mark_t cancel_mark(mark_t mark, logic valid, logic here, list_index_t entry,
                                        logic drop);
    mark_t marked;
    marked = mark;
    if (valid && here && entry == mark.entry) begin
      marked.cancelled = 1'b1;
      marked.drop = drop;
    end
    return marked;
  endfunction

  always_comb begin
    read_mark.entry = read_index_q;
    read_mark.cancelled = read_cancel_word.cancelled || read_mark_q.cancelled;
    read_mark.drop = read_mark_q.cancelled ? read_mark_q.drop : read_cancel_word.drop;
    read_mark = cancel_mark(read_mark, read_valid_q, cancel_here, cancel_entry, cancel_i.drop);
    rebuilt_mark =
      cancel_mark(rebuilt_mark_q, rebuilt_valid_q, cancel_here, cancel_entry, cancel_i.drop);
    scaled_mark =
      cancel_mark(scaled_mark_q, scaled_valid_q, cancel_here, cancel_entry, cancel_i.drop);
    port_mark = cancel_mark(port_mark_q, port_valid_q, cancel_here, cancel_entry, cancel_i.drop);
    landing_mark =
      cancel_mark(landing_mark_q, landing_valid_q, cancel_here, cancel_entry, cancel_i.drop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_mark_q <= '0;
    end else if (!hold) begin
      read_mark_q <= '0;
    end else begin
      read_mark_q.cancelled <= read_mark.cancelled && read_valid_q;
      read_mark_q.drop <= read_mark.drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold) begin
      if (read) begin
        read_index_q <= read_ptr_q;
      end
      rebuilt_mark_q <= read_mark;
      scaled_mark_q <= rebuilt_mark;
      port_mark_q <= scaled_mark;
      landing_mark_q <= port_mark;
    end else begin
      rebuilt_mark_q <= rebuilt_mark;
      scaled_mark_q <= scaled_mark;
      port_mark_q <= port_mark;
      landing_mark_q <= landing_mark;
    end
  end

  // Upper TQ bits rebuilt from now (stage 1)
  logic    [       STORED_TQ_W:0] low_difference;
  logic                           wrapped_forward;
  logic                           wrapped_back;
  logic    [TQ_W-STORED_TQ_W-1:0] upper_tq;
  fields_t                        read_fields;
  logic    [        DUR_TQ_W-1:0] read_length;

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
    read_fields.kind = LIST == LIST_RESERVATION ? GRANT_FIXED : read_word.kind;
    read_fields.llid = read_word.llid;
    read_fields.epoch = read_word.epoch;
    read_fields.tag = read_word.tag;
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

  // Landing entry, with a cancel that comes in its last cycle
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
    landing_o.cancelled = landing_mark.cancelled;
    landing_o.drop = landing_mark.drop;
  end

  assign landing_valid_o = landing_valid_q;

  // Fields the list does not use
  logic unused_cfg;
  logic unused_phase;
  logic unused_marks;
  assign unused_cfg   = ^cfg_i;
  assign unused_phase = ^now_i.phase;
  assign unused_marks = ^read_mark_q.entry;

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
  `MO_ASSERT(dirty_in_range_a, {1'b0, stored_q} + {1'b0, dirty_q} <= (COUNT_W + 1)'(LIST_DEPTH))
  `MO_ASSERT(cancel_write_listed_a, cancel_write |-> cancel_listed_o)
  `MO_ASSERT(cancel_marked_once_a, cancel_listed_o && !cancel_write |-> $onehot
                                   ({read_valid_q && cancel_entry == read_index_q,
                                     rebuilt_valid_q && cancel_entry == rebuilt_mark_q.entry,
                                     scaled_valid_q && cancel_entry == scaled_mark_q.entry,
                                     port_valid_q && cancel_entry == port_mark_q.entry,
                                     landing_valid_q && cancel_entry == landing_mark_q.entry}))
  `MO_ASSERT(landing_mark_entry_a, landing_valid_o |-> landing_mark_q.entry == land_ptr_q)
  `MO_ASSERT(retire_has_entries_a,
             live_q >= COUNT_W'(slot_retire_i) + COUNT_W'(window_retire_i) + stored_q)

  // The timeline writes the list in arrival order, and it stays that way
  `MO_ASSERT(push_in_order_a, push |-> push_in_order)
  `MO_ASSERT(landing_in_order_a, landing_valid_o && landing_ready_i |-> landing_in_order)

  `MO_COVER(list_full_c, live_q == FULL_COUNT)
  `MO_COVER(landing_held_c, hold)
  `MO_COVER(cancel_in_ram_c, cancel_write)
  `MO_COVER(cancel_in_pipeline_c, cancel_listed_o && !cancel_write)
  `MO_COVER(clear_waits_c, dirty_q != '0 && !clear && !read)

endmodule
