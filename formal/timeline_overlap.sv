// Non-overlap of placed bursts and reservations, around mo_timeline
module mo_timeline_overlap
  import mo_pkg::*;
  import mo_reg_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = 4,
  parameter bit          RUNNING   = 1'b0,
  parameter int unsigned CAL_USED  = 3
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  time_t                                         start_time_i,
  input  logic            [         TQ_W+7:0]            boundary_offset_i,
  input  cfg_t                                          cfg_i,
  input  logic            [NUM_LLIDS-1:0]               active_i,
  input  calendar_entry_t [          1:0][CAL_USED-1:0] cal_entries_i,
  input  cal_count_t      [          1:0]               cal_counts_i,
  // block starts left free: any hint must keep the placements clear
  input  cal_starts_t     [          1:0]               cal_block_starts_i,
  input  logic                                          cal_active_bank_i,
  input  logic                                          grant_valid_i,
  output logic                                          grant_ready_o,
  input  grant_req_t                                    grant_i,
  input  logic                                          ack_grant_valid_i,
  output logic                                          ack_grant_ready_o,
  input  grant_req_t                                    ack_grant_i,
  input  logic                                          disc_req_valid_i,
  output logic                                          disc_req_ready_o,
  input  discovery_req_t                                disc_req_i,
  input  logic                                          move_valid_i,
  output logic                                          move_ready_o,
  input  gate_desc_t                                    move_i,
  input  logic                                          move_pending_i,
  input  logic                                          rtt_req_ready_i,
  input  rtt_t                                          rtt_value_i,
  input  logic                                          expect_ready_i,
  input  logic                                          gate_ready_i,
  input  logic                                          refund_ready_i,
  input  exp_index_t                                    expect_index_i,
  input  logic                                          watch_i
);

  `include "mo_assert.svh"

  // We hold the environment to a backlog below 2^25 TQ. Every LLID has at most
  // one burst in service and a burst is at most 65,535 TQ plus the guard, so
  // 256 LLIDs stay below that. Without a bound the tail could run 2^31 TQ
  // ahead of now, where the signed time compare wraps.
  localparam int unsigned BACKLOG_LIMIT_TQ = 1 << 25;
  // A watched burst is forgotten 2^24 TQ after its end, well inside the
  // compare range, so a late reservation is still checked against it
  localparam int unsigned WATCH_LIMIT_TQ = 1 << 24;
  localparam int unsigned LOOKUP_LATENCY = 2;
  localparam int unsigned EXACT_W = TQ_W + 8;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned ENABLE_SETTLE_CYCLES = 6;
  localparam int unsigned RELEASE_MARGIN_TQ = 540;
  localparam int unsigned MIN_PERIOD = 4096 << FRACTION_W;
  localparam time_t ONE_CYCLE = '{tq: '0, phase: 3'd1};

  typedef logic [EXACT_W-1:0] exact_t;

  function automatic time_t cycle_of(exact_t exact);
    logic [FRACTION_W-1:0] fraction;
    time_t result;
    fraction = exact[FRACTION_W-1:0];
    result.tq = exact[EXACT_W-1:FRACTION_W];
    result.phase = phase_t'(fraction >= 8'd52) + phase_t'(fraction >= 8'd103) +
                   phase_t'(fraction >= 8'd154) + phase_t'(fraction >= 8'd205);
    return result;
  endfunction

  // Burst length from the bytes-to-TQ rule, REPORT included
  function automatic logic [DUR_TQ_W-1:0] burst_length(cfg_t cfg, logic [BYTES_W-1:0] bytes);
    logic [BYTES_W+18:0] product;
    logic [        24:0] length;
    product = (BYTES_W + 19)'(bytes + REPORT_WIRE_BYTES) * (BYTES_W + 19)'(cfg.coding_mult);
    length = 25'((product + 'hFFFF) >> 16) + 25'(cfg.laser_on_tq) + 25'(cfg.sync_tq) +
             25'(cfg.laser_off_tq);
    return length > 25'(16'hFFFF) ? 16'hFFFF : 16'(length);
  endfunction

  // Configuration seen by the unit
  // A stopped scheduler is tied off here, so the solver drops the walkers. The
  // check of a running one uses the 10G multiplier 0x0D33 and its exact bytes
  // per TQ as constants, so every multiply becomes shifts and adds. Any
  // legal multiplier runs in the Verilator testbench.
  localparam logic [17:0] PROOF_MULT = 18'h0_0D33;
  localparam logic [31:0] PROOF_BYTES_PER_TQ = 32'd1_271_076;

  cfg_t cfg;

  always_comb begin
    cfg = cfg_i;
    if (!RUNNING) begin
      cfg.sched_enable = 1'b0;
    end
`ifdef FORMAL
    if (RUNNING) begin
      cfg.coding_mult       = PROOF_MULT;
      cfg.trim_bytes_per_tq = PROOF_BYTES_PER_TQ;
    end
`endif
  end

  // Time
  time_t now_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= start_time_i;
    end else begin
      now_q <= time_add(now_q, ONE_CYCLE);
    end
  end

  // Service-cycle boundaries, kept exact in TQ with 8 fraction bits, with the
  // pulse in the cycle the exact time falls in. The last boundary before the
  // start lies boundary_offset_i before it, so a swap can come early in a trace.
  exact_t       boundary_q;
  exact_t       next_boundary;
  logic         boundary;
  logic   [7:0] start_fraction;

  always_comb begin
    case (start_time_i.phase)
      3'd0:    start_fraction = 8'd0;
      3'd1:    start_fraction = 8'd52;
      3'd2:    start_fraction = 8'd103;
      3'd3:    start_fraction = 8'd154;
      default: start_fraction = 8'd205;
    endcase
  end

  assign next_boundary = boundary_q + EXACT_W'(cfg.cycle_period);
  assign boundary      = now_q == cycle_of(next_boundary);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boundary_q <= {start_time_i.tq, start_fraction} - boundary_offset_i;
    end else if (boundary) begin
      boundary_q <= next_boundary;
    end
  end

  // Calendar, entries past CAL_USED held invalid
  calendar_bank_t [1:0] cal_banks;
  cal_count_t     [1:0] cal_counts;
  logic                 cal_active_bank;

  always_comb begin
    cal_banks = '0;
    cal_counts = '0;
    cal_active_bank = 1'b0;
    if (RUNNING) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int index = 0; index < CAL_USED; index++) begin
          cal_banks[bank][index] = cal_entries_i[bank][index];
        end
      end
      cal_counts = cal_counts_i;
      cal_active_bank = cal_active_bank_i;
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
  logic              cal_release_bank;

  mo_timeline #(
    .NUM_LLIDS(NUM_LLIDS)
  ) u_timeline (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .now_i               (now_q),
    .cfg_i               (cfg),
    .last_boundary_i     (boundary_q),
    .cycle_boundary_i    (boundary),
    .active_i            (active_i),
    .epoch_i             ('0),
    .cal_banks_i         (cal_banks),
    .cal_counts_i        (cal_counts),
    .cal_block_starts_i  (cal_block_starts_i),
    .cal_active_bank_i   (cal_active_bank),
    .cal_release_bank_o  (cal_release_bank),
    .grant_valid_i       (grant_valid_i),
    .grant_ready_o       (grant_ready_o),
    .grant_i             (grant_i),
    .ack_grant_valid_i   (ack_grant_valid_i),
    .ack_grant_ready_o   (ack_grant_ready_o),
    .ack_grant_i         (ack_grant_i),
    .disc_req_valid_i    (disc_req_valid_i),
    .disc_req_ready_o    (disc_req_ready_o),
    .disc_req_i          (disc_req_i),
    .move_valid_i        (move_valid_i),
    .move_ready_o        (move_ready_o),
    .move_i              (move_i),
    .move_pending_i      (move_pending_i),
    .frame_req_valid_i   (1'b0),
    .frame_req_ready_o   (),
    .frame_req_i         ('0),
    .frame_placed_valid_o(),
    .frame_placed_o      (),
    .disc_window_valid_o (disc_window_valid),
    .disc_window_o       (disc_window),
    .rtt_req_valid_o     (rtt_req_valid),
    .rtt_req_ready_i     (rtt_req_ready_i),
    .rtt_req_llid_o      (rtt_req_llid),
    .rtt_rsp_valid_i     (lookup_q[LOOKUP_LATENCY-1]),
    .rtt_rsp_i           (rtt_value_i),
    .expect_valid_o      (expect_valid),
    .expect_ready_i      (expect_ready_i),
    .expect_o            (expect_data),
    .expect_index_i      (expect_index_i),
    .gate_valid_o        (gate_valid),
    .gate_ready_i        (gate_ready_i),
    .gate_o              (gate_data),
    .gate_waiting_o      (gate_waiting),
    .refund_valid_o      (refund_valid),
    .refund_ready_i      (refund_ready_i),
    .refund_o            (refund_data)
  );

  // Pushed bursts
  // The main stream carries every kind but fixed, the reservation stream the
  // fixed grants. Each stream is placed in arrival order.
  logic  push_main;
  logic  push_fixed;
  time_t burst_end;

  assign push_main = expect_valid && expect_data.kind != GRANT_FIXED;
  assign push_fixed = expect_valid && expect_data.kind == GRANT_FIXED;
  assign burst_end = time_add(
    expect_data.arrival, tq_to_time(TQ_W'(expect_data.length_tq) + TQ_W'(cfg.guard_tq))
  );

  // End of the last main burst, guard included
  // It lapses once now passes it, so that an old end never looks ahead of now
  // after the clock wraps. From then on a new burst only has to start after now.
  logic  last_valid_q;
  logic  placed_q;
  time_t last_end_q;
  tq_t   backlog_tq;
  logic  backlog_legal;
  logic  placed_after_last;
  logic  placed_after_now;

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
    end else if (push_main) begin
      last_valid_q <= 1'b1;
      placed_q     <= 1'b1;
      last_end_q   <= burst_end;
    end else if (time_before(last_end_q, now_q)) begin
      last_valid_q <= 1'b0;
    end
  end

  // End of the last reservation, guard included
  logic  fixed_valid_q;
  time_t fixed_end_q;
  logic  fixed_in_order;

  function automatic logic long_past(time_t value, time_t now);
    return !time_before(now, value) && time_sub(now, value).tq >= WATCH_LIMIT_TQ;
  endfunction

  assign fixed_in_order = !time_before(expect_data.arrival, fixed_end_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_valid_q <= 1'b0;
      fixed_end_q   <= '0;
    end else if (push_fixed) begin
      fixed_valid_q <= 1'b1;
      fixed_end_q   <= burst_end;
    end else if (long_past(fixed_end_q, now_q)) begin
      fixed_valid_q <= 1'b0;
    end
  end

  // One watched burst of either stream
  // The solver picks it with watch_i and may keep it as long as it likes, so
  // the check below covers every pair of bursts in push order. A discovery
  // window spans reservations by design, so a window and a reservation are
  // never compared.
  logic  watch_valid_q;
  logic  watch_fixed_q;
  logic  watch_discovery_q;
  time_t watch_start_q;
  time_t watch_end_q;
  logic  watch_exempt;
  logic  watch_apart;

  assign watch_exempt = watch_fixed_q ? expect_data.kind == GRANT_DISCOVERY :
      watch_discovery_q && expect_data.kind == GRANT_FIXED;
  assign watch_apart = !time_before(
    expect_data.arrival, watch_end_q
  ) || !time_before(
    watch_start_q, burst_end
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q     <= 1'b0;
      watch_fixed_q     <= 1'b0;
      watch_discovery_q <= 1'b0;
      watch_start_q     <= '0;
      watch_end_q       <= '0;
    end else if (expect_valid && watch_i) begin
      watch_valid_q     <= 1'b1;
      watch_fixed_q     <= expect_data.kind == GRANT_FIXED;
      watch_discovery_q <= expect_data.kind == GRANT_DISCOVERY;
      watch_start_q     <= expect_data.arrival;
      watch_end_q       <= burst_end;
    end else if (long_past(watch_end_q, now_q)) begin
      watch_valid_q <= 1'b0;
    end
  end

  // Previous cycle, for the assumptions on held inputs
  logic                                                               started_q;
  cfg_t                                                               cfg_q;
  logic                                                               enabled_q;
  logic                                                               grant_waiting_q;
  grant_req_t                                                         grant_q;
  logic                                                               ack_waiting_q;
  grant_req_t                                                         ack_q;
  logic                                                               disc_waiting_q;
  discovery_req_t                                                     disc_q;
  logic                                                               move_waiting_q;
  gate_desc_t                                                         move_q;
  calendar_entry_t [                               1:0][CAL_USED-1:0] entries_q;
  cal_count_t      [                               1:0]               counts_q;
  logic                                                               active_bank_q;
  logic                                                               release_bank_q;
  logic            [$clog2(ENABLE_SETTLE_CYCLES+1)-1:0]               enable_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      grant_waiting_q <= 1'b0;
      ack_waiting_q   <= 1'b0;
      disc_waiting_q  <= 1'b0;
      move_waiting_q  <= 1'b0;
      enable_wait_q   <= '0;
    end else begin
      started_q       <= 1'b1;
      grant_waiting_q <= grant_valid_i && !grant_ready_o;
      ack_waiting_q   <= ack_grant_valid_i && !ack_grant_ready_o;
      disc_waiting_q  <= disc_req_valid_i && !disc_req_ready_o;
      move_waiting_q  <= move_valid_i && !move_ready_o;
      if (32'(enable_wait_q) < ENABLE_SETTLE_CYCLES) begin
        enable_wait_q <= enable_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q          <= cfg_i;
    enabled_q      <= cfg.sched_enable;
    grant_q        <= grant_i;
    ack_q          <= ack_grant_i;
    disc_q         <= disc_req_i;
    move_q         <= move_i;
    entries_q      <= cal_entries_i;
    counts_q       <= cal_counts_i;
    active_bank_q  <= cal_active_bank_i;
    release_bank_q <= cal_release_bank;
  end

  // Legal requests
  logic grant_legal;
  logic ack_legal;
  logic move_legal;
  logic rtt_legal;

  assign grant_legal = grant_i.kind inside {GRANT_DYNAMIC, GRANT_POLL} &&
      32'(grant_i.llid) < NUM_LLIDS;
  assign ack_legal = ack_grant_i.kind == GRANT_REG_ACK && 32'(ack_grant_i.llid) < NUM_LLIDS;
  assign move_legal = move_i.kind inside {GRANT_DYNAMIC, GRANT_POLL, GRANT_REG_ACK} &&
      32'(move_i.llid) < NUM_LLIDS;
  assign rtt_legal = rtt_value_i.phase <= LAST_PHASE &&
      (!RUNNING || 32'(rtt_value_i.tq) <= 32'(cfg.disc_rtt_range_tq));

  // Legal configuration
  logic config_legal;
  logic trim_legal;
  logic running_legal;
  logic enable_legal;
  cfg_t cfg_masked;
  cfg_t cfg_masked_q;

`ifdef FORMAL
  assign trim_legal = 1'b1;
`else
  logic [49:0] trim_product;
  logic [49:0] trim_next_product;

  assign trim_product = 50'(cfg.trim_bytes_per_tq) * 50'(cfg.coding_mult);
  assign trim_next_product = trim_product + 50'(cfg.coding_mult);
  assign trim_legal = trim_product <= 50'(64'd1 << 32) &&
      (cfg.trim_bytes_per_tq == '1 || trim_next_product > 50'(64'd1 << 32));
`endif

  assign running_legal = 32'(cfg.cycle_period) >= MIN_PERIOD &&
      32'(cfg.release_lead_tq) >= 32'(cfg.disc_rtt_range_tq) + 32'(cfg.proc_margin_tq) +
      32'(cfg.gate_lead_tq) + RELEASE_MARGIN_TQ;
  assign config_legal = cfg.coding_mult != '0 && cfg.guard_tq != '0 && trim_legal &&
      (RUNNING ? running_legal : !cfg.sched_enable);

  // The scheduler starts once the unit's configuration terms have settled
  // and then runs on
  always_comb begin
    cfg_masked = cfg_i;
    cfg_masked.sched_enable = 1'b0;
    cfg_masked_q = cfg_q;
    cfg_masked_q.sched_enable = 1'b0;
  end

  assign enable_legal = (!cfg.sched_enable || 32'(enable_wait_q) >= ENABLE_SETTLE_CYCLES) &&
      (!started_q || !enabled_q || cfg.sched_enable);

  // Legal calendar banks, by the swap checks
  logic [DUR_TQ_W-1:0] min_length;
  logic [         1:0] bank_legal;

  assign min_length = burst_length(cfg, BYTES_W'(cfg.min_grant_bytes));

  always_comb begin
    logic            [DUR_TQ_W-1:0] length;
    logic            [    TQ_W-1:0] space_point;
    logic            [    TQ_W-1:0] gap_point;
    logic            [ EXACT_W-1:0] wrap_point;
    logic                           gap_found;
    calendar_entry_t                entry;
    calendar_entry_t                first;
    for (int bank = 0; bank < 2; bank++) begin
      bank_legal[bank] = 32'(cal_counts_i[bank]) <= CAL_USED;
      gap_found = 1'b0;
      space_point = '0;
      gap_point = '0;
      first = cal_entries_i[bank][0];
      for (int index = 0; index < CAL_USED; index++) begin
        entry  = cal_entries_i[bank][index];
        length = burst_length(cfg, BYTES_W'(entry.length_bytes));
        if (index < 32'(cal_counts_i[bank])) begin
          if (!entry.valid || 32'(entry.llid) >= NUM_LLIDS ||
              {entry.phase_tq, 8'h00} >= (CAL_PHASE_W + 8)'(cfg.cycle_period)) begin
            bank_legal[bank] = 1'b0;
          end
          if (index > 0) begin
            if (TQ_W'(entry.phase_tq) < space_point) begin
              bank_legal[bank] = 1'b0;
            end
            if (TQ_W'(entry.phase_tq) >= gap_point) begin
              gap_found = 1'b1;
            end
          end
          space_point = TQ_W'(entry.phase_tq) + TQ_W'(length) + TQ_W'(cfg.guard_tq) + 1;
          gap_point = TQ_W'(entry.phase_tq) + TQ_W'(length) + TQ_W'(min_length) +
              2 * TQ_W'(cfg.guard_tq) + 2;
        end else if (entry != '0) begin
          bank_legal[bank] = 1'b0;
        end
      end
      wrap_point = {8'h00, first.phase_tq, 8'h00} + EXACT_W'(cfg.cycle_period);
      if (cal_counts_i[bank] != '0) begin
        if (wrap_point < {space_point, 8'h00}) begin
          bank_legal[bank] = 1'b0;
        end
        if (!gap_found && wrap_point < {gap_point, 8'h00}) begin
          bank_legal[bank] = 1'b0;
        end
      end
    end
  end

  // A bank changes only while the walkers have left it, and the banks trade
  // places at a boundary once the last swap is complete
  logic [1:0] bank_steady;
  logic       swap_legal;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_steady[bank] = !started_q ||
          (cal_entries_i[bank] == entries_q[bank] && cal_counts_i[bank] == counts_q[bank]) ||
          (1'(bank) != cal_active_bank_i && 1'(bank) != active_bank_q &&
           cal_release_bank == cal_active_bank_i);
    end
  end

  assign swap_legal = !started_q || cal_active_bank_i == active_bank_q ||
      (boundary && release_bank_q == active_bank_q);

  // The next boundary is never behind now
  logic boundary_legal;

  assign boundary_legal = (started_q || boundary_offset_i < EXACT_W'(cfg_i.cycle_period)) &&
      !time_before(cycle_of(next_boundary), now_q);

  // Settled configuration terms of the unit, for the induction
  localparam int unsigned LEAD_LIMIT_TQ = 1 << 18;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SPAN_W = DUR_TQ_W + 1;

  logic  [1:0] settle_q;
  logic        settled_q;
  tq_t         margin_tq;
  logic        leads_match;
  logic        span_matches;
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

  assign margin_tq = TQ_W'(cfg.proc_margin_tq) + PCS_TX_LATENCY_TQ;
  assign leads_match = u_timeline.egress_margin_q == margin_tq &&
      u_timeline.lead_q == margin_tq + TQ_W'(cfg.gate_lead_tq) &&
      u_timeline.lead_move_q == margin_tq + TQ_W'(cfg.gate_lead_tq) +
      MAX_FRAME_CYCLES / CYCLES_PER_TQ;
  assign span_matches = u_timeline.u_place.place_span_q ==
      SPAN_W'(u_timeline.u_place.place_desc_q.length_tq) + SPAN_W'(cfg.guard_tq);
  assign earliest_now = time_add(time_sub(now_q, ONE_CYCLE), u_timeline.u_place.place_lead_q);

  // RTT responses held in the unit's FIFO
  localparam int unsigned RESPONSE_DEPTH = 4;

  logic responses_shape;
  logic responses_phase;

  assign responses_shape = u_timeline.u_lead.u_responses.count_q <= 3'(RESPONSE_DEPTH) &&
      u_timeline.u_lead.u_responses.write_ptr_q == u_timeline.u_lead.u_responses.read_ptr_q +
      2'(u_timeline.u_lead.u_responses.count_q) &&
      u_timeline.u_lead.u_responses.pop_valid_q == (u_timeline.u_lead.u_responses.count_q != '0);

  always_comb begin
    rtt_t held;
    responses_phase = 1'b1;
    for (int unsigned offset = 0; offset < RESPONSE_DEPTH; offset++) begin
      held = u_timeline.u_lead.u_responses.data_q[u_timeline.u_lead.u_responses.read_ptr_q+2'(offset)];
      if (offset < 32'(u_timeline.u_lead.u_responses.count_q) && held.phase > LAST_PHASE) begin
        responses_phase = 1'b0;
      end
    end
  end

  // With the scheduler stopped no release enters, nothing is trimmed or
  // passed, and every settle is a push
  logic calendar_idle;

  assign calendar_idle = !u_timeline.u_release_walker.held_q && !u_timeline.searching_q &&
      !u_timeline.u_output.trimming_q && !u_timeline.u_output.trim_result_q &&
      !u_timeline.u_output.out_fixed_q &&
      (!u_timeline.u_output.out_valid_q || (u_timeline.u_output.out_decision_q == 3'd1 &&
                                   u_timeline.u_output.out_desc_q.kind != GRANT_FIXED)) &&
      !u_timeline.u_release_path.a_valid_q && !u_timeline.u_release_path.b_valid_q &&
      !u_timeline.u_release_path.c_valid_q && !u_timeline.u_release_path.d_valid_q;

  // The TDMA build never takes a frame request, and releases never enter the
  // request pipeline, but an induction step may start from a state that holds
  // either, so we rule both out in every stage
  logic no_frame;

  function automatic logic request_kind(gate_desc_t desc);
    return desc.kind != GRANT_FRAME && desc.kind != GRANT_FIXED;
  endfunction

  assign no_frame = (!u_timeline.u_input.s1_valid_q || request_kind(u_timeline.u_input.s1_desc_q)) &&
      (!u_timeline.u_lead.s2_valid_q || request_kind(u_timeline.u_lead.s2_desc_q)) &&
      (!u_timeline.u_lead.s3_valid_q || request_kind(u_timeline.u_lead.s3_desc_q)) &&
      (!u_timeline.u_lead.s4_valid_q || request_kind(u_timeline.u_lead.s4_desc_q)) &&
      (!u_timeline.u_lead.s5_valid_q || request_kind(u_timeline.u_lead.s5_desc_q)) &&
      (!u_timeline.u_place.place_valid_q || request_kind(u_timeline.u_place.place_desc_q)) &&
      (!u_timeline.u_output.out_valid_q || u_timeline.u_output.out_desc_q.kind != GRANT_FRAME) &&
      (!u_timeline.u_output.out_valid_q || u_timeline.u_output.out_fixed_q ||
       u_timeline.u_output.out_desc_q.kind != GRANT_FIXED);

  // Helpers on the tracked ends
  logic tail_covers_last;
  logic watch_behind;

  assign tail_covers_last = !last_valid_q || (u_timeline.u_output.tail_valid_q && !time_before(
    u_timeline.u_output.tail_q, last_end_q
  ));
  assign watch_behind = !watch_valid_q || watch_fixed_q || (last_valid_q ? !time_before(
    last_end_q, watch_end_q
  ) : !time_before(
    now_q, watch_end_q
  ));

  // A watched end lapses the cycle it falls WATCH_LIMIT_TQ behind now
  logic watch_recent;

  assign watch_recent = !watch_valid_q || time_before(
    now_q, watch_end_q
  ) || time_sub(
    now_q, watch_end_q
  ).tq <= WATCH_LIMIT_TQ;

  logic unused_outputs;
  assign unused_outputs = ^{gate_data, gate_waiting, disc_window_valid, disc_window, refund_valid,
                            refund_data, rtt_req_llid, gate_valid, cfg_masked, cfg_masked_q};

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
  rtt_legal_m :
  assume property (@(posedge clk_i) rtt_legal);
  config_legal_m :
  assume property (@(posedge clk_i) config_legal);
  config_steady_m :
  assume property (@(posedge clk_i) !started_q || cfg_masked == cfg_masked_q);
  enable_legal_m :
  assume property (@(posedge clk_i) enable_legal);
  bank_legal_m :
  assume property (@(posedge clk_i) !RUNNING || bank_legal == 2'b11);
  bank_steady_m :
  assume property (@(posedge clk_i) !RUNNING || bank_steady == 2'b11);
  swap_legal_m :
  assume property (@(posedge clk_i) !RUNNING || swap_legal);
  boundary_legal_m :
  assume property (@(posedge clk_i) !RUNNING || boundary_legal);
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
      !(push_main && last_valid_q) || placed_after_last);
  after_now_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_main || placed_after_now);
  fixed_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(push_fixed && fixed_valid_q) || fixed_in_order);
  apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(expect_valid && watch_valid_q && !watch_exempt) || watch_apart);

  after_last_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_main && last_valid_q && u_timeline.u_output.out_earliest_q == last_end_q);
  discovery_placed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_main && last_valid_q && expect_data.kind == GRANT_DISCOVERY);
  move_placed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_main && last_valid_q && gate_data.moved);
  fixed_placed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_fixed);
  fixed_after_main_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_fixed && watch_valid_q && !watch_fixed_q && !watch_discovery_q);
  trimmed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refund_valid && watch_valid_q);
  swap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && cal_active_bank_i != active_bank_q && u_timeline.u_release_walker.started_q);
  switch_taken_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_timeline.switch_taken);
  passed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_timeline.u_output.settle && u_timeline.u_output.out_decision_q == 3'd4);

  // Helpers for the induction
  // Only the stopped proof uses them. The bounded check of a running
  // scheduler leaves them to the Verilator run, which keeps the solver on the
  // four properties.
  tail_tracked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING)
      RUNNING || u_timeline.u_output.tail_valid_q == last_valid_q);
  tail_equal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING)
      RUNNING || !last_valid_q || u_timeline.u_output.tail_q == last_end_q);
  now_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) now_q.phase <= LAST_PHASE);
  last_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING)
      !last_valid_q || last_end_q.phase <= LAST_PHASE);
  tail_covers_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) tail_covers_last);
  watch_behind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) watch_behind);
  watch_recent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) watch_recent);
  no_fixed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING)
      RUNNING || (!watch_fixed_q && !fixed_valid_q));
  leads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) !settled_q || leads_match);
  s5_lead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) !u_timeline.u_lead.s5_valid_q || lead_legal(
    u_timeline.u_lead.s5_lead_q
  ));
  place_lead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) !u_timeline.u_place.place_valid_q || lead_legal(
    u_timeline.u_place.place_lead_q
  ));
  s5_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING)
      !u_timeline.u_lead.s5_valid_q || u_timeline.u_lead.s5_rtt_phase_q <= LAST_PHASE);
  place_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING)
      !u_timeline.u_place.place_valid_q || u_timeline.u_place.place_rtt_phase_q <= LAST_PHASE);
  place_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) !u_timeline.u_place.place_valid_q || span_matches);
  responses_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) responses_shape);
  responses_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) responses_phase);
  earliest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING)
      !(started_q && u_timeline.u_place.place_valid_q) || u_timeline.u_place.earliest_now_q == earliest_now);
  calendar_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) RUNNING || calendar_idle);
  no_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || RUNNING) no_frame);
`else
  // Environment
  start_phase_m :
  assume property (@(posedge clk_i) !rst_ni |-> start_time_i.phase <= LAST_PHASE);
  rtt_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) lookup_q[LOOKUP_LATENCY-1] |-> rtt_legal);
  config_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) config_legal);
  config_steady_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> cfg_masked == cfg_masked_q);
  enable_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) enable_legal);
  bank_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) RUNNING |-> bank_legal == 2'b11);
  bank_steady_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) bank_steady == 2'b11);
  swap_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) swap_legal);
  boundary_legal_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) boundary_legal);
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
  `MO_ASSERT(no_overlap_a, push_main && last_valid_q |-> placed_after_last)
  `MO_ASSERT(after_now_a, push_main |-> placed_after_now)
  `MO_ASSERT(fixed_order_a, push_fixed && fixed_valid_q |-> fixed_in_order)
  `MO_ASSERT(apart_a, expect_valid && watch_valid_q && !watch_exempt |-> watch_apart)
  `MO_ASSERT(tail_tracked_a, RUNNING || u_timeline.u_output.tail_valid_q == last_valid_q)
  `MO_ASSERT(tail_equal_a, RUNNING || !last_valid_q || u_timeline.u_output.tail_q == last_end_q)
  `MO_ASSERT(now_phase_a, now_q.phase <= LAST_PHASE)
  `MO_ASSERT(last_phase_a, last_valid_q |-> last_end_q.phase <= LAST_PHASE)
  `MO_ASSERT(tail_covers_last_a, tail_covers_last)
  `MO_ASSERT(watch_behind_a, watch_behind)
  `MO_ASSERT(watch_recent_a, watch_recent)
  `MO_ASSERT(no_fixed_a, RUNNING || (!watch_fixed_q && !fixed_valid_q))
  `MO_ASSERT(leads_a, settled_q |-> leads_match)
  `MO_ASSERT(s5_lead_a, u_timeline.u_lead.s5_valid_q |-> lead_legal(u_timeline.u_lead.s5_lead_q))
  `MO_ASSERT(place_lead_a, u_timeline.u_place.place_valid_q |-> lead_legal(u_timeline.u_place.place_lead_q))
  `MO_ASSERT(place_span_a, u_timeline.u_place.place_valid_q |-> span_matches)
  `MO_ASSERT(s5_phase_a, u_timeline.u_lead.s5_valid_q |-> u_timeline.u_lead.s5_rtt_phase_q <= LAST_PHASE)
  `MO_ASSERT(place_phase_a, u_timeline.u_place.place_valid_q |-> u_timeline.u_place.place_rtt_phase_q <= LAST_PHASE)
  `MO_ASSERT(responses_shape_a, responses_shape)
  `MO_ASSERT(responses_phase_a, responses_phase)
  `MO_ASSERT(earliest_a,
             started_q && u_timeline.u_place.place_valid_q |-> u_timeline.u_place.earliest_now_q == earliest_now)
  `MO_ASSERT(calendar_idle_a, RUNNING || calendar_idle)
  `MO_ASSERT(no_frame_a, no_frame)
  `MO_COVER(after_last_c, push_main && last_valid_q)
  `MO_COVER(after_lapse_c, push_main && !last_valid_q && placed_q)
  `MO_COVER(discovery_placed_c, push_main && expect_data.kind == GRANT_DISCOVERY)
  `MO_COVER(move_placed_c, push_main && gate_data.moved)
  `MO_COVER(fixed_placed_c, push_fixed)
  `MO_COVER(trimmed_c, refund_valid)
`endif

endmodule
