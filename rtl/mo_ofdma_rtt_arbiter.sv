// RTT look-up port of ranging, shared by the OFDMA allocator and the
// timeline's releases. The allocator goes first, and since it asks at most
// every other cycle a timeline look-up waits one cycle at most. Ranging
// answers exactly two cycles after it accepts, so two flops of who asked
// send each response back to its own requester.
module mo_ofdma_rtt_arbiter
  import mo_pkg::*;
(
  input  logic  clk_i,
  input  logic  rst_ni,
  // allocator
  input  logic  allocator_req_valid_i,
  output logic  allocator_req_ready_o,
  input  llid_t allocator_req_llid_i,
  output logic  allocator_rsp_valid_o,
  // timeline
  input  logic  timeline_req_valid_i,
  output logic  timeline_req_ready_o,
  input  llid_t timeline_req_llid_i,
  output logic  timeline_rsp_valid_o,
  // ranging
  output logic  rtt_req_valid_o,
  input  logic  rtt_req_ready_i,
  output llid_t rtt_req_llid_o,
  input  logic  rtt_rsp_valid_i
);

  `include "mo_assert.svh"

  localparam int unsigned RESPONSE_LATENCY = 2;

  logic                        timeline_turn;
  logic                        accept;
  logic [RESPONSE_LATENCY-1:0] asked_q;
  logic [RESPONSE_LATENCY-1:0] timeline_asked_q;

  assign timeline_turn = !allocator_req_valid_i;

  assign rtt_req_valid_o = allocator_req_valid_i || timeline_req_valid_i;
  assign rtt_req_llid_o = timeline_turn ? timeline_req_llid_i : allocator_req_llid_i;
  assign allocator_req_ready_o = rtt_req_ready_i;
  assign timeline_req_ready_o = rtt_req_ready_i && timeline_turn;
  assign accept = rtt_req_valid_o && rtt_req_ready_i;

  // Who asked, two cycles deep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q          <= '0;
      timeline_asked_q <= '0;
    end else begin
      asked_q          <= {asked_q[0], accept};
      timeline_asked_q <= {timeline_asked_q[0], accept && timeline_turn};
    end
  end

  assign allocator_rsp_valid_o = rtt_rsp_valid_i && !timeline_asked_q[RESPONSE_LATENCY-1];
  assign timeline_rsp_valid_o  = rtt_rsp_valid_i && timeline_asked_q[RESPONSE_LATENCY-1];

  `MO_ASSERT_KNOWN(request_known_a, {allocator_req_valid_i, timeline_req_valid_i, rtt_req_ready_i})
  `MO_ASSERT_KNOWN(response_known_a, rtt_rsp_valid_i)
  `MO_ASSERT_HANDSHAKE(allocator_handshake_a, allocator_req_valid_i, allocator_req_ready_o,
                       allocator_req_llid_i)
  `MO_ASSERT_HANDSHAKE(timeline_handshake_a, timeline_req_valid_i, timeline_req_ready_o,
                       timeline_req_llid_i)
  `MO_ASSERT(response_on_time_a, rtt_rsp_valid_i == asked_q[RESPONSE_LATENCY-1])
  `MO_ASSERT(one_response_a, !(allocator_rsp_valid_o && timeline_rsp_valid_o))
  `MO_ASSERT(
    timeline_waits_one_a,
    timeline_req_valid_i && !timeline_req_ready_o && rtt_req_ready_i |=> !allocator_req_valid_i || !rtt_req_ready_i)
  `MO_COVER(both_ask_c, allocator_req_valid_i && timeline_req_valid_i && rtt_req_ready_i)
  `MO_COVER(timeline_answered_c, timeline_rsp_valid_o)

endmodule
