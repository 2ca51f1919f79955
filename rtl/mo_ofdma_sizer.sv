// Front end of the OFDMA allocator: takes moves, DBA grants and REGISTER_ACK
// grants in that order, looks up the RTT and counts the blocks a grant needs.
// After the look-up a request runs through a fixed-latency pipeline, so entry
// is gated by credits for the output FIFO. A grant over 64 blocks is cut to
// what 64 blocks hold, queue 0 kept first, and the rest is marked for refund.
module mo_ofdma_sizer
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_ofdma_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  cfg_t         cfg_i,
  // requests
  input  logic         grant_valid_i,
  output logic         grant_ready_o,
  input  grant_req_t   grant_i,
  input  logic         ack_grant_valid_i,
  output logic         ack_grant_ready_o,
  input  grant_req_t   ack_grant_i,
  input  logic         move_valid_i,
  output logic         move_ready_o,
  input  gate_desc_t   move_i,
  input  logic         move_pending_i,
  // RTT look-up
  output logic         rtt_req_valid_o,
  input  logic         rtt_req_ready_i,
  output llid_t        rtt_req_llid_o,
  input  logic         rtt_rsp_valid_i,
  input  rtt_t         rtt_rsp_i,
  // sized requests
  output logic         sized_valid_o,
  input  logic         sized_ready_i,
  output ofdma_sized_t sized_o
);

  `include "mo_assert.svh"

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WIRE_BYTES_W = BYTES_W + 1;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned WIRE_HIGH_W = WIRE_BYTES_W - HALF_W;
  localparam int unsigned RECIP_W = $bits(cfg_i.ofdma_block_recip);
  localparam int unsigned LOW_W = HALF_W + RECIP_W;
  localparam int unsigned HIGH_W = WIRE_HIGH_W + RECIP_W;
  localparam int unsigned RAW_BLOCKS_W = HIGH_W + 1;
  localparam int unsigned KEPT_W = BYTES_W + 2;
  localparam int unsigned EXCESS_W = KEPT_W + 1;
  localparam logic [RAW_BLOCKS_W-1:0] FULL_FRAME = RAW_BLOCKS_W'(NUM_BLOCKS);

  // Configuration terms
  logic                accepting_q;
  logic [OFFSET_W-1:0] egress_margin_a_q;
  logic [OFFSET_W-1:0] egress_margin_q;
  logic [  KEPT_W-1:0] frame_bytes_q;
  logic [  KEPT_W-1:0] kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepting_q       <= 1'b0;
      egress_margin_a_q <= '0;
      egress_margin_q   <= '0;
      frame_bytes_q     <= '0;
      kept_q            <= '0;
    end else begin
      accepting_q       <= 1'b1;
      egress_margin_a_q <= OFFSET_W'(cfg_i.proc_margin_tq) + OFFSET_W'(cfg_i.eq_margin_tq);
      egress_margin_q   <= egress_margin_a_q + OFFSET_W'(PCS_TX_LATENCY_TQ);
      frame_bytes_q     <= KEPT_W'(cfg_i.ofdma_block_bytes) * KEPT_W'(NUM_BLOCKS);
      // 64 blocks that cannot even hold the REPORT keep nothing
      if (frame_bytes_q > KEPT_W'(REPORT_WIRE_BYTES)) begin
        kept_q <= frame_bytes_q - KEPT_W'(REPORT_WIRE_BYTES);
      end else begin
        kept_q <= '0;
      end
    end
  end

  // Input arbitration
  logic       s1_valid_q;
  logic       input_free;
  logic       move_first;
  logic       take_move;
  logic       take_grant;
  logic       take_ack;
  logic       take_any;
  grant_req_t taken_grant;

  assign input_free        = accepting_q && !s1_valid_q;
  assign move_first        = move_valid_i || move_pending_i;

  assign move_ready_o      = input_free;
  assign grant_ready_o     = input_free && !move_first;
  assign ack_grant_ready_o = input_free && !move_first && !grant_valid_i;

  assign take_move         = move_valid_i && move_ready_o;
  assign take_grant        = grant_valid_i && grant_ready_o;
  assign take_ack          = ack_grant_valid_i && ack_grant_ready_o;
  assign take_any          = take_move || take_grant || take_ack;

  always_comb begin
    if (move_valid_i) begin
      taken_grant.kind         = move_i.kind;
      taken_grant.llid         = move_i.llid;
      taken_grant.epoch        = move_i.epoch;
      taken_grant.tag          = move_i.tag;
      taken_grant.bitmap       = move_i.bitmap;
      taken_grant.force_report = move_i.force_report;
      taken_grant.lengths      = move_i.lengths;
      taken_grant.total_bytes  = move_i.total_bytes;
    end else if (grant_valid_i) begin
      taken_grant = grant_i;
    end else begin
      taken_grant = ack_grant_i;
    end
  end

  // Stage 1, RTT look-up
  // The look-up is offered only with a credit in hand, so the request can
  // enter the fixed pipeline in the cycle the look-up is taken.
  grant_req_t                    s1_grant_q;
  logic                          s1_moved_q;
  tq_t                           s1_moved_from_q;
  logic       [WIRE_BYTES_W-1:0] s1_wire_bytes_q;
  logic       [    CREDIT_W-1:0] used_q;
  logic                          credit;
  logic                          s1_go;
  logic                          pop;

  assign credit          = used_q != CREDIT_W'(FIFO_DEPTH);
  assign rtt_req_valid_o = s1_valid_q && credit;
  assign rtt_req_llid_o  = s1_grant_q.llid;
  assign s1_go           = rtt_req_valid_o && rtt_req_ready_i;
  assign pop             = sized_valid_o && sized_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      used_q     <= '0;
    end else begin
      if (take_any) begin
        s1_valid_q <= 1'b1;
      end else if (s1_go) begin
        s1_valid_q <= 1'b0;
      end

      if (s1_go && !pop) begin
        used_q <= used_q + 1'b1;
      end else if (pop && !s1_go) begin
        used_q <= used_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_any) begin
      s1_grant_q      <= taken_grant;
      s1_moved_q      <= move_valid_i;
      s1_moved_from_q <= move_i.arrival.tq;
      s1_wire_bytes_q <= WIRE_BYTES_W'(taken_grant.total_bytes) + WIRE_BYTES_W'(REPORT_WIRE_BYTES);
    end
  end

  // Stages 2 and 3, wire bytes times the block reciprocal
  // Rounding the low product up at bit 16 makes the sum the ceiling of the
  // whole product over 2^16.
  logic                          s2_valid_q;
  grant_req_t                    s2_grant_q;
  logic                          s2_moved_q;
  tq_t                           s2_moved_from_q;
  logic       [       LOW_W-1:0] s2_low_q;
  logic       [      HIGH_W-1:0] s2_high_q;
  logic                          s3_valid_q;
  grant_req_t                    s3_grant_q;
  logic                          s3_moved_q;
  tq_t                           s3_moved_from_q;
  logic       [RAW_BLOCKS_W-1:0] s3_blocks_q;
  logic       [    EXCESS_W-1:0] s3_excess_q;
  logic                          s3_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_go;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_go) begin
      s2_grant_q      <= s1_grant_q;
      s2_moved_q      <= s1_moved_q;
      s2_moved_from_q <= s1_moved_from_q;
      s2_low_q        <= s1_wire_bytes_q[HALF_W-1:0] * cfg_i.ofdma_block_recip;
      s2_high_q       <= s1_wire_bytes_q[WIRE_BYTES_W-1:HALF_W] * cfg_i.ofdma_block_recip;
    end

    if (s2_valid_q) begin
      s3_grant_q <= s2_grant_q;
      s3_moved_q <= s2_moved_q;
      s3_moved_from_q <= s2_moved_from_q;
      s3_blocks_q     <= RAW_BLOCKS_W'(s2_high_q) + RAW_BLOCKS_W'(s2_low_q[LOW_W-1:HALF_W]) +
                         RAW_BLOCKS_W'(s2_low_q[HALF_W-1:0] != '0);
      s3_excess_q <= EXCESS_W'(s2_grant_q.total_bytes) - EXCESS_W'(kept_q);
    end
  end

  // Stages 4 to 6, the cut over the queues and the offsets from the RTT
  // The split keeps queue 0 first, so the lowest-priority queues lose first.
  // The cut takes three register steps, which set the latency from here to
  // the output FIFO.
  // The RTT response comes in stage 3's cycle, exactly two cycles after the
  // look-up was taken.
  localparam int unsigned SPLIT_STEPS = 3;

  logic         s3_cut_valid;
  grant_req_t   s3_cut_request;
  logic         cut_valid;
  grant_req_t   cut_grant;
  ofdma_sized_t side_q         [SPLIT_STEPS];
  logic         side_valid_q   [SPLIT_STEPS];
  logic         round_up_q;

  assign s3_over      = s3_blocks_q > FULL_FRAME;
  assign s3_cut_valid = s3_valid_q && s3_over;

  always_comb begin
    s3_cut_request             = s3_grant_q;
    s3_cut_request.total_bytes = bytes_t'(kept_q);
  end

  // Running sums of the queues for the one-stage split. They are taken from
  // stage 2, so they come out of the sum tree in the cycle the cut request has
  // been held for two steps.
  mo_dba_pkg::prefixes_t     cut_prefix;
  bytes_t                    cut_sum_total;
  bytes_t                    cut_sum_window;
  bytes_t                    cut_sum_minimum;
  logic         [QLEN_W-1:0] cut_sum_unused;
  logic         [       1:0] cut_hold_valid_q;
  grant_req_t   [       1:0] cut_hold_q;

  mo_dba_request u_cut_sums (
    .clk_i         (clk_i),
    .lengths_i     (s2_grant_q.lengths),
    .window_i      ('0),
    .minimum_i     ('0),
    .total_o       (cut_sum_total),
    .prefix_o      (cut_prefix),
    .window_part_o (cut_sum_window),
    .minimum_part_o(cut_sum_minimum),
    .unused_o      (cut_sum_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_hold_valid_q <= '0;
    end else begin
      cut_hold_valid_q <= {cut_hold_valid_q[0], s3_cut_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_cut_valid) begin
      cut_hold_q[0] <= s3_cut_request;
    end
    if (cut_hold_valid_q[0]) begin
      cut_hold_q[1] <= cut_hold_q[0];
    end
  end

  mo_dba_split u_cut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (cut_hold_valid_q[1]),
    .request_i(cut_hold_q[1]),
    .prefix_i (cut_prefix),
    .valid_o  (cut_valid),
    .grant_o  (cut_grant)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int step = 0; step < SPLIT_STEPS; step++) begin
        side_valid_q[step] <= 1'b0;
      end
    end else begin
      side_valid_q[0] <= s3_valid_q;
      for (int step = 1; step < SPLIT_STEPS; step++) begin
        side_valid_q[step] <= side_valid_q[step-1];
      end
    end
  end

  // An RTT phase of 3 or 4 cycles is nearer the next TQ, so the start is
  // rounded one TQ earlier
  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      side_q[0].grant         <= s3_grant_q;
      side_q[0].blocks        <= s3_over ? block_count_t'(NUM_BLOCKS) : block_count_t'(s3_blocks_q);
      side_q[0].trimmed       <= s3_over && !s3_excess_q[EXCESS_W-1] && s3_excess_q != '0;
      side_q[0].refund_bytes  <= bytes_t'(s3_excess_q);
      side_q[0].moved         <= s3_moved_q;
      side_q[0].moved_from    <= s3_moved_from_q;
      side_q[0].start_offset  <= OFFSET_W'(rtt_rsp_i.tq);
      side_q[0].egress_offset <= '0;
      round_up_q              <= rtt_rsp_i.phase >= 3'd3;
    end

    if (side_valid_q[0]) begin
      side_q[1]              <= side_q[0];
      side_q[1].start_offset <= side_q[0].start_offset + OFFSET_W'(round_up_q);
    end

    if (side_valid_q[1]) begin
      side_q[2]               <= side_q[1];
      side_q[2].egress_offset <= side_q[1].start_offset + egress_margin_q;
    end
  end

  // Output FIFO
  ofdma_sized_t                push_data;
  logic                        push_ready;
  logic         [CREDIT_W-1:0] fifo_count;

  always_comb begin
    push_data = side_q[SPLIT_STEPS-1];
    if (cut_valid) begin
      push_data.grant = cut_grant;
    end
  end

  mo_fifo #(
    .WIDTH($bits(ofdma_sized_t)),
    .DEPTH(FIFO_DEPTH)
  ) u_sized (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(side_valid_q[SPLIT_STEPS-1]),
    .push_ready_o(push_ready),
    .push_data_i (push_data),
    .pop_valid_o (sized_valid_o),
    .pop_ready_i (sized_ready_i),
    .pop_data_o  (sized_o),
    .count_o     (fifo_count)
  );

  // Assertions
  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, move_i, rtt_rsp_valid_i, push_ready, fifo_count, cut_sum_total,
                          cut_sum_window, cut_sum_minimum, cut_sum_unused};

  `MO_ASSERT_KNOWN(grant_valid_known_a, grant_valid_i)
  `MO_ASSERT_KNOWN(ack_valid_known_a, ack_grant_valid_i)
  `MO_ASSERT_KNOWN(move_valid_known_a, move_valid_i)
  `MO_ASSERT_KNOWN(move_pending_known_a, move_pending_i)
  `MO_ASSERT_KNOWN(lookup_ready_known_a, rtt_req_ready_i)
  `MO_ASSERT_KNOWN(response_known_a, rtt_rsp_i, rtt_rsp_valid_i)
  `MO_ASSERT_HANDSHAKE(grant_handshake_a, grant_valid_i, grant_ready_o, grant_i)
  `MO_ASSERT_HANDSHAKE(ack_handshake_a, ack_grant_valid_i, ack_grant_ready_o, ack_grant_i)
  `MO_ASSERT_HANDSHAKE(move_handshake_a, move_valid_i, move_ready_o, move_i)
  `MO_ASSERT_HANDSHAKE(lookup_handshake_a, rtt_req_valid_o, rtt_req_ready_i, rtt_req_llid_o)
  `MO_ASSERT(one_input_taken_a, $onehot0({take_move, take_grant, take_ack}))
  `MO_ASSERT(ack_kind_a, ack_grant_valid_i |-> ack_grant_i.kind == GRANT_REG_ACK)
  `MO_ASSERT(grant_kind_a, grant_valid_i |-> grant_i.kind inside {GRANT_DYNAMIC, GRANT_POLL})
  `MO_ASSERT(move_kind_a,
             move_valid_i |-> move_i.kind inside {GRANT_DYNAMIC, GRANT_POLL, GRANT_REG_ACK})
  `MO_ASSERT(response_timing_a, rtt_rsp_valid_i == s3_valid_q)
  `MO_ASSERT(credit_range_a, used_q <= CREDIT_W'(FIFO_DEPTH))
  `MO_ASSERT(credit_covers_fifo_a, fifo_count <= used_q)
  `MO_ASSERT(push_room_a, side_valid_q[SPLIT_STEPS-1] |-> push_ready)
  `MO_ASSERT(cut_aligned_a, cut_valid |-> side_valid_q[SPLIT_STEPS-1])
  `MO_ASSERT(blocks_nonzero_a,
             side_valid_q[0] && cfg_i.ofdma_block_recip != '0 |-> side_q[0].blocks != '0)
  `MO_ASSERT(blocks_range_a, side_valid_q[0] |-> side_q[0].blocks <= block_count_t'(NUM_BLOCKS))
  `MO_COVER(trimmed_c, side_valid_q[0] && side_q[0].trimmed)
  `MO_COVER(full_frame_c, side_valid_q[0] && side_q[0].blocks == block_count_t'(NUM_BLOCKS))
  `MO_COVER(credit_stall_c, s1_valid_q && !credit)

endmodule
