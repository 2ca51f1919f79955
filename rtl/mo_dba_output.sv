// DBA output stage: the strict-priority split of a grant's bytes over the
// reported queues, and the queue of split grants to the timeline. The split
// runs in the write cycle and its result goes straight into the free entry at
// the tail, which is counted in the next cycle only if the grant still stands.
// Entries keep no bitmap, because the bitmap is rebuilt from the lengths at
// the head.
module mo_dba_output
  import mo_pkg::*;
  import mo_dba_pkg::*;
#(
  parameter int unsigned DEPTH = 8
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // write cycle: the grant, the reported queues and their running sums
  input  logic                              write_i,
  input  grant_head_t                       head_i,
  input  qlens_t                            lengths_i,
  input  prefixes_t                         prefix_i,
  // next cycle: the grant stands and is counted
  input  logic                              commit_i,
  // to the timeline
  output logic                              pop_valid_o,
  input  logic                              pop_ready_i,
  output grant_req_t                        grant_o,
  output logic        [$clog2(DEPTH+1)-1:0] count_o
);

  `include "mo_assert.svh"

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  `MO_STATIC_ASSERT(SPLIT_PREFIXES + 1 == NUM_QUEUES && DEPTH >= 2,
                    "mo_dba_output: one running sum for each queue after the first")

  typedef struct packed {
    grant_head_t head;
    qlens_t      lengths;
  } entry_t;

  bytes_t [NUM_QUEUES-1:0] start;
  logic   [NUM_QUEUES-1:0] reached;
  logic   [NUM_QUEUES-1:0] passed;
  bytes_t                  cut_start;
  qlen_t                   cut;
  qlens_t                  lengths;

  entry_t [     DEPTH-1:0] data_q;
  entry_t                  head;
  logic   [     PTR_W-1:0] write_ptr_q;
  logic   [     PTR_W-1:0] read_ptr_q;
  logic   [   COUNT_W-1:0] count_q;
  logic   [   COUNT_W-1:0] count_d;
  logic                    pop_valid_q;
  logic                    pop;
  logic                    written_q;

  // Split
  // Queue n starts at the sum of the queues ahead of it. A grant never
  // exceeds the request, so the queues it passes get their whole report, the
  // one it ends in gets the rest and the others nothing. One compare per
  // start and one subtract for the queue that is cut cover every queue.
  assign start = {prefix_i, BYTES_W'(0)};

  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      reached[queue] = head_i.total_bytes >= start[queue];
    end
  end

  assign passed = {1'b0, reached[NUM_QUEUES-1:1]};

  always_comb begin
    cut_start = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (reached[queue]) begin
        cut_start = start[queue];
      end
    end
  end

  assign cut = qlen_t'(head_i.total_bytes - cut_start);

  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (passed[queue]) begin
        lengths[queue] = lengths_i[queue];
      end else if (reached[queue]) begin
        lengths[queue] = cut;
      end else begin
        lengths[queue] = '0;
      end
    end
  end

  // Queue
  // A grant withdrawn in its write cycle is not counted, and the next write
  // takes its entry again.
  assign pop = pop_valid_q && pop_ready_i;

  always_comb begin
    count_d = count_q;
    if (commit_i && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !commit_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      pop_valid_q <= 1'b0;
      written_q   <= 1'b0;
    end else begin
      if (commit_i) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      count_q     <= count_d;
      pop_valid_q <= count_d != '0;
      written_q   <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      data_q[write_ptr_q] <= '{head: head_i, lengths: lengths};
    end
  end

  // Head, with its bitmap
  assign head = data_q[read_ptr_q];

  always_comb begin
    grant_o              = '0;
    grant_o.kind         = head.head.kind;
    grant_o.llid         = head.head.llid;
    grant_o.epoch        = head.head.epoch;
    grant_o.tag          = head.head.tag;
    grant_o.force_report = head.head.force_report;
    grant_o.lengths      = head.lengths;
    grant_o.total_bytes  = head.head.total_bytes;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      grant_o.bitmap[queue] = head.lengths[queue] != '0;
    end
  end

  assign pop_valid_o = pop_valid_q;
  assign count_o     = count_q;

  // Assertions
  `MO_ASSERT_KNOWN(write_known_a, write_i)
  `MO_ASSERT_KNOWN(commit_known_a, commit_i)
  `MO_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i)
  `MO_ASSERT_KNOWN(entry_known_a, {head_i, lengths_i, prefix_i}, write_i)
  `MO_ASSERT_HANDSHAKE(pop_handshake_a, pop_valid_o, pop_ready_i, grant_o)
  `MO_ASSERT(write_has_room_a, write_i |-> count_q != FULL_COUNT)
  `MO_ASSERT(commit_after_write_a, commit_i |-> written_q)
  `MO_ASSERT(no_overflow_a, commit_i |-> count_q != FULL_COUNT)
  `MO_ASSERT(no_underflow_a, pop |-> count_q != '0)
  `MO_ASSERT(valid_not_empty_a, pop_valid_q == (count_q != '0))
  `MO_ASSERT(
    split_covers_total_a,
    write_i && head_i.total_bytes != '0 |-> head_i.total_bytes <= start[NUM_QUEUES-1] + bytes_t'(lengths_i[NUM_QUEUES-1]))
  if (2 ** COUNT_W != DEPTH + 1) begin : g_count_range
    `MO_ASSERT(count_range_a, count_q <= FULL_COUNT)
  end
  if (DEPTH != 2 ** PTR_W) begin : g_pointer_range
    `MO_ASSERT(pointers_in_range_a, write_ptr_q <= LAST_PTR && read_ptr_q <= LAST_PTR)
  end

  `MO_COVER(full_c, count_q == FULL_COUNT)
  `MO_COVER(commit_and_pop_c, commit_i && pop)
  `MO_COVER(withdrawn_c, written_q && !commit_i)

endmodule
