// Multiply, length and lead stages of the timeline. Stages 2 to 4 turn a
// request's wire bytes into TQ, and stage
// 4 pairs the request with its RTT response and forms the length, the lead
// and the offsets that the placement stage adds to its earliest time. Each
// stage moves only into an empty stage.
module mo_timeline_lead
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned OVERHEAD_W = 10,
  parameter variant_e    VARIANT    = VARIANT_TDMA
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  cfg_t                        cfg_i,
  // configuration terms
  input  logic       [OVERHEAD_W-1:0] overhead_i,
  input  tq_t                         lead_i,
  input  tq_t                         lead_move_i,
  input  tq_t                         frame_lead_i,
  input  tq_t                         frame_lead_move_i,
  input  tq_t                         disc_lead_i,
  input  tq_t                         egress_complement_i,
  input  tq_t                         disc_complement_i,
  // from stage 1
  input  logic                        valid_i,
  output logic                        ready_o,
  input  gate_desc_t                  desc_i,
  input  logic       [     BYTES_W:0] wire_bytes_i,
  // RTT responses
  input  logic                        rtt_rsp_valid_i,
  input  rtt_t                        rtt_rsp_i,
  // stage 5 to the placement stage
  output logic                        valid_o,
  input  logic                        take_i,
  output gate_desc_t                  desc_o,
  output phase_t                      rtt_phase_o,
  output time_t                       lead_o,
  output tq_t                         start_offset_o,
  output tq_t                         egress_offset_o
);

  `include "mo_assert.svh"

  localparam int unsigned WIRE_BYTES_W = BYTES_W + 1;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned WIRE_HIGH_W = WIRE_BYTES_W - HALF_W;
  localparam int unsigned MULT_W = $bits(cfg_i.coding_mult);
  localparam int unsigned MULT_HIGH_W = MULT_W - HALF_W;
  localparam int unsigned LOW_W = 2 * HALF_W;
  localparam int unsigned CARRY_W = LOW_W - HALF_W + 1;
  localparam int unsigned CROSS_A_W = HALF_W + MULT_HIGH_W;
  localparam int unsigned CROSS_B_W = WIRE_HIGH_W + HALF_W;
  localparam int unsigned HIGH_W = WIRE_HIGH_W + MULT_HIGH_W;
  localparam int unsigned MIDDLE_W = HIGH_W + HALF_W + 1;
  localparam int unsigned PAYLOAD_W = MIDDLE_W + 1;
  localparam int unsigned LENGTH_SUM_W = PAYLOAD_W + 1;
  localparam int unsigned RTT_W = $bits(rtt_t);
  localparam int unsigned RESPONSE_DEPTH = 4;
  localparam int unsigned RESPONSE_COUNT_W = $clog2(RESPONSE_DEPTH + 1);
  localparam logic [DUR_TQ_W-1:0] LENGTH_MAX = '1;
  localparam logic OFDMA = VARIANT == VARIANT_OFDMA;

  // Stages 2 to 4, wire bytes times TQ per byte
  // The multiply is split at bit 16 of both operands. Rounding the low
  // product up at bit 16 makes the sum of the upper pieces the ceiling of the
  // whole product over 2^16.
  logic       [   MULT_W-1:0] s1_mult;
  logic                       s2_valid_q;
  gate_desc_t                 s2_desc_q;
  logic       [    LOW_W-1:0] s2_low_q;
  logic       [CROSS_A_W-1:0] s2_cross_a_q;
  logic       [CROSS_B_W-1:0] s2_cross_b_q;
  logic       [   HIGH_W-1:0] s2_high_q;
  logic                       s2_go;
  logic                       s3_valid_q;
  gate_desc_t                 s3_desc_q;
  logic       [  CARRY_W-1:0] s3_low_carry_q;
  logic       [ MIDDLE_W-1:0] s3_middle_q;
  logic                       s3_go;
  logic                       s4_valid_q;
  gate_desc_t                 s4_desc_q;
  logic       [PAYLOAD_W-1:0] s4_payload_q;
  logic                       s4_go;

  assign s1_mult = cfg_i.coding_mult;
  assign ready_o = !s2_valid_q;
  assign s2_go   = s2_valid_q && !s3_valid_q;
  assign s3_go   = s3_valid_q && !s4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      if (valid_i) begin
        s2_valid_q <= 1'b1;
      end else if (s2_go) begin
        s2_valid_q <= 1'b0;
      end

      if (s2_go) begin
        s3_valid_q <= 1'b1;
      end else if (s3_go) begin
        s3_valid_q <= 1'b0;
      end

      if (s3_go) begin
        s4_valid_q <= 1'b1;
      end else if (s4_go) begin
        s4_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s2_desc_q    <= desc_i;
      s2_low_q     <= wire_bytes_i[HALF_W-1:0] * s1_mult[HALF_W-1:0];
      s2_cross_a_q <= wire_bytes_i[HALF_W-1:0] * s1_mult[MULT_W-1:HALF_W];
      s2_cross_b_q <= wire_bytes_i[WIRE_BYTES_W-1:HALF_W] * s1_mult[HALF_W-1:0];
      s2_high_q    <= wire_bytes_i[WIRE_BYTES_W-1:HALF_W] * s1_mult[MULT_W-1:HALF_W];
    end

    if (s2_go) begin
      s3_desc_q <= s2_desc_q;
      s3_low_carry_q <= CARRY_W'(s2_low_q[LOW_W-1:HALF_W]) + CARRY_W'(s2_low_q[HALF_W-1:0] != '0);
      s3_middle_q    <= MIDDLE_W'(s2_cross_a_q) + MIDDLE_W'(s2_cross_b_q) +
                        (MIDDLE_W'(s2_high_q) << HALF_W);
    end

    if (s3_go) begin
      s4_desc_q    <= s3_desc_q;
      s4_payload_q <= PAYLOAD_W'(s3_middle_q) + PAYLOAD_W'(s3_low_carry_q);
    end
  end

  // RTT responses, in request order
  // Only stages 1 to 4 can hold a request whose look-up was made, so four
  // entries always have room and look-ups need no credit.
  logic                        response_ready;
  logic                        response_valid;
  logic                        response_pop;
  logic [           RTT_W-1:0] response_data;
  logic [RESPONSE_COUNT_W-1:0] response_count;

  mo_fifo #(
    .WIDTH(RTT_W),
    .DEPTH(RESPONSE_DEPTH)
  ) u_responses (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rtt_rsp_valid_i),
    .push_ready_o(response_ready),
    .push_data_i (rtt_rsp_i),
    .pop_valid_o (response_valid),
    .pop_ready_i (response_pop),
    .pop_data_o  (response_data),
    .count_o     (response_count)
  );

  // Stage 4, length, RTT and lead terms
  logic                          s4_needs_rtt;
  logic       [LENGTH_SUM_W-1:0] s4_length_sum;
  rtt_t                          s4_rtt;
  tq_t                           s4_lead;
  tq_t                           s4_complement;
  logic                          s5_valid_q;
  gate_desc_t                    s5_desc_q;
  phase_t                        s5_rtt_phase_q;
  time_t                         s5_lead_q;
  tq_t                           s5_start_offset_q;
  tq_t                           s5_egress_offset_q;

  assign s4_needs_rtt = !OFDMA && s4_desc_q.kind != GRANT_DISCOVERY;
  assign s4_go        = s4_valid_q && !s5_valid_q && (!s4_needs_rtt || response_valid);
  assign response_pop = s4_go && s4_needs_rtt;
  assign s4_rtt       = s4_needs_rtt ? rtt_t'(response_data) : '0;
  always_comb begin
    s4_complement = egress_complement_i;
    if (OFDMA && s4_desc_q.kind == GRANT_FRAME) begin
      s4_lead = s4_desc_q.moved ? frame_lead_move_i : frame_lead_i;
    end else if (s4_desc_q.kind == GRANT_DISCOVERY) begin
      s4_lead       = disc_lead_i;
      s4_complement = disc_complement_i;
    end else begin
      s4_lead = s4_desc_q.moved ? lead_move_i : lead_i;
    end
  end

  assign s4_length_sum = LENGTH_SUM_W'(s4_payload_q) + LENGTH_SUM_W'(overhead_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else if (s4_go) begin
      s5_valid_q <= 1'b1;
    end else if (take_i) begin
      s5_valid_q <= 1'b0;
    end
  end

  // Moves, frames and discovery windows arrive with their length. A computed length
  // past 16 bits is held at the largest value rather than wrapped.
  always_ff @(posedge clk_i) begin
    if (s4_go) begin
      s5_desc_q <= s4_desc_q;
      if (!s4_desc_q.moved && s4_desc_q.kind != GRANT_DISCOVERY &&
                   s4_desc_q.kind != GRANT_FRAME) begin
        if (s4_length_sum > LENGTH_SUM_W'(LENGTH_MAX)) begin
          s5_desc_q.length_tq <= LENGTH_MAX;
        end else begin
          s5_desc_q.length_tq <= DUR_TQ_W'(s4_length_sum);
        end
      end

      s5_rtt_phase_q <= s4_rtt.phase;
      if (s4_rtt.phase == LAST_PHASE) begin
        s5_lead_q.tq    <= TQ_W'(s4_rtt.tq) + s4_lead + 1;
        s5_lead_q.phase <= '0;
      end else begin
        s5_lead_q.tq    <= TQ_W'(s4_rtt.tq) + s4_lead;
        s5_lead_q.phase <= s4_rtt.phase + 1'b1;
      end

      s5_start_offset_q  <= '0 - TQ_W'(s4_rtt.tq);
      s5_egress_offset_q <= ~TQ_W'(s4_rtt.tq) + s4_complement;
    end
  end

  assign valid_o         = s5_valid_q;
  assign desc_o          = s5_desc_q;
  assign rtt_phase_o     = s5_rtt_phase_q;
  assign lead_o          = s5_lead_q;
  assign start_offset_o  = s5_start_offset_q;
  assign egress_offset_o = s5_egress_offset_q;

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, response_ready, response_count};

  `MO_ASSERT_KNOWN(response_known_a, rtt_rsp_i, rtt_rsp_valid_i)
  `MO_ASSERT(response_room_a, rtt_rsp_valid_i |-> response_ready)
  `MO_ASSERT(response_in_order_a, response_pop |-> response_valid)
  `MO_ASSERT(stage_free_a, valid_i |-> !s2_valid_q)

endmodule
