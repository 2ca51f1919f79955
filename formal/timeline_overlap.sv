// Non-overlap of placed bursts, around mo_timeline
module mo_timeline_overlap
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = 4
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  time_t          start_time_i,
  input  cfg_t           cfg_i,
  input  logic           grant_valid_i,
  output logic           grant_ready_o,
  input  grant_req_t     grant_i,
  input  logic           ack_grant_valid_i,
  output logic           ack_grant_ready_o,
  input  grant_req_t     ack_grant_i,
  input  logic           disc_req_valid_i,
  output logic           disc_req_ready_o,
  input  discovery_req_t disc_req_i,
  input  logic           move_valid_i,
  output logic           move_ready_o,
  input  gate_desc_t     move_i,
  input  logic           move_pending_i,
  input  logic           rtt_req_ready_i,
  input  rtt_t           rtt_value_i,
  input  logic           expect_ready_i,
  input  logic           gate_ready_i,
  input  exp_index_t     expect_index_i
);

  `include "mo_assert.svh"

  // We hold the environment to a backlog below 2^25 TQ. Every LLID has at most
  // one burst in service and a burst is at most 65,535 TQ plus the guard, so
  // 256 LLIDs stay below that. Without a bound the tail could run 2^31 TQ
  // ahead of now, where the signed time compare wraps.
  localparam int unsigned BACKLOG_LIMIT_TQ = 1 << 25;
  localparam int unsigned LOOKUP_LATENCY = 2;
  localparam time_t ONE_CYCLE = '{tq: '0, phase: 3'd1};

  // Time
  time_t now_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= start_time_i;
    end else begin
      now_q <= time_add(now_q, ONE_CYCLE);
    end
  end

  // RTT look-up, answered a fixed two cycles after acceptance
  logic                       rtt_req_valid;
  llid_t                      rtt_req_llid;
  logic  [LOOKUP_LATENCY-1:0] lookup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
    end else begin
      lookup_q <= {lookup_q[LOOKUP_LATENCY-2:0], rtt_req_valid && rtt_req_ready_i};
    end
  end

  // Unit
  logic              expect_valid;
  expect_t           expect_data;
  logic              gate_valid;
  gate_desc_t        gate_data;
  logic              gate_waiting;
  logic              disc_window_valid;
  discovery_window_t disc_window;
  logic              refund_valid;
  refund_t           refund_data;

  // The calendar stays empty and the scheduler stopped here, so the walkers
  // do not run and every request is placed at the tail
  logic  cal_release_bank;

  mo_timeline #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_timeline (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .now_i              (now_q),
    .cfg_i              (cfg_i),
    .last_boundary_i    ('0),
    .cycle_boundary_i   (1'b0),
    .active_i           ('1),
    .epoch_i            ('0),
    .cal_banks_i        ('0),
    .cal_counts_i       ('0),
    .cal_active_bank_i  (1'b0),
    .cal_release_bank_o (cal_release_bank),
    .grant_valid_i      (grant_valid_i),
    .grant_ready_o      (grant_ready_o),
    .grant_i            (grant_i),
    .ack_grant_valid_i  (ack_grant_valid_i),
    .ack_grant_ready_o  (ack_grant_ready_o),
    .ack_grant_i        (ack_grant_i),
    .disc_req_valid_i   (disc_req_valid_i),
    .disc_req_ready_o   (disc_req_ready_o),
    .disc_req_i         (disc_req_i),
    .move_valid_i       (move_valid_i),
    .move_ready_o       (move_ready_o),
    .move_i             (move_i),
    .move_pending_i     (move_pending_i),
    .disc_window_valid_o(disc_window_valid),
    .disc_window_o      (disc_window),
    .rtt_req_valid_o    (rtt_req_valid),
    .rtt_req_ready_i    (rtt_req_ready_i),
    .rtt_req_llid_o     (rtt_req_llid),
    .rtt_rsp_valid_i    (lookup_q[LOOKUP_LATENCY-1]),
    .rtt_rsp_i          (rtt_value_i),
    .expect_valid_o     (expect_valid),
    .expect_ready_i     (expect_ready_i),
    .expect_o           (expect_data),
    .expect_index_i     (expect_index_i),
    .gate_valid_o       (gate_valid),
    .gate_ready_i       (gate_ready_i),
    .gate_o             (gate_data),
    .gate_waiting_o     (gate_waiting),
    .refund_valid_o     (refund_valid),
    .refund_ready_i     (1'b1),
    .refund_o           (refund_data)
  );

  // End of the last placed burst, guard included
  // It lapses once now passes it, so that an old end never looks ahead of now
  // after the clock wraps. From then on a new burst only has to start after now.
  logic  last_valid_q;
  logic  placed_q;
  time_t last_end_q;
  time_t burst_end;
  tq_t   backlog_tq;
  logic  backlog_legal;
  logic  placed_after_last;
  logic  placed_after_now;

  assign burst_end = time_add(
    expect_data.arrival, tq_to_time(TQ_W'(expect_data.length_tq) + TQ_W'(cfg_i.guard_tq))
  );
  assign backlog_tq = time_sub(last_end_q, now_q).tq;
  assign backlog_legal = !last_valid_q || time_before(
    last_end_q, now_q
  ) || backlog_tq < BACKLOG_LIMIT_TQ;
  assign placed_after_last = !time_before(expect_data.arrival, last_end_q);
  assign placed_after_now = !time_before(expect_data.arrival, now_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      placed_q     <= 1'b0;
      last_end_q   <= '0;
    end else if (expect_valid) begin
      last_valid_q <= 1'b1;
      placed_q     <= 1'b1;
      last_end_q   <= burst_end;
    end else if (time_before(last_end_q, now_q)) begin
      last_valid_q <= 1'b0;
    end
  end

  // Previous cycle, for the assumptions on held inputs
  logic           started_q;
  cfg_t           cfg_q;
  logic           grant_waiting_q;
  grant_req_t     grant_q;
  logic           ack_waiting_q;
  grant_req_t     ack_q;
  logic           disc_waiting_q;
  discovery_req_t disc_q;
  logic           move_waiting_q;
  gate_desc_t     move_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      grant_waiting_q <= 1'b0;
      ack_waiting_q   <= 1'b0;
      disc_waiting_q  <= 1'b0;
      move_waiting_q  <= 1'b0;
    end else begin
      started_q       <= 1'b1;
      grant_waiting_q <= grant_valid_i && !grant_ready_o;
      ack_waiting_q   <= ack_grant_valid_i && !ack_grant_ready_o;
      disc_waiting_q  <= disc_req_valid_i && !disc_req_ready_o;
      move_waiting_q  <= move_valid_i && !move_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q   <= cfg_i;
    grant_q <= grant_i;
    ack_q   <= ack_grant_i;
    disc_q  <= disc_req_i;
    move_q  <= move_i;
  end

  // Legal requests
  logic grant_legal;
  logic ack_legal;
  logic move_legal;
  logic config_legal;

  assign grant_legal = grant_i.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
      32'(grant_i.llid) < NUM_LLIDS;
  assign ack_legal = ack_grant_i.kind == GRANT_REG_ACK && 32'(ack_grant_i.llid) < NUM_LLIDS;
  assign move_legal = move_i.kind inside {GRANT_DYNAMIC, GRANT_POLL, GRANT_REG_ACK} &&
      32'(move_i.llid) < NUM_LLIDS;
  assign config_legal = cfg_i.coding_mult != '0 && cfg_i.guard_tq != '0 && !cfg_i.sched_enable;

  // With the scheduler stopped no release enters, nothing is trimmed or
  // passed, and every settle is a push
  logic calendar_idle;

  assign calendar_idle = !u_timeline.u_release_walker.held_q && !u_timeline.searching_q &&
      !u_timeline.trimming_q && !u_timeline.trim_result_q &&
      (!u_timeline.out_valid_q || u_timeline.out_decision_q == 3'd1) &&
      (!u_timeline.place_valid_q || !u_timeline.place_fixed_q) &&
      (!u_timeline.s1_valid_q || u_timeline.s1_desc_q.kind != GRANT_FIXED) &&
      (!u_timeline.s2_valid_q || u_timeline.s2_desc_q.kind != GRANT_FIXED) &&
      (!u_timeline.s3_valid_q || u_timeline.s3_desc_q.kind != GRANT_FIXED) &&
      (!u_timeline.s4_valid_q || u_timeline.s4_desc_q.kind != GRANT_FIXED) &&
      (!u_timeline.s5_valid_q || u_timeline.s5_desc_q.kind != GRANT_FIXED);

  // Settled configuration terms of the unit, for the induction
  localparam int unsigned LEAD_LIMIT_TQ = 1 << 18;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SPAN_W = DUR_TQ_W + 1;

  logic  [1:0] settle_q;
  logic        settled_q;
  tq_t         margin_tq;
  logic        leads_match;
  time_t       earliest_now;

  function automatic logic lead_legal(time_t lead);
    return lead.tq >= PCS_TX_LATENCY_TQ && lead.tq < LEAD_LIMIT_TQ && lead.phase <= LAST_PHASE;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q  <= '0;
      settled_q <= 1'b0;
    end else if (!settled_q) begin
      settle_q  <= settle_q + 1'b1;
      settled_q <= settle_q == 2'(SETTLE_CYCLES - 1);
    end
  end

  assign margin_tq = TQ_W'(cfg_i.proc_margin_tq) + PCS_TX_LATENCY_TQ;
  assign leads_match = u_timeline.egress_margin_q == margin_tq &&
      u_timeline.lead_q == margin_tq + TQ_W'(cfg_i.gate_lead_tq) &&
      u_timeline.lead_move_q == margin_tq + TQ_W'(cfg_i.gate_lead_tq) +
      MAX_FRAME_CYCLES / CYCLES_PER_TQ;
  assign span_matches = u_timeline.place_span_q ==
      SPAN_W'(u_timeline.place_desc_q.length_tq) + SPAN_W'(cfg_i.guard_tq);
  assign earliest_now = time_add(time_sub(now_q, ONE_CYCLE), u_timeline.place_lead_q);

  // RTT responses held in the unit's FIFO
  localparam int unsigned RESPONSE_DEPTH = 4;

  logic responses_shape;
  logic responses_phase;

  assign responses_shape = u_timeline.u_responses.count_q <= 3'(RESPONSE_DEPTH) &&
      u_timeline.u_responses.write_ptr_q == u_timeline.u_responses.read_ptr_q +
      2'(u_timeline.u_responses.count_q) &&
      u_timeline.u_responses.pop_valid_q == (u_timeline.u_responses.count_q != '0);

  always_comb begin
    rtt_t held;
    responses_phase = 1'b1;
    for (int unsigned offset = 0; offset < RESPONSE_DEPTH; offset++) begin
      held = u_timeline.u_responses.data_q[u_timeline.u_responses.read_ptr_q+2'(offset)];
      if (offset < 32'(u_timeline.u_responses.count_q) && held.phase > LAST_PHASE) begin
        responses_phase = 1'b0;
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{gate_data, gate_waiting, disc_window_valid, disc_window, refund_valid,
                            refund_data, rtt_req_llid, gate_valid, cal_release_bank};

`ifdef FORMAL
  logic initial_q = 1'b0;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b1;
  end

  // Environment
  always_comb begin
    if (!initial_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  start_phase_m :
  assume property (@(posedge clk_i) start_time_i.phase <= LAST_PHASE);
  rtt_phase_m :
  assume property (@(posedge clk_i) rtt_value_i.phase <= LAST_PHASE);
  config_legal_m :
  assume property (@(posedge clk_i) config_legal);
  config_steady_m :
  assume property (@(posedge clk_i) !started_q || cfg_i == cfg_q);
  grant_legal_m :
  assume property (@(posedge clk_i) !grant_valid_i || grant_legal);
  ack_legal_m :
  assume property (@(posedge clk_i) !ack_grant_valid_i || ack_legal);
  move_legal_m :
  assume property (@(posedge clk_i) !move_valid_i || move_legal);
  grant_held_m :
  assume property (@(posedge clk_i) !grant_waiting_q || (grant_valid_i && grant_i == grant_q));
  ack_held_m :
  assume property (@(posedge clk_i) !ack_waiting_q || (ack_grant_valid_i && ack_grant_i == ack_q));
  disc_held_m :
  assume property (@(posedge clk_i) !disc_waiting_q || (disc_req_valid_i && disc_req_i == disc_q));
  move_held_m :
  assume property (@(posedge clk_i) !move_waiting_q || (move_valid_i && move_i == move_q));
  backlog_m :
  assume property (@(posedge clk_i) backlog_legal);

  // Properties
  no_overlap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(expect_valid && last_valid_q) || placed_after_last);
  after_now_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !expect_valid || placed_after_now);

  after_last_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      expect_valid && last_valid_q && u_timeline.out_earliest_q == last_end_q);
  discovery_placed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      expect_valid && last_valid_q && expect_data.kind == GRANT_DISCOVERY);
  move_placed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      expect_valid && last_valid_q && gate_data.moved);

  // Helpers for the induction
  tail_tracked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_timeline.tail_valid_q == last_valid_q);
  tail_equal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !last_valid_q || u_timeline.tail_q == last_end_q);
  now_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) now_q.phase <= LAST_PHASE);
  last_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !last_valid_q || last_end_q.phase <= LAST_PHASE);
  leads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !settled_q || leads_match);
  s5_lead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_timeline.s5_valid_q || lead_legal(
    u_timeline.s5_lead_q
  ));
  place_lead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_timeline.place_valid_q || lead_legal(
    u_timeline.place_lead_q
  ));
  s5_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_timeline.s5_valid_q || u_timeline.s5_rtt_q.phase <= LAST_PHASE);
  place_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_timeline.place_valid_q || u_timeline.place_rtt_q.phase <= LAST_PHASE);
  place_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_timeline.place_valid_q || span_matches);
  responses_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) responses_shape);
  responses_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) responses_phase);
  earliest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(started_q && u_timeline.place_valid_q) || u_timeline.earliest_now_q == earliest_now);
  calendar_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) calendar_idle);
`else
  // Environment
  start_phase_m :
  assume property (@(posedge clk_i) !rst_ni |-> start_time_i.phase <= LAST_PHASE);
  rtt_phase_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) lookup_q[LOOKUP_LATENCY-1] |->
      rtt_value_i.phase <= LAST_PHASE);
  config_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) config_legal);
  config_steady_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> $stable(cfg_i));
  grant_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> grant_legal);
  ack_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ack_grant_valid_i |-> ack_legal);
  move_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) move_valid_i |-> move_legal);
  grant_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) grant_waiting_q |->
      grant_valid_i && grant_i == grant_q);
  ack_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) ack_waiting_q |->
      ack_grant_valid_i && ack_grant_i == ack_q);
  disc_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) disc_waiting_q |->
      disc_req_valid_i && disc_req_i == disc_q);
  move_held_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) move_waiting_q |->
      move_valid_i && move_i == move_q);
  backlog_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) backlog_legal);

  // Properties
  `MO_ASSERT(no_overlap_a, expect_valid && last_valid_q |-> placed_after_last)
  `MO_ASSERT(after_now_a, expect_valid |-> placed_after_now)
  `MO_ASSERT(tail_tracked_a, u_timeline.tail_valid_q == last_valid_q)
  `MO_ASSERT(tail_equal_a, last_valid_q |-> u_timeline.tail_q == last_end_q)
  `MO_ASSERT(now_phase_a, now_q.phase <= LAST_PHASE)
  `MO_ASSERT(last_phase_a, last_valid_q |-> last_end_q.phase <= LAST_PHASE)
  `MO_ASSERT(leads_a, settled_q |-> leads_match)
  `MO_ASSERT(s5_lead_a, u_timeline.s5_valid_q |-> lead_legal(u_timeline.s5_lead_q))
  `MO_ASSERT(place_lead_a, u_timeline.place_valid_q |-> lead_legal(u_timeline.place_lead_q))
  `MO_ASSERT(place_span_a, u_timeline.place_valid_q |-> span_matches)
  `MO_ASSERT(s5_phase_a, u_timeline.s5_valid_q |-> u_timeline.s5_rtt_q.phase <= LAST_PHASE)
  `MO_ASSERT(place_phase_a, u_timeline.place_valid_q |-> u_timeline.place_rtt_q.phase <= LAST_PHASE)
  `MO_ASSERT(responses_shape_a, responses_shape)
  `MO_ASSERT(responses_phase_a, responses_phase)
  `MO_ASSERT(earliest_a,
             started_q && u_timeline.place_valid_q |-> u_timeline.earliest_now_q == earliest_now)
  `MO_ASSERT(calendar_idle_a, calendar_idle)
  `MO_COVER(after_last_c, expect_valid && last_valid_q)
  `MO_COVER(after_lapse_c, expect_valid && !last_valid_q && placed_q)
  `MO_COVER(discovery_placed_c, expect_valid && expect_data.kind == GRANT_DISCOVERY)
  `MO_COVER(move_placed_c, expect_valid && gate_data.moved)
`endif

endmodule
