// OFDMA allocator: sits between the DBA and the timeline and packs grants
// into OFDMA frames of 64 subcarrier blocks. A sized grant takes the next
// contiguous block range of the one open frame, and a grant that does not fit
// closes it and asks the timeline for a new frame. Each member's GATE carries
// its block range, the frame's grant time and the wait-time target derived
// from the frame's arrival and the member's RTT.
module mo_ofdma_allocator
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_ofdma_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = MAX_LLIDS
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  time_t                               now_i,
  input  cfg_t                                cfg_i,
  input  epoch_t              [NUM_LLIDS-1:0] epoch_i,
  // grants from the DBA and registration
  input  logic                                grant_valid_i,
  output logic                                grant_ready_o,
  input  grant_req_t                          grant_i,
  input  logic                                ack_grant_valid_i,
  output logic                                ack_grant_ready_o,
  input  grant_req_t                          ack_grant_i,
  // moves and cancels from the GATE builder
  input  logic                                move_valid_i,
  output logic                                move_ready_o,
  input  gate_desc_t                          move_i,
  input  logic                                move_pending_i,
  input  logic                                cancel_valid_i,
  input  cancel_t                             cancel_i,
  output logic                                cancel_refused_o,
  output logic                                stale_cancel_o,
  // RTT look-up
  output logic                                rtt_req_valid_o,
  input  logic                                rtt_req_ready_i,
  output llid_t                               rtt_req_llid_o,
  input  logic                                rtt_rsp_valid_i,
  input  rtt_t                                rtt_rsp_i,
  // frames placed by the timeline
  output logic                                frame_req_valid_o,
  input  logic                                frame_req_ready_i,
  output ofdma_frame_req_t                    frame_req_o,
  input  logic                                frame_placed_valid_i,
  input  ofdma_frame_placed_t                 frame_placed_i,
  // member GATE descriptors to the GATE builder
  output logic                                gate_valid_o,
  input  logic                                gate_ready_i,
  output gate_desc_t                          gate_o,
  output logic                                gate_waiting_o,
  // trimmed bytes back to the DBA
  output logic                                refund_valid_o,
  input  logic                                refund_ready_i,
  output refund_t                             refund_o,
  // frame completions in, member completions out
  input  logic                                monitor_valid_i,
  output logic                                monitor_ready_o,
  input  completion_t                         monitor_i,
  output logic                                completion_valid_o,
  input  logic                                completion_ready_i,
  output completion_t                         completion_o,
  // frame verdicts to the burst monitor
  output logic                                verdict_valid_o,
  output frame_verdict_t                      verdict_o,
  // member results to statistics
  output logic                                stat_valid_o,
  input  logic                                stat_ready_i,
  output stat_event_t                         stat_o,
  // reservation frame members from the timeline's GATEs
  input  logic                                reservation_valid_i,
  output logic                                reservation_ready_o,
  input  reservation_member_t                 reservation_i
);

  `include "mo_assert.svh"

  localparam int unsigned MOVE_EXTRA_TQ = MAX_FRAME_CYCLES / CYCLES_PER_TQ;
  localparam int unsigned SYMBOLS_W = $bits(cfg_i.ofdma_frame_symbols);
  localparam int unsigned SYMBOL_TQ_W = $bits(cfg_i.ofdma_symbol_tq);
  localparam int unsigned FRAME_LENGTH_W = SYMBOLS_W + SYMBOL_TQ_W;
  localparam logic [FRAME_LENGTH_W-1:0] LENGTH_MAX = FRAME_LENGTH_W'({DUR_TQ_W{1'b1}});

  // a is strictly before b, modulo 2^32 TQ
  function automatic logic tq_before(tq_t a, tq_t b);
    tq_t difference;
    difference = a - b;
    return difference[TQ_W-1];
  endfunction

  // Configuration terms
  // Frame lead is disc_rtt_range_tq + 1 + proc_margin_tq + eq_margin_tq +
  // PCS_TX_LATENCY_TQ + gate_lead_tq, one add per register.
  tq_t                       lead_a_q;
  tq_t                       lead_b_q;
  tq_t                       lead_sum_q;
  tq_t                       lead_q;
  tq_t                       lead_move_q;
  logic [FRAME_LENGTH_W-1:0] frame_product_q;
  logic [      DUR_TQ_W-1:0] frame_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_a_q        <= '0;
      lead_b_q        <= '0;
      lead_sum_q      <= '0;
      lead_q          <= '0;
      lead_move_q     <= '0;
      frame_product_q <= '0;
      frame_length_q  <= '0;
    end else begin
      lead_a_q <= TQ_W'(cfg_i.disc_rtt_range_tq) + TQ_W'(cfg_i.proc_margin_tq);
      lead_b_q <= TQ_W'(cfg_i.eq_margin_tq) + TQ_W'(cfg_i.gate_lead_tq);
      lead_sum_q <= lead_a_q + lead_b_q;
      lead_q <= lead_sum_q + 1 + PCS_TX_LATENCY_TQ;
      lead_move_q <= lead_q + MOVE_EXTRA_TQ;
      frame_product_q <= FRAME_LENGTH_W'(cfg_i.ofdma_frame_symbols) *
                         FRAME_LENGTH_W'(cfg_i.ofdma_symbol_tq);
      frame_length_q <= (frame_product_q > LENGTH_MAX) ? '1 : DUR_TQ_W'(frame_product_q);
    end
  end

  // Sizing
  logic         sized_valid;
  logic         sized_ready;
  ofdma_sized_t sized;

  mo_ofdma_sizer u_sizer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg_i),
    .grant_valid_i    (grant_valid_i),
    .grant_ready_o    (grant_ready_o),
    .grant_i          (grant_i),
    .ack_grant_valid_i(ack_grant_valid_i),
    .ack_grant_ready_o(ack_grant_ready_o),
    .ack_grant_i      (ack_grant_i),
    .move_valid_i     (move_valid_i),
    .move_ready_o     (move_ready_o),
    .move_i           (move_i),
    .move_pending_i   (move_pending_i),
    .rtt_req_valid_o  (rtt_req_valid_o),
    .rtt_req_ready_i  (rtt_req_ready_i),
    .rtt_req_llid_o   (rtt_req_llid_o),
    .rtt_rsp_valid_i  (rtt_rsp_valid_i),
    .rtt_rsp_i        (rtt_rsp_i),
    .sized_valid_o    (sized_valid),
    .sized_ready_i    (sized_ready),
    .sized_o          (sized)
  );

  // Member and frame bookkeeping
  logic                member_valid;
  ofdma_member_t       member;
  member_index_t       member_slot;
  generation_t         member_generation;
  logic                member_room;
  logic                frame_take;
  frame_index_t        frame_slot;
  logic                frame_room;
  logic                frame_close;
  ofdma_frame_record_t frame_record;

  mo_ofdma_members #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_members (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .epoch_i            (epoch_i),
    .member_valid_i     (member_valid),
    .member_i           (member),
    .member_slot_o      (member_slot),
    .member_generation_o(member_generation),
    .member_room_o      (member_room),
    .frame_take_i       (frame_take),
    .frame_slot_o       (frame_slot),
    .frame_room_o       (frame_room),
    .frame_close_i      (frame_close),
    .frame_record_i     (frame_record),
    .cancel_valid_i     (cancel_valid_i),
    .cancel_i           (cancel_i),
    .cancel_refused_o   (cancel_refused_o),
    .stale_cancel_o     (stale_cancel_o),
    .monitor_valid_i    (monitor_valid_i),
    .monitor_ready_o    (monitor_ready_o),
    .monitor_i          (monitor_i),
    .completion_valid_o (completion_valid_o),
    .completion_ready_i (completion_ready_i),
    .completion_o       (completion_o),
    .verdict_valid_o    (verdict_valid_o),
    .verdict_o          (verdict_o),
    .stat_valid_o       (stat_valid_o),
    .stat_ready_i       (stat_ready_i),
    .stat_o             (stat_o),
    .reservation_valid_i(reservation_valid_i),
    .reservation_ready_o(reservation_ready_o),
    .reservation_i      (reservation_i)
  );

  // Open frame
  // A frame answered by the timeline is fresh until its first member, the
  // grant that asked for it, joins. That grant joins even if now has passed
  // the close time while the answer was on its way, so a request can never
  // chase new frames for ever.
  logic                               open_q;
  logic                               waiting_q;
  logic                               fresh_q;
  tq_t                                arrival_q;
  tq_t                                close_q;
  tq_t                                close_move_q;
  logic                               closed_q;
  logic                               closed_move_q;
  block_count_t                       next_block_q;
  block_count_t                       count_q;
  member_index_t                      first_q;
  logic                               request_valid_q;
  ofdma_frame_req_t                   request_q;

  logic                               past_close;
  logic                               same_frame;
  logic                               room;
  logic                               fits;
  logic                               refund_free;
  logic                               out_free;
  logic                               allocate;
  logic                               time_close;
  logic                               need_frame;
  logic                               request_frame;
  logic             [BLOCK_COUNT_W:0] end_block;

  assign end_block          = {1'b0, next_block_q} + {1'b0, sized.blocks};
  assign past_close         = sized.moved ? closed_move_q : closed_q;
  assign same_frame         = sized.moved && sized.moved_from == arrival_q;
  assign room               = end_block <= (BLOCK_COUNT_W + 1)'(NUM_BLOCKS);
  assign fits               = open_q && (fresh_q || (!past_close && room && !same_frame));
  assign refund_free        = !sized.trimmed || !refund_valid_o || refund_ready_i;
  assign out_free           = !gate_valid_o || gate_ready_i;
  assign allocate           = sized_valid && fits && member_room && refund_free && out_free;
  assign sized_ready        = allocate;

  assign time_close         = open_q && !fresh_q && closed_q;
  assign need_frame         = sized_valid && !fits;
  assign frame_close        = time_close || (open_q && need_frame);
  assign request_frame      = !open_q && !waiting_q && sized_valid && frame_room;
  assign frame_take         = request_frame;

  assign frame_record.first = first_q;
  assign frame_record.count = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q          <= 1'b0;
      waiting_q       <= 1'b0;
      fresh_q         <= 1'b0;
      arrival_q       <= '0;
      close_q         <= '0;
      close_move_q    <= '0;
      closed_q        <= 1'b0;
      closed_move_q   <= 1'b0;
      next_block_q    <= '0;
      count_q         <= '0;
      first_q         <= '0;
      request_valid_q <= 1'b0;
      request_q       <= '0;
    end else begin
      closed_q      <= !tq_before(now_i.tq, close_q);
      closed_move_q <= !tq_before(now_i.tq, close_move_q);

      if (frame_close) begin
        open_q <= 1'b0;
      end

      if (request_frame) begin
        waiting_q           <= 1'b1;
        request_valid_q     <= 1'b1;
        request_q.frame     <= frame_slot;
        request_q.length_tq <= frame_length_q;
        request_q.moved     <= sized.moved;
      end else if (frame_req_ready_i) begin
        request_valid_q <= 1'b0;
      end

      if (frame_placed_valid_i) begin
        open_q       <= 1'b1;
        waiting_q    <= 1'b0;
        fresh_q      <= 1'b1;
        arrival_q    <= frame_placed_i.arrival.tq;
        close_q      <= frame_placed_i.arrival.tq - lead_q;
        close_move_q <= frame_placed_i.arrival.tq - lead_move_q;
        next_block_q <= '0;
        count_q      <= '0;
        first_q      <= member_slot;
      end else if (allocate) begin
        fresh_q      <= 1'b0;
        next_block_q <= block_count_t'(end_block);
        count_q      <= count_q + 1'b1;
      end
    end
  end

  assign frame_req_valid_o = request_valid_q;
  assign frame_req_o       = request_q;

  // Member in the RAM, the word its completion is built from
  assign member_valid      = allocate;
  assign member.kind       = sized.grant.kind;
  assign member.llid       = sized.grant.llid;
  assign member.epoch      = sized.grant.epoch;
  assign member.tag        = sized.grant.tag;

  // GATE descriptor
  // The target S is the frame's arrival less the RTT rounded to the nearest
  // TQ, and the latest egress is S less the processing and equalization
  // margins and the PCS latency. Both offsets come ready from the sizer.
  logic       out_valid_q;
  gate_desc_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (allocate) begin
      out_valid_q <= 1'b1;
    end else if (gate_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      out_q.kind             <= sized.grant.kind;
      out_q.llid             <= sized.grant.llid;
      out_q.epoch            <= sized.grant.epoch;
      out_q.tag              <= sized.grant.tag;
      out_q.bitmap           <= sized.grant.bitmap;
      out_q.force_report     <= sized.grant.force_report;
      out_q.lengths          <= sized.grant.lengths;
      out_q.total_bytes      <= sized.grant.total_bytes;
      out_q.start_tq         <= arrival_q - TQ_W'(sized.start_offset);
      out_q.length_tq        <= frame_length_q;
      out_q.arrival          <= tq_to_time(arrival_q);
      out_q.latest_egress_tq <= arrival_q - TQ_W'(sized.egress_offset);
      out_q.expect_index     <= exp_index_t'(member_slot);
      out_q.generation       <= member_generation;
      out_q.moved            <= sized.moved;
      out_q.block_first      <= BLOCK_W'(next_block_q);
      out_q.block_last       <= BLOCK_W'(end_block - 1'b1);
    end
  end

  assign gate_valid_o   = out_valid_q;
  assign gate_o         = out_q;
  assign gate_waiting_o = out_valid_q;

  // Refund of a trimmed grant, sent with its member
  logic    refund_valid_q;
  refund_t refund_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refund_valid_q <= 1'b0;
      refund_q       <= '0;
    end else if (allocate && sized.trimmed) begin
      refund_valid_q <= 1'b1;
      refund_q.llid  <= sized.grant.llid;
      refund_q.epoch <= sized.grant.epoch;
      refund_q.bytes <= sized.refund_bytes;
    end else if (refund_ready_i) begin
      refund_valid_q <= 1'b0;
    end
  end

  assign refund_valid_o = refund_valid_q;
  assign refund_o       = refund_q;

  // Assertions
  logic unused_inputs;

  assign unused_inputs = ^{now_i.phase, frame_placed_i.frame, frame_placed_i.arrival.phase};

  `MO_ASSERT_KNOWN(now_known_a, now_i)
  `MO_ASSERT_KNOWN(frame_ready_known_a, frame_req_ready_i)
  `MO_ASSERT_KNOWN(placed_valid_known_a, frame_placed_valid_i)
  `MO_ASSERT_KNOWN(placed_known_a, frame_placed_i, frame_placed_valid_i)
  `MO_ASSERT_KNOWN(output_ready_known_a, {gate_ready_i, refund_ready_i, completion_ready_i})
  `MO_ASSERT_HANDSHAKE(frame_handshake_a, frame_req_valid_o, frame_req_ready_i, frame_req_o)
  `MO_ASSERT_HANDSHAKE(gate_handshake_a, gate_valid_o, gate_ready_i, gate_o)
  `MO_ASSERT_HANDSHAKE(refund_handshake_a, refund_valid_o, refund_ready_i, refund_o)
  `MO_ASSERT(placed_after_request_a, frame_placed_valid_i |-> waiting_q && !request_valid_q)
  `MO_ASSERT(placed_frame_a, frame_placed_valid_i |-> frame_placed_i.frame == request_q.frame)
  `MO_ASSERT(placed_on_tq_a, frame_placed_valid_i |-> frame_placed_i.arrival.phase == '0)
  `MO_ASSERT(one_frame_a, !(open_q && waiting_q))
  `MO_ASSERT(no_close_while_fresh_a, open_q && fresh_q |-> !frame_close)
  `MO_ASSERT(fresh_fits_a, open_q && fresh_q |-> next_block_q == '0 && count_q == '0)
  `MO_ASSERT(blocks_in_frame_a, allocate |-> room && sized.blocks != '0)
  `MO_ASSERT(blocks_contiguous_a, allocate |-> first_q + MEMBER_INDEX_W'(count_q) == member_slot)
  `MO_ASSERT(no_allocate_on_answer_a, frame_placed_valid_i |-> !allocate)
  `MO_ASSERT(close_or_allocate_a, !(allocate && frame_close))
  `MO_COVER(closed_by_time_c, time_close)
  `MO_COVER(closed_by_room_c, open_q && need_frame && !past_close && !room)
  `MO_COVER(move_left_frame_c, open_q && need_frame && same_frame)
  `MO_COVER(refund_wait_c, sized_valid && fits && sized.trimmed && !refund_free)
  `MO_COVER(frame_wait_c, sized_valid && !open_q && !waiting_q && !frame_room)

endmodule
