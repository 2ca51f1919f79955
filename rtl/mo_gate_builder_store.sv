// GATE queues of the builder. The immediate and small queues keep what
// selection reads in flop FIFOs and the rest of each GATE in a payload RAM,
// in a row that follows the entry's queue position, and the RAM is read only
// when the builder asks, for a frame or a move. The timed queue keeps fixed
// GATEs whole in a RAM of its own, with their release time worked out here.
module mo_gate_builder_store
  import mo_pkg::*;
  import mo_gate_builder_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_TDMA
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  tq_t                                 release_lead_i,
  // pushes, the timeline's GATE or a member GATE
  input  logic          [NUM_GATE_QUEUES-1:0] push_i,
  output logic          [NUM_GATE_QUEUES-1:0] push_ready_o,
  input  logic                                member_push_i,
  input  gate_desc_t                          gate_i,
  input  gate_desc_t                          member_i,
  // queue heads
  output logic          [NUM_GATE_QUEUES-1:0] head_valid_o,
  input  logic          [NUM_GATE_QUEUES-1:0] pop_i,
  output gate_check_t   [NUM_GATE_QUEUES-1:0] head_o,
  output slot_t         [NUM_GATE_QUEUES-1:0] head_slot_o,
  output time_t                               timed_release_o,
  output gate_payload_t                       timed_payload_o,
  // payload reads, in cycles without a push into the immediate or small queue
  input  logic                                read_i,
  input  slot_t                               read_slot_i,
  output gate_payload_t                       read_data_o
);

  `include "mo_assert.svh"

  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;
  localparam slot_t SMALL_BASE = SLOT_W'(IMMEDIATE_DEPTH);
  localparam int unsigned CHECK_W = $bits(gate_check_t) - (OFDMA ? 0 : TQ_W);

  // Fixed GATE as the timed queue keeps it. The kind is implied, and the tag,
  // bytes and arrival are left out because a fixed GATE never moves. Blocks
  // are kept only in the OFDMA build, which sends them.
  typedef struct packed {
    llid_t               llid;
    epoch_t              epoch;
    qmask_t              bitmap;
    qmask_t              force_report;
    qlens_t              lengths;
    tq_t                 start_tq;
    logic [DUR_TQ_W-1:0] length_tq;
    time_t               release_time;
    tq_t                 latest_egress_tq;
    exp_index_t          expect_index;
    logic [BLOCK_W-1:0]  block_first;
    logic [BLOCK_W-1:0]  block_last;
  } timed_gate_t;

  localparam int unsigned TIMED_BLOCKS_W = 2 * BLOCK_W;
  localparam int unsigned TIMED_W = $bits(timed_gate_t) - (OFDMA ? 0 : TIMED_BLOCKS_W);

  function automatic int unsigned queue_depth(queue_e queue);
    return (queue == QUEUE_IMMEDIATE) ? IMMEDIATE_DEPTH : SMALL_DEPTH;
  endfunction

  // Incoming GATE split for the flop queues and the payload store
  gate_desc_t    incoming;
  gate_check_t   incoming_check;
  gate_payload_t incoming_payload;
  slot_t         write_slot       [NUM_GATE_QUEUES];

  assign incoming = member_push_i ? member_i : gate_i;

  always_comb begin
    incoming_check.kind             = incoming.kind;
    incoming_check.llid             = incoming.llid;
    incoming_check.epoch            = incoming.epoch;
    incoming_check.latest_egress_tq = incoming.latest_egress_tq;
    incoming_check.expect_index     = incoming.expect_index;
    incoming_check.generation       = incoming.generation;
    incoming_check.moved            = incoming.moved;
    incoming_check.start_tq         = incoming.start_tq;

    incoming_payload.tag            = incoming.tag;
    incoming_payload.bitmap         = incoming.bitmap;
    incoming_payload.force_report   = incoming.force_report;
    incoming_payload.lengths        = incoming.lengths;
    incoming_payload.total_bytes    = incoming.total_bytes;
    incoming_payload.start_tq       = incoming.start_tq;
    incoming_payload.length_tq      = incoming.length_tq;
    incoming_payload.arrival        = incoming.arrival;
    incoming_payload.block_first    = incoming.block_first;
    incoming_payload.block_last     = incoming.block_last;
  end

  if (!OFDMA) begin : g_no_wait_target
    logic unused_incoming_start;
    assign unused_incoming_start = ^incoming_check.start_tq;
  end

  // Fixed GATE in and out of its compact form
  timed_gate_t               timed_in;
  timed_gate_t               timed_head;
  logic        [TIMED_W-1:0] timed_head_bits;
  gate_check_t               timed_check;

  always_comb begin
    timed_in.llid               = gate_i.llid;
    timed_in.epoch              = gate_i.epoch;
    timed_in.bitmap             = gate_i.bitmap;
    timed_in.force_report       = gate_i.force_report;
    timed_in.lengths            = gate_i.lengths;
    timed_in.start_tq           = gate_i.start_tq;
    timed_in.length_tq          = gate_i.length_tq;
    timed_in.release_time.tq    = gate_i.arrival.tq - release_lead_i;
    timed_in.release_time.phase = gate_i.arrival.phase;
    timed_in.latest_egress_tq   = gate_i.latest_egress_tq;
    timed_in.expect_index       = gate_i.expect_index;
    timed_in.block_first        = gate_i.block_first;
    timed_in.block_last         = gate_i.block_last;
  end

  always_comb begin
    timed_head = '0;
    timed_head[$bits(timed_gate_t)-1-:TIMED_W] = timed_head_bits;
  end

  always_comb begin
    timed_check                  = '0;
    timed_check.kind             = GRANT_FIXED;
    timed_check.llid             = timed_head.llid;
    timed_check.epoch            = timed_head.epoch;
    timed_check.latest_egress_tq = timed_head.latest_egress_tq;
    timed_check.expect_index     = timed_head.expect_index;
    if (OFDMA) begin
      timed_check.start_tq = timed_head.start_tq;
    end

    timed_payload_o              = '0;
    timed_payload_o.bitmap       = timed_head.bitmap;
    timed_payload_o.force_report = timed_head.force_report;
    timed_payload_o.lengths      = timed_head.lengths;
    timed_payload_o.start_tq     = timed_head.start_tq;
    timed_payload_o.length_tq    = timed_head.length_tq;
    timed_payload_o.block_first  = timed_head.block_first;
    timed_payload_o.block_last   = timed_head.block_last;
  end

  assign timed_release_o = timed_head.release_time;

  // Queues
  for (genvar queue = 0; queue < NUM_GATE_QUEUES; queue++) begin : g_gate_queue
    if (queue_e'(queue) == QUEUE_TIMED) begin : g_timed
      assign head_o[queue] = timed_check;
      assign head_slot_o[queue] = '0;
      assign write_slot[queue] = '0;

      mo_gate_builder_timed #(
        .WIDTH(TIMED_W),
        .DEPTH(TIMED_DEPTH)
      ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_i[queue]),
        .push_ready_o(push_ready_o[queue]),
        .push_data_i (timed_in[$bits(timed_gate_t)-1-:TIMED_W]),
        .pop_valid_o (head_valid_o[queue]),
        .pop_ready_i (pop_i[queue]),
        .pop_data_o  (timed_head_bits)
      );

      if (!OFDMA) begin : g_no_blocks
        logic unused_blocks;
        assign unused_blocks = ^timed_in[TIMED_BLOCKS_W-1:0];
      end
    end else begin : g_flops
      localparam int unsigned DEPTH = queue_depth(queue_e'(queue));
      localparam int unsigned INDEX_W = $clog2(DEPTH);
      localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
      localparam slot_t BASE = (queue_e'(queue) == QUEUE_SMALL) ? SMALL_BASE : '0;

      logic [COUNT_W-1:0] count;
      logic [CHECK_W-1:0] head_bits;
      logic [INDEX_W-1:0] write_index_q;
      logic [INDEX_W-1:0] read_index_q;
      logic [INDEX_W-1:0] stored;

      mo_fifo #(
        .WIDTH(CHECK_W),
        .DEPTH(DEPTH)
      ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_i[queue]),
        .push_ready_o(push_ready_o[queue]),
        .push_data_i (incoming_check[$bits(gate_check_t)-1-:CHECK_W]),
        .pop_valid_o (head_valid_o[queue]),
        .pop_ready_i (pop_i[queue]),
        .pop_data_o  (head_bits),
        .count_o     (count)
      );

      always_comb begin
        head_o[queue] = '0;
        head_o[queue][$bits(gate_check_t)-1-:CHECK_W] = head_bits;
      end

      // Payload rows follow the queue's own order
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_index_q <= '0;
          read_index_q  <= '0;
        end else begin
          if (push_i[queue]) begin
            write_index_q <= write_index_q + 1'b1;
          end
          if (pop_i[queue] && head_valid_o[queue]) begin
            read_index_q <= read_index_q + 1'b1;
          end
        end
      end

      assign head_slot_o[queue] = BASE + SLOT_W'(read_index_q);
      assign write_slot[queue]  = BASE + SLOT_W'(write_index_q);

      // The row indices wrap with the queue, whose depth is a power of two
      `MO_STATIC_ASSERT(DEPTH == 2 ** INDEX_W, "builder flop queues need a power-of-two depth")
      assign stored = write_index_q - read_index_q;
      `MO_ASSERT(rows_follow_queue_a, count == COUNT_W'(stored) || count == COUNT_W'(DEPTH))
      `MO_ASSERT(pushed_with_room_a, push_i[queue] |-> push_ready_o[queue])
    end
  end

  // Payload store
  logic  write;
  slot_t address;

  assign write = push_i[QUEUE_IMMEDIATE] || push_i[QUEUE_SMALL];

  always_comb begin
    if (read_i) begin
      address = read_slot_i;
    end else if (push_i[QUEUE_SMALL]) begin
      address = write_slot[QUEUE_SMALL];
    end else begin
      address = write_slot[QUEUE_IMMEDIATE];
    end
  end

  mo_ram_sp #(
    .DEPTH(IMMEDIATE_DEPTH + SMALL_DEPTH),
    .WIDTH($bits(gate_payload_t))
  ) u_payload (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (write || read_i),
    .we_i   (write),
    .addr_i (address),
    .wdata_i(incoming_payload),
    .rdata_o(read_data_o)
  );

  // Assertions
  `MO_ASSERT(one_access_a, !(write && read_i))
  `MO_ASSERT(one_store_push_a, !(push_i[QUEUE_IMMEDIATE] && push_i[QUEUE_SMALL]))

endmodule
