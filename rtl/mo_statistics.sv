// Per-LLID counters, eight 32-bit counters in one RAM word per LLID.
// Events from each source queue in their own FIFO and a round-robin arbiter
// feeds one read-modify-write pipeline. The one-port RAM alternates read and
// write slots, so the pipeline takes one event every two cycles and forwards
// the last word it computed to a following event on the same LLID. After
// reset we zero the RAM in the cycles the pipeline leaves free, and events are
// served during that walk: an event for an entry the walk has not cleared yet
// starts from zero instead of the RAM word.
module mo_statistics
  import mo_pkg::*;
#(
  parameter int unsigned                   NUM_LLIDS       = MAX_LLIDS,
  parameter int unsigned                   NUM_SOURCES     = 6,
  // Sources that wait for ready and take only the slots the others leave
  parameter logic        [NUM_SOURCES-1:0] WAITING_SOURCES = '0
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // events
  input  logic          [   NUM_SOURCES-1:0] stat_valid_i,
  input  stat_event_t   [   NUM_SOURCES-1:0] stat_i,
  output logic          [   NUM_SOURCES-1:0] stat_ready_o,
  // software read
  input  logic                               read_valid_i,
  input  llid_t                              read_llid_i,
  input  stat_counter_e                      read_counter_i,
  output logic                               read_done_o,
  output logic          [STAT_COUNTER_W-1:0] read_data_o,
  // status
  output logic                               init_done_o,
  output logic                               overflow_o
);

  `include "mo_assert.svh"

  localparam int unsigned WORD_W = NUM_STAT_COUNTERS * STAT_COUNTER_W;
  localparam int unsigned ADDR_W = (NUM_LLIDS > 1) ? $clog2(NUM_LLIDS) : 1;
  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam int unsigned EVENT_W = $bits(stat_event_t);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SOURCE_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(NUM_LLIDS);
  localparam logic [SOURCE_W-1:0] LAST_SOURCE = SOURCE_W'(NUM_SOURCES - 1);

  `MO_STATIC_ASSERT(NUM_LLIDS >= 2 && NUM_LLIDS <= MAX_LLIDS && NUM_SOURCES >= 1,
                    "mo_statistics: NUM_LLIDS must be 2 to MAX_LLIDS, with at least one source")

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [STAT_COUNTER_W-1:0] counter_t;
  typedef counter_t [NUM_STAT_COUNTERS-1:0] word_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_WAIT,
    READ_DATA,
    READ_DONE
  } read_state_e;

  // Input stage and FIFOs
  logic          [NUM_SOURCES-1:0]                   in_valid_q;
  stat_event_t   [NUM_SOURCES-1:0]                   in_event_q;
  logic          [NUM_SOURCES-1:0]                   push_ready;
  logic          [NUM_SOURCES-1:0]                   pop_valid;
  logic          [NUM_SOURCES-1:0]                   pop_ready;
  stat_event_t   [NUM_SOURCES-1:0]                   pop_event;
  logic          [NUM_SOURCES-1:0][FIFO_COUNT_W-1:0] fifo_count;
  logic          [NUM_SOURCES-1:0]                   lost;
  logic                                              overflow_q;

  // Arbiter
  logic          [   SOURCE_W-1:0]                   last_source_q;
  logic          [   SOURCE_W-1:0]                   grant_source;
  logic                                              grant_valid;

  // RAM port and slots
  logic                                              ram_req;
  logic                                              ram_we;
  addr_t                                             ram_addr;
  word_t                                             ram_wdata;
  word_t                                             ram_rdata;
  logic                                              write_slot_q;

  // Init walk
  logic          [    COUNT_W-1:0]                   walk_count_q;
  logic          [  NUM_LLIDS-1:0]                   cleared_q;
  logic                                              walk_skip;
  logic                                              walk_write;
  logic                                              init_done_q;

  // Update pipeline
  logic                                              event_read;
  stat_event_t                                       event_head;
  logic                                              fetch_valid_q;
  stat_event_t                                       fetch_event_q;
  logic                                              add_valid_q;
  logic                                              add_fresh_q;
  stat_event_t                                       add_event_q;
  word_t                                             add_raw_q;
  word_t                                             add_base;
  word_t                                             add_sum;
  logic                                              write_valid_q;
  addr_t                                             write_addr_q;
  word_t                                             write_word_q;
  logic                                              forward_valid_q;

  // Software read
  read_state_e                                       read_state_q;
  addr_t                                             read_addr_q;
  stat_counter_e                                     read_counter_q;
  logic                                              read_in_range_q;
  logic                                              read_issue;
  counter_t                                          read_data_q;

  // Input stage
  // Events are registered once before their FIFO, which also keeps an event
  // in the first cycle after reset away from the FIFO while it is not ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      for (int unsigned source = 0; source < NUM_SOURCES; source++) begin
        in_valid_q[source] <= stat_valid_i[source] && 32'(stat_i[source].llid) < NUM_LLIDS;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < NUM_SOURCES; source++) begin
      if (stat_valid_i[source]) begin
        in_event_q[source] <= stat_i[source];
      end
    end
  end

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    logic [EVENT_W-1:0] pop_data;

    mo_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(FIFO_DEPTH)
    ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_valid_q[source] && push_ready[source]),
      .push_ready_o(push_ready[source]),
      .push_data_i (in_event_q[source]),
      .pop_valid_o (pop_valid[source]),
      .pop_ready_i (pop_ready[source]),
      .pop_data_o  (pop_data),
      .count_o     (fifo_count[source])
    );

    assign pop_event[source] = stat_event_t'(pop_data);
  end

  assign lost = in_valid_q & ~push_ready;

  // Room for one more event behind the one in the input stage, for a source
  // that waits on it. The other sources never look.
  always_comb begin
    for (int unsigned source = 0; source < NUM_SOURCES; source++) begin
      stat_ready_o[source] = 32'(fifo_count[source]) + 32'(in_valid_q[source]) < FIFO_DEPTH;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= overflow_q || |lost;
    end
  end

  // Round-robin arbiter, starting after the last source served. A waiting
  // source is served only when no other source has an event, because the
  // others have no back-pressure and their FIFOs rely on the full rate.
  logic [NUM_SOURCES-1:0] eligible;

  assign eligible = (|(pop_valid & ~WAITING_SOURCES)) ? (pop_valid & ~WAITING_SOURCES) : pop_valid;

  always_comb begin
    logic [SOURCE_W-1:0] candidate;

    grant_valid  = 1'b0;
    grant_source = '0;
    candidate    = last_source_q;
    for (int unsigned offset = 0; offset < NUM_SOURCES; offset++) begin
      candidate = (candidate == LAST_SOURCE) ? '0 : candidate + 1'b1;
      if (!grant_valid && eligible[candidate]) begin
        grant_valid  = 1'b1;
        grant_source = candidate;
      end
    end
  end

  // Software reads take the read slot ahead of events. They are rare, so the
  // FIFOs absorb the slot they cost, and a read never waits more than one
  // slot pair.
  assign read_issue = read_state_q == READ_WAIT && read_in_range_q && init_done_q &&
      (!write_slot_q || !write_valid_q);
  assign event_read = !write_slot_q && !read_issue && grant_valid;
  assign event_head = pop_event[grant_source];

  always_comb begin
    pop_ready = '0;
    pop_ready[grant_source] = event_read;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_source_q <= LAST_SOURCE;
    end else if (event_read) begin
      last_source_q <= grant_source;
    end
  end

  // Slots alternate every cycle: reads in one, the pipeline write in the other
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= 1'b0;
    end else begin
      write_slot_q <= !write_slot_q;
    end
  end

  // Init walk
  // The walk takes the port only in cycles nobody else uses it and steps over
  // entries an event has already written, so it never zeroes a live counter.
  addr_t walk_addr;

  assign walk_addr = walk_count_q[ADDR_W-1:0];
  assign walk_skip = !init_done_q && cleared_q[walk_addr];
  assign walk_write = !init_done_q && !walk_skip && !(write_slot_q && write_valid_q) && !event_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_count_q <= '0;
      init_done_q  <= 1'b0;
    end else if (walk_skip || walk_write) begin
      walk_count_q <= walk_count_q + 1'b1;
      init_done_q  <= walk_count_q == LAST_COUNT - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_q <= '0;
    end else begin
      if (walk_write) begin
        cleared_q[walk_addr] <= 1'b1;
      end
      if (write_slot_q && write_valid_q) begin
        cleared_q[write_addr_q] <= 1'b1;
      end
    end
  end

  // Update pipeline: read, capture, add, write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      add_valid_q     <= 1'b0;
      write_valid_q   <= 1'b0;
      forward_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= event_read;
      add_valid_q   <= fetch_valid_q;
      write_valid_q <= add_valid_q;
      if (add_valid_q) begin
        forward_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_read) begin
      fetch_event_q <= event_head;
    end
    if (fetch_valid_q) begin
      add_event_q <= fetch_event_q;
      add_raw_q   <= ram_rdata;
      add_fresh_q <= !cleared_q[fetch_event_q.llid[ADDR_W-1:0]];
    end
    if (add_valid_q) begin
      write_addr_q <= add_event_q.llid[ADDR_W-1:0];
      write_word_q <= add_sum;
    end
  end

  // The event ahead writes its word one cycle after this event read the RAM,
  // so a same-LLID event takes that word from the write register instead.
  // The cleared bit is sampled in the cycle after the read and no write falls
  // between the two, so it describes the word that was read. A word not yet
  // cleared holds whatever the RAM powered up with.
  always_comb begin
    if (forward_valid_q && write_addr_q == add_event_q.llid[ADDR_W-1:0]) begin
      add_base = write_word_q;
    end else if (add_fresh_q) begin
      add_base = '0;
    end else begin
      add_base = add_raw_q;
    end
  end

  always_comb begin
    word_t addend;

    addend = '0;
    if (add_event_q.counter == STAT_RX_FRAMES) begin
      addend[STAT_RX_FRAMES] = counter_t'(1);
      addend[STAT_RX_BYTES]  = counter_t'(add_event_q.amount);
    end else begin
      addend[add_event_q.counter] = counter_t'(add_event_q.amount);
    end
    for (int unsigned counter = 0; counter < NUM_STAT_COUNTERS; counter++) begin
      add_sum[counter] = add_base[counter] + addend[counter];
    end
  end

  // Software read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= READ_IDLE;
    end else begin
      case (read_state_q)
        READ_IDLE: begin
          if (read_valid_i && init_done_q) begin
            read_state_q <= READ_WAIT;
          end
        end
        READ_WAIT: begin
          if (!read_in_range_q) begin
            read_state_q <= READ_DONE;
          end else if (read_issue) begin
            read_state_q <= READ_DATA;
          end
        end
        READ_DATA: read_state_q <= READ_DONE;
        READ_DONE: read_state_q <= READ_IDLE;
        default:   read_state_q <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_state_q == READ_IDLE) begin
      read_addr_q     <= read_llid_i[ADDR_W-1:0];
      read_counter_q  <= read_counter_i;
      read_in_range_q <= 32'(read_llid_i) < NUM_LLIDS;
    end
    if (read_state_q == READ_WAIT && !read_in_range_q) begin
      read_data_q <= '0;
    end else if (read_state_q == READ_DATA) begin
      read_data_q <= ram_rdata[read_counter_q];
    end
  end

  assign read_done_o = read_state_q == READ_DONE;
  assign read_data_o = read_data_q;

  // RAM port
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (write_slot_q && write_valid_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = write_addr_q;
      ram_wdata = write_word_q;
    end else if (read_issue) begin
      ram_req  = 1'b1;
      ram_addr = read_addr_q;
    end else if (event_read) begin
      ram_req  = 1'b1;
      ram_addr = event_head.llid[ADDR_W-1:0];
    end else if (walk_write) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = walk_addr;
    end
  end

  mo_ram_sp #(
    .DEPTH(NUM_LLIDS),
    .WIDTH(WORD_W)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  assign init_done_o = init_done_q;
  assign overflow_o  = overflow_q;

  logic unused_count;
  assign unused_count = ^fifo_count;

  // Assertions
  `MO_ASSERT(no_overflow_a, !(|lost))
  `MO_ASSERT(write_in_write_slot_a, write_valid_q |-> write_slot_q)
  `MO_ASSERT(read_in_read_slot_a, event_read |-> !write_slot_q)
  `MO_ASSERT(one_port_user_a, $onehot0({write_slot_q && write_valid_q, read_issue, event_read,
                                        walk_write}))
  `MO_ASSERT(no_read_in_init_a, !init_done_q |-> !read_issue)
  `MO_ASSERT(walk_writes_uncleared_a, walk_write |-> !cleared_q[walk_addr])
  `MO_ASSERT(all_cleared_a, init_done_q |-> &cleared_q)
  `MO_ASSERT(read_request_held_a, read_state_q inside {READ_WAIT, READ_DATA} |-> read_valid_i)
  `MO_ASSERT(grant_is_request_a, event_read |-> pop_valid[grant_source])
  `MO_ASSERT(init_done_sticky_a, init_done_q |=> init_done_q)
  `MO_ASSERT_KNOWN(stat_valid_known_a, stat_valid_i)
  `MO_ASSERT_KNOWN(read_valid_known_a, read_valid_i)
  `MO_ASSERT_KNOWN(read_request_known_a, {read_llid_i, read_counter_i}, read_valid_i)
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source_checks
    `MO_ASSERT(llid_in_range_a, stat_valid_i[source] |-> 32'(stat_i[source].llid) < NUM_LLIDS)
    `MO_ASSERT_KNOWN(event_known_a, stat_i[source], stat_valid_i[source])
  end

  `MO_COVER(forward_c,
            add_valid_q && forward_valid_q && write_addr_q == add_event_q.llid[ADDR_W-1:0])
  `MO_COVER(read_beside_write_c, read_issue && write_slot_q)
  `MO_COVER(read_delays_event_c, read_issue && grant_valid && !write_slot_q)
  `MO_COVER(fresh_event_c, add_valid_q && add_fresh_q)
  `MO_COVER(walk_waits_c, !init_done_q && !walk_skip && !walk_write)
  `MO_COVER(walk_skips_c, walk_skip)

endmodule
