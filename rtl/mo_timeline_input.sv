// Input of the timeline. One request is taken at a time by priority, and it
// waits in stage 1 until its RTT look-up is accepted and the multiply stages
// are free. Releases take their own path and never come through here.
module mo_timeline_input
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter variant_e VARIANT = VARIANT_TDMA
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         accepting_i,
  // requests
  input  logic                         grant_valid_i,
  output logic                         grant_ready_o,
  input  grant_req_t                   grant_i,
  input  logic                         ack_grant_valid_i,
  output logic                         ack_grant_ready_o,
  input  grant_req_t                   ack_grant_i,
  input  logic                         disc_req_valid_i,
  output logic                         disc_req_ready_o,
  input  discovery_req_t               disc_req_i,
  input  logic                         move_valid_i,
  output logic                         move_ready_o,
  input  gate_desc_t                   move_i,
  input  logic                         move_pending_i,
  input  logic                         frame_req_valid_i,
  output logic                         frame_req_ready_o,
  input  ofdma_frame_req_t             frame_req_i,
  // RTT look-up
  output logic                         rtt_req_valid_o,
  input  logic                         rtt_req_ready_i,
  output llid_t                        rtt_req_llid_o,
  // to the multiply stages
  input  logic                         stage_ready_i,
  output logic                         valid_o,
  output gate_desc_t                   desc_o,
  output logic             [BYTES_W:0] wire_bytes_o
);

  `include "mo_assert.svh"

  localparam int unsigned WIRE_BYTES_W = BYTES_W + 1;
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  // Input arbitration
  logic       s1_valid_q;
  logic       input_free;
  logic       move_first;
  logic       take_move;
  logic       take_grant;
  logic       take_ack;
  logic       take_disc;
  logic       take_frame;
  logic       take_any;
  grant_req_t taken_grant;
  gate_desc_t taken_desc;

  // A move still waiting for the burst monitor's answer holds off the other
  // requests, so the first free input cycle goes to it as if it were valid.
  assign input_free = accepting_i && !s1_valid_q;
  assign move_first = move_valid_i || move_pending_i;

  // The OFDMA build takes frame requests in place of grants and moves
  assign frame_req_ready_o = OFDMA && input_free;
  assign move_ready_o = !OFDMA && input_free;
  assign grant_ready_o = !OFDMA && input_free && !move_first;
  assign ack_grant_ready_o = !OFDMA && input_free && !move_first && !grant_valid_i;
  assign disc_req_ready_o = input_free && (OFDMA ? !frame_req_valid_i :
      !move_first && !grant_valid_i && !ack_grant_valid_i);

  assign take_move = move_valid_i && move_ready_o;
  assign take_grant = grant_valid_i && grant_ready_o;
  assign take_ack = ack_grant_valid_i && ack_grant_ready_o;
  assign take_disc = disc_req_valid_i && disc_req_ready_o;
  assign take_frame = frame_req_valid_i && frame_req_ready_o;
  assign take_any = take_move || take_grant || take_ack || take_disc || take_frame;

  assign taken_grant = grant_valid_i ? grant_i : ack_grant_i;

  always_comb begin
    taken_desc = '0;
    if (OFDMA && frame_req_valid_i) begin
      taken_desc.kind      = GRANT_FRAME;
      taken_desc.llid      = llid_t'(frame_req_i.frame);
      taken_desc.length_tq = frame_req_i.length_tq;
      taken_desc.moved     = frame_req_i.moved;
    end else if (move_valid_i) begin
      taken_desc.kind         = move_i.kind;
      taken_desc.llid         = move_i.llid;
      taken_desc.epoch        = move_i.epoch;
      taken_desc.tag          = move_i.tag;
      taken_desc.bitmap       = move_i.bitmap;
      taken_desc.force_report = move_i.force_report;
      taken_desc.lengths      = move_i.lengths;
      taken_desc.total_bytes  = move_i.total_bytes;
      taken_desc.length_tq    = move_i.length_tq;
      taken_desc.moved        = 1'b1;
    end else if (grant_valid_i || ack_grant_valid_i) begin
      taken_desc.kind         = taken_grant.kind;
      taken_desc.llid         = taken_grant.llid;
      taken_desc.epoch        = taken_grant.epoch;
      taken_desc.tag          = taken_grant.tag;
      taken_desc.bitmap       = taken_grant.bitmap;
      taken_desc.force_report = taken_grant.force_report;
      taken_desc.lengths      = taken_grant.lengths;
      taken_desc.total_bytes  = taken_grant.total_bytes;
    end else begin
      taken_desc.kind      = GRANT_DISCOVERY;
      taken_desc.length_tq = disc_req_i.length_tq;
    end
  end

  // Stage 1, RTT look-up
  gate_desc_t                    s1_desc_q;
  logic       [WIRE_BYTES_W-1:0] s1_wire_bytes_q;
  logic                          s1_lookup_done_q;
  logic                          s1_needs_rtt;
  logic                          s1_go;
  logic                          lookup_accept;

  assign s1_needs_rtt = !OFDMA && s1_desc_q.kind != GRANT_DISCOVERY;
  assign rtt_req_valid_o = s1_valid_q && s1_needs_rtt && !s1_lookup_done_q;
  assign rtt_req_llid_o = s1_desc_q.llid;
  assign lookup_accept = rtt_req_valid_o && rtt_req_ready_i;
  assign s1_go = s1_valid_q && stage_ready_i && (!s1_needs_rtt || s1_lookup_done_q ||
                                                 lookup_accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q       <= 1'b0;
      s1_lookup_done_q <= 1'b0;
    end else if (take_any) begin
      s1_valid_q       <= 1'b1;
      s1_lookup_done_q <= 1'b0;
    end else if (s1_go) begin
      s1_valid_q <= 1'b0;
    end else if (lookup_accept) begin
      s1_lookup_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_any) begin
      s1_desc_q       <= taken_desc;
      s1_wire_bytes_q <= WIRE_BYTES_W'(taken_desc.total_bytes) + WIRE_BYTES_W'(REPORT_WIRE_BYTES);
    end
  end

  assign valid_o      = s1_go;
  assign desc_o       = s1_desc_q;
  assign wire_bytes_o = s1_wire_bytes_q;

  `MO_ASSERT_KNOWN(grant_valid_known_a, grant_valid_i)
  `MO_ASSERT_KNOWN(ack_valid_known_a, ack_grant_valid_i)
  `MO_ASSERT_KNOWN(disc_valid_known_a, disc_req_valid_i)
  `MO_ASSERT_KNOWN(move_valid_known_a, move_valid_i)
  `MO_ASSERT_KNOWN(frame_valid_known_a, frame_req_valid_i)
  `MO_ASSERT_KNOWN(lookup_ready_known_a, rtt_req_ready_i)
  `MO_ASSERT_HANDSHAKE(grant_handshake_a, grant_valid_i, grant_ready_o, grant_i)
  `MO_ASSERT_HANDSHAKE(ack_handshake_a, ack_grant_valid_i, ack_grant_ready_o, ack_grant_i)
  `MO_ASSERT_HANDSHAKE(disc_handshake_a, disc_req_valid_i, disc_req_ready_o, disc_req_i)
  `MO_ASSERT_HANDSHAKE(move_handshake_a, move_valid_i, move_ready_o, move_i)
  `MO_ASSERT_HANDSHAKE(frame_handshake_a, frame_req_valid_i, frame_req_ready_o, frame_req_i)
  `MO_ASSERT_HANDSHAKE(lookup_handshake_a, rtt_req_valid_o, rtt_req_ready_i, rtt_req_llid_o)
  `MO_ASSERT(one_input_taken_a, $onehot0({take_move, take_grant, take_ack, take_disc, take_frame}))
  `MO_ASSERT(
    variant_inputs_a,
    OFDMA ? !(grant_valid_i || ack_grant_valid_i || move_valid_i || move_pending_i) : !frame_req_valid_i)
  `MO_ASSERT(ack_kind_a, ack_grant_valid_i |-> ack_grant_i.kind == GRANT_REG_ACK)
  `MO_ASSERT(grant_kind_a,
             grant_valid_i |-> grant_i.kind != GRANT_DISCOVERY && grant_i.kind != GRANT_FIXED)

endmodule
