// Non-overlap of placed bursts and reservations, around mo_timeline
module mo_timeline_overlap
  import mo_pkg::*;
  import mo_reg_pkg::*;
  import mo_timeline_pkg::*;
#(
  parameter int unsigned NUM_LLIDS = 4,
  parameter bit          RUNNING   = 1'b0,
  parameter bit          CUT       = 1'b0,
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
  input  logic                                          watch_i,
  input  time_t                                         watch_arrival_i,
  input  logic            [            QLEN_W-1:0]       watch_bytes_i
);

  `include "mo_assert.svh"

  // We hold the environment to a backlog below 2^25 TQ, and in the cut proof
  // the tail too, which a grant passing block after block can move on. Every
  // LLID has at most one burst in service and a burst is at most 65,535 TQ
  // plus the guard, so 256 LLIDs stay below that. Without a bound the tail
  // could run 2^31 TQ ahead of now, where the signed time compare wraps.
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

  // Walker contract at the cut
  // With the walkers cut, the placement proof holds their outputs to the
  // contract that the walker proof asserts. A main burst is checked against
  // the fixed burst of the watched reservation only, which the solver picks
  // freely, so every reservation is checked. The output stage names it by
  // the A* and bytes it holds.
  localparam time_t TWO_CYCLES = '{tq: '0, phase: 3'd2};

  logic watch_reservation_q;
  logic reservation_push;

  if (CUT) begin : g_contract
    mo_timeline_contract #(
      .GUARANTEE(1'b0)
    ) u_contract (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .now_i            (now_q),
      .tail_i           (u_timeline.tail),
      .tail_valid_i     (u_timeline.tail_valid),
      .walkers_start_i  (u_timeline.walkers_start),
      .head_valid_i     (u_timeline.head_valid),
      .head_frontier_i  (u_timeline.head_frontier),
      .head_start_i     (u_timeline.head_start),
      .head_end_i       (u_timeline.head_end),
      .release_valid_i  (u_timeline.release_valid),
      .release_ready_i  (u_timeline.release_ready),
      .release_llid_i   (u_timeline.release_llid),
      .release_bytes_i  (u_timeline.release_bytes),
      .release_arrival_i(u_timeline.release_arrival),
      .watch_arrival_i  (watch_arrival_i),
      .watch_bytes_i    (watch_bytes_i)
    );

    // The output stage holds a fixed grant with its A* as the earliest time
    assign reservation_push = u_contract.released_q && !u_contract.expired_q &&
        u_timeline.u_output.out_earliest_q == watch_arrival_i &&
        u_timeline.u_output.out_desc_q.total_bytes == bytes_t'(watch_bytes_i);
  end else begin : g_no_contract
    assign reservation_push = 1'b0;
  end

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
  assign backlog_legal = (!last_valid_q || time_before(
    last_end_q, now_q
  ) || backlog_tq < BACKLOG_LIMIT_TQ) && (!CUT || !u_timeline.tail_valid || time_before(
    u_timeline.tail, now_q
  ) || time_sub(
    u_timeline.tail, now_q
  ).tq < BACKLOG_LIMIT_TQ);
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

  assign watch_exempt = watch_fixed_q ? expect_data.kind == GRANT_DISCOVERY ||
      (CUT && !watch_reservation_q && expect_data.kind != GRANT_FIXED) :
      expect_data.kind == GRANT_FIXED && (watch_discovery_q || (CUT && !reservation_push));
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
      watch_reservation_q <= 1'b0;
    end else if (expect_valid && watch_i) begin
      watch_valid_q     <= 1'b1;
      watch_reservation_q <= reservation_push;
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

  // Helpers of the cut proof
  // The first group ties the placement pipeline to the watched reservation.
  // While it is pending, a burst in the output stage ends before it, and
  // once the tail or now has passed it, every burst starts after it. The
  // second group keeps the release path in release order, with every
  // stage's A*, length and end as the release gave them.
  if (CUT) begin : g_cut_helpers
    localparam int unsigned STAGES = 5;

    function automatic time_t extent_of(cfg_t cfg_value, time_t arrival, bytes_t bytes);
      return time_add(arrival, '{tq: TQ_W'(burst_length(cfg_value, bytes)) +
                                     TQ_W'(cfg_value.guard_tq), phase: TWO_CYCLES.phase});
    endfunction

    function automatic logic shortly_before(time_t value, time_t reference);
      return time_before(value, reference) && time_sub(reference, value).tq < (1 << 30);
    endfunction

    function automatic logic within_two(time_t arrival, time_t scheduled);
      time_t offset;
      offset = time_sub(time_add(arrival, TWO_CYCLES), scheduled);
      return offset.tq == '0 && offset.phase <= 3'd4;
    endfunction

    time_t reservation_start;
    time_t reservation_end;
    logic  live;
    logic  pending;

    assign reservation_start = g_contract.u_contract.watch_start;
    assign reservation_end = g_contract.u_contract.watch_end;
    assign live = g_contract.u_contract.started_q && !g_contract.u_contract.violated_q &&
        !g_contract.u_contract.expired_q;
    assign pending = live && !g_contract.u_contract.covered_q;

    function automatic logic clear_of(time_t start, time_t finish, time_t reserved_start,
                                      time_t reserved_end);
      return !time_before(reserved_start, finish) || !time_before(start, reserved_end);
    endfunction

    // Output stage against the reservation
    gate_desc_t out_desc;
    decision_e  out_decision;
    logic       out_main;
    logic       out_clear;
    logic       trim_clear;
    logic       pass_clear;
    logic       covered_ahead;
    logic       watch_clear;

    assign out_desc = u_timeline.u_output.out_desc_q;
    assign out_decision = u_timeline.u_output.out_decision_q;
    assign out_main = u_timeline.u_output.out_valid_q && !u_timeline.u_output.out_fixed_q &&
        out_desc.kind != GRANT_DISCOVERY;
    assign out_clear = !live || !out_main || out_decision != DECIDE_PUSH || clear_of(
      out_desc.arrival, u_timeline.u_output.out_tail_q, reservation_start, reservation_end
    );
    assign trim_clear = !live || !out_main || out_decision != DECIDE_TRIM ||
        !time_before(out_desc.arrival, reservation_end) ||
        (!time_before(reservation_start, u_timeline.u_output.out_head_start_q) &&
         clear_of(u_timeline.u_output.out_tail_q, u_timeline.u_output.out_tail_q,
                  reservation_start, reservation_end));
    assign pass_clear = !live || !out_main || out_decision != DECIDE_PASS || clear_of(
      u_timeline.u_output.out_tail_q, u_timeline.u_output.out_tail_q, reservation_start,
      reservation_end
    );
    assign covered_ahead = !live || !g_contract.u_contract.covered_q ||
        (u_timeline.tail_valid && !time_before(u_timeline.tail, reservation_end)) ||
        !time_before(now_q, reservation_end);
    assign watch_clear = !live || !watch_valid_q || watch_fixed_q || watch_discovery_q ||
        clear_of(watch_start_q, watch_end_q, reservation_start, reservation_end);

    // A result in the output stage ends within 2^23 TQ of the later of the
    // tail and now, and a request there was placed no earlier than now less
    // the longest a trim holds the stage
    time_t reach;
    logic  out_near;

    assign reach = u_timeline.tail_valid && time_before(now_q, u_timeline.tail) ?
        u_timeline.tail : now_q;
    assign out_near = !u_timeline.u_output.out_valid_q || (time_before(
      u_timeline.u_output.out_tail_q, time_add(reach, tq_to_time(32'd1 << 23))
    ) && !time_before(
      u_timeline.u_output.out_tail_q, time_sub(now_q, tq_to_time(32'd1 << 24))
    ) && (u_timeline.u_output.out_fixed_q || !time_before(
      out_desc.arrival, time_sub(now_q, tq_to_time(32'd1024))
    )));

    // The tail never moves back while it is valid, as the walkers assume, and
    // the result in the output stage is never behind it
    time_t tail_q;
    logic  tail_valid_q;
    logic  tail_forward;

    always_ff @(posedge clk_i) begin
      tail_q       <= u_timeline.tail;
      tail_valid_q <= u_timeline.tail_valid && rst_ni;
    end

    assign tail_forward = (!tail_valid_q || !u_timeline.tail_valid ||
                           !time_before(u_timeline.tail, tail_q)) &&
        (!u_timeline.u_output.out_valid_q || !u_timeline.tail_valid ||
         !time_before(u_timeline.u_output.out_tail_q, u_timeline.tail));

    // Trimmed burst within the room before its block
    logic trim_fits;
    logic trim_state;
    logic trim_room;

    assign trim_state = (!u_timeline.u_output.trimming_q ||
                         (u_timeline.u_output.out_valid_q && !u_timeline.u_output.out_fixed_q &&
                          out_decision == DECIDE_TRIM)) &&
        (!u_timeline.u_output.trim_result_q || u_timeline.u_output.trimming_q) &&
        (u_timeline.u_output.u_trim.step_q & (u_timeline.u_output.u_trim.step_q - 1'b1)) == '0 &&
        !(u_timeline.u_output.u_trim.step_q != '0 && u_timeline.u_output.u_trim.length_busy_q) &&
        ((u_timeline.u_output.u_trim.step_q == '0 && !u_timeline.u_output.u_trim.length_busy_q) ||
         (u_timeline.u_output.trimming_q && !u_timeline.u_output.trim_result_q));
    logic trim_span_settled;

    assign trim_span_settled = 32'(enable_wait_q) < ENABLE_SETTLE_CYCLES || u_timeline.trim_span_q ==
        TQ_W'(burst_length(cfg, BYTES_W'(cfg.min_grant_bytes))) + TQ_W'(cfg.guard_tq);

    assign trim_room = (!u_timeline.u_output.trimming_q || u_timeline.u_output.u_trim.room_q ==
                        time_sub(u_timeline.u_output.out_head_start_q, out_desc.arrival).tq) &&
        (!u_timeline.u_output.out_valid_q || u_timeline.u_output.out_fixed_q ||
         out_decision != DECIDE_TRIM ||
         (!time_before(u_timeline.u_output.out_head_start_q,
                       time_add(out_desc.arrival, tq_to_time(u_timeline.trim_span_q))) &&
          !time_before(u_timeline.u_output.out_tail_q, u_timeline.u_output.out_head_start_q)));

    assign trim_fits = !u_timeline.u_output.trim_result || !time_before(
      u_timeline.u_output.out_head_start_q,
      time_add(out_desc.arrival, tq_to_time(TQ_W'(u_timeline.u_output.trim_length_tq) +
                                            TQ_W'(cfg.guard_tq)))
    );

    // Release path, oldest stage first
    logic   [STAGES-1:0] held;
    time_t  [STAGES-1:0] scheduled;
    bytes_t [STAGES-1:0] bytes;
    time_t  [STAGES-1:0] extent;
    logic                path_ordered;
    logic                path_after_pushed;
    logic                path_before_last;
    logic                youngest_held;
    time_t               youngest_end;
    logic                youngest_last;
    logic                pushed_before_last;
    logic                watch_fixed_behind;

    assign held = {u_timeline.u_release_path.a_valid_q, u_timeline.u_release_path.b_valid_q,
                   u_timeline.u_release_path.c_valid_q, u_timeline.u_release_path.d_valid_q,
                   u_timeline.u_output.out_valid_q && u_timeline.u_output.out_fixed_q};
    assign scheduled = {u_timeline.u_release_path.a_desc_q.arrival,
                        u_timeline.u_release_path.b_desc_q.arrival,
                        u_timeline.u_release_path.c_desc_q.arrival,
                        u_timeline.u_release_path.d_desc_q.arrival,
                        u_timeline.u_output.out_earliest_q};
    assign bytes = {u_timeline.u_release_path.a_desc_q.total_bytes,
                    u_timeline.u_release_path.b_desc_q.total_bytes,
                    u_timeline.u_release_path.c_desc_q.total_bytes,
                    u_timeline.u_release_path.d_desc_q.total_bytes, out_desc.total_bytes};

    always_comb begin
      for (int stage = 0; stage < STAGES; stage++) begin
        extent[stage] = extent_of(cfg, scheduled[stage], bytes[stage]);
      end
      path_ordered = 1'b1;
      path_after_pushed = 1'b1;
      path_before_last = 1'b1;
      youngest_held = 1'b0;
      youngest_end = '0;
      for (int older = 0; older < STAGES; older++) begin
        for (int younger = older + 1; younger < STAGES; younger++) begin
          if (held[older] && held[younger] && shortly_before(
                  scheduled[younger], time_add(extent[older], TWO_CYCLES))) begin
            path_ordered = 1'b0;
          end
        end
        if (held[older] && scheduled[older].phase > LAST_PHASE) begin
          path_ordered = 1'b0;
        end
        if (held[older] && fixed_valid_q && shortly_before(
                time_sub(scheduled[older], TWO_CYCLES), fixed_end_q)) begin
          path_after_pushed = 1'b0;
        end
        // The youngest release in the path is the last one the walkers gave
        if (held[older] && (!g_contract.u_contract.last_valid_q || shortly_before(
                g_contract.u_contract.last_end_q, time_add(extent[older], TWO_CYCLES)))) begin
          path_before_last = 1'b0;
        end
        if (held[older]) begin
          youngest_held = 1'b1;
          youngest_end = time_add(extent[older], TWO_CYCLES);
        end
      end
    end

    // Every reservation in the path is released at most 2^21 TQ ahead of its
    // A*, and the environment never holds one for 2^23 TQ, so a fixed burst
    // is pushed well before the watched bursts lapse
    localparam int unsigned AHEAD_TQ = 1 << 22;
    localparam int unsigned STALL_TQ = 1 << 23;

    logic path_recent;
    logic path_ahead;
    logic ends_ahead;

    always_comb begin
      path_recent = 1'b1;
      path_ahead = 1'b1;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (held[stage] && !time_before(time_sub(now_q, tq_to_time(STALL_TQ)), scheduled[stage])) begin
          path_recent = 1'b0;
        end
        if (held[stage] && !time_before(scheduled[stage], time_add(now_q, tq_to_time(AHEAD_TQ)))) begin
          path_ahead = 1'b0;
        end
      end
    end

    assign ends_ahead = (!fixed_valid_q || time_before(fixed_end_q, time_add(now_q, tq_to_time(2 * AHEAD_TQ)))) &&
        (!g_contract.u_contract.last_valid_q ||
         time_before(g_contract.u_contract.last_end_q, time_add(now_q, tq_to_time(2 * AHEAD_TQ))));

    assign youngest_last = !youngest_held || g_contract.u_contract.last_end_q == youngest_end;

    assign pushed_before_last = !fixed_valid_q || (g_contract.u_contract.last_valid_q &&
        !shortly_before(time_sub(g_contract.u_contract.last_end_q, TWO_CYCLES), fixed_end_q));
    assign watch_fixed_behind = (!watch_valid_q || !watch_fixed_q ||
                                 (fixed_valid_q && !time_before(fixed_end_q, watch_end_q))) &&
        (!watch_valid_q || (!time_before(watch_end_q, watch_start_q) &&
                            time_sub(watch_end_q, watch_start_q).tq < (1 << 17) &&
                            time_before(watch_end_q, time_add(now_q, tq_to_time(32'd1 << 26)))));

    // Stage contents
    logic stage_c_exact;
    logic stage_d_exact;
    logic out_fixed_exact;

    logic path_fixed;

    assign path_fixed =
        (!u_timeline.u_release_path.a_valid_q || u_timeline.u_release_path.a_desc_q.kind == GRANT_FIXED) &&
        (!u_timeline.u_release_path.b_valid_q || u_timeline.u_release_path.b_desc_q.kind == GRANT_FIXED) &&
        (!u_timeline.u_release_path.c_valid_q || u_timeline.u_release_path.c_desc_q.kind == GRANT_FIXED);

    assign stage_c_exact = !u_timeline.u_release_path.c_valid_q ||
        (u_timeline.u_release_path.c_desc_q.length_tq == burst_length(cfg, bytes[2]) &&
         u_timeline.u_release_path.c_rtt_q.phase <= LAST_PHASE &&
         u_timeline.u_release_path.c_delta_q == time_sub(scheduled[2],
                                                         rtt_to_time(u_timeline.u_release_path.c_rtt_q)));
    assign stage_d_exact = !u_timeline.u_release_path.d_valid_q ||
        (u_timeline.u_release_path.d_desc_q.length_tq == burst_length(cfg, bytes[1]) &&
         u_timeline.u_release_path.d_rtt_q.phase <= LAST_PHASE &&
         u_timeline.u_release_path.d_end_q == extent[1] &&
         within_two(u_timeline.u_release_path.desc_o.arrival, scheduled[1]) &&
         u_timeline.u_release_path.desc_o.kind == GRANT_FIXED);
    assign out_fixed_exact = !held[0] ||
        (out_desc.length_tq == burst_length(cfg, bytes[0]) &&
         within_two(out_desc.arrival, scheduled[0]) && out_desc.kind == GRANT_FIXED &&
         !time_before(u_timeline.u_output.out_tail_q, extent[0]) &&
         (out_decision == DECIDE_PUSH || out_decision == DECIDE_SILENT));

    // Lengths of the releases in stages A and B, in the FIFO or on their way
    logic [1:0] lengths_out;
    logic [1:0] lengths_owed;
    logic       lengths_exact;

    assign lengths_out = 2'(u_timeline.u_release_path.u_length.valid_q[0]) +
        2'(u_timeline.u_release_path.u_length.valid_q[1]) +
        2'(u_timeline.u_release_path.u_length.valid_q[2]);
    assign lengths_owed = 2'(u_timeline.u_release_path.a_valid_q) +
        2'(u_timeline.u_release_path.b_valid_q);

    always_comb begin
      logic [DUR_TQ_W-1:0] oldest;
      logic [DUR_TQ_W-1:0] second;
      oldest = u_timeline.u_release_path.u_lengths.data_q[u_timeline.u_release_path.u_lengths.read_ptr_q];
      second = u_timeline.u_release_path.u_lengths.data_q[!u_timeline.u_release_path.u_lengths.read_ptr_q];
      lengths_exact = 2'(u_timeline.u_release_path.u_lengths.count_q) + lengths_out == lengths_owed &&
          u_timeline.u_release_path.u_lengths.count_q <= 2'd2;
      if (u_timeline.u_release_path.b_valid_q && u_timeline.u_release_path.u_lengths.count_q != '0 &&
          oldest != burst_length(cfg, bytes[3])) begin
        lengths_exact = 1'b0;
      end
      if (u_timeline.u_release_path.a_valid_q && lengths_out == '0) begin
        if (u_timeline.u_release_path.b_valid_q ? second != burst_length(cfg, bytes[4]) :
            oldest != burst_length(cfg, bytes[4])) begin
          lengths_exact = 1'b0;
        end
      end
    end

    // FIFO shapes and the RTTs held for releases
    logic fifos_shape;
    logic release_rtts_legal;

    assign fifos_shape = u_timeline.u_release_path.u_lengths.write_ptr_q ==
        u_timeline.u_release_path.u_lengths.read_ptr_q + 1'(u_timeline.u_release_path.u_lengths.count_q) &&
        u_timeline.u_release_path.u_lengths.pop_valid_q == (u_timeline.u_release_path.u_lengths.count_q != '0) &&
        (!u_timeline.u_release_path.u_lengths.push_ready_q || u_timeline.u_release_path.u_lengths.count_q != 2'd2) &&
        u_timeline.u_release_path.u_responses.count_q <= 2'd2 &&
        u_timeline.u_release_path.u_responses.write_ptr_q ==
        u_timeline.u_release_path.u_responses.read_ptr_q + 1'(u_timeline.u_release_path.u_responses.count_q) &&
        u_timeline.u_release_path.u_responses.pop_valid_q == (u_timeline.u_release_path.u_responses.count_q != '0) &&
        (!u_timeline.u_release_path.u_responses.push_ready_q || u_timeline.u_release_path.u_responses.count_q != 2'd2) &&
        u_timeline.u_release_path.u_owners.count_q <= 4'd8 &&
        u_timeline.u_release_path.u_owners.write_ptr_q ==
        u_timeline.u_release_path.u_owners.read_ptr_q + 3'(u_timeline.u_release_path.u_owners.count_q) &&
        u_timeline.u_release_path.u_owners.pop_valid_q == (u_timeline.u_release_path.u_owners.count_q != '0) &&
        u_timeline.u_release_path.u_owners.count_q == 4'(lookup_q[0]) + 4'(lookup_q[1]);

    always_comb begin
      rtt_t held_rtt;
      release_rtts_legal = 1'b1;
      for (int unsigned offset = 0; offset < 2; offset++) begin
        held_rtt = u_timeline.u_release_path.u_responses.data_q[u_timeline.u_release_path.u_responses.read_ptr_q+1'(offset)];
        if (offset < 32'(u_timeline.u_release_path.u_responses.count_q) &&
            held_rtt.phase > LAST_PHASE) begin
          release_rtts_legal = 1'b0;
        end
      end
    end

`ifdef FORMAL
    res_out_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_clear);
    res_trim_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trim_clear);
    res_pass_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_clear);
    res_covered_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) covered_ahead);
    res_watch_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) watch_clear);
    trim_fits_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trim_fits);
    tail_forward_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tail_forward);
    out_near_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_near);
    trim_state_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trim_state);
    trim_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trim_room);
    trim_span_settled_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trim_span_settled);
    path_ordered_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) path_ordered);
    path_after_pushed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) path_after_pushed);
    path_before_last_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) path_before_last);
    youngest_last_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) youngest_last);
    pushed_before_last_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pushed_before_last);
    watch_fixed_behind_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) watch_fixed_behind);
    path_recent_m :
    assume property (@(posedge clk_i) !rst_ni || path_recent);
    path_ahead_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) path_ahead);
    ends_ahead_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ends_ahead);
    path_fixed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) path_fixed);
    stage_c_exact_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_c_exact);
    stage_d_exact_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_d_exact);
    out_fixed_exact_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_fixed_exact);
    lengths_exact_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lengths_exact);
    fifos_shape_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fifos_shape);
    release_rtts_legal_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_rtts_legal);
`else
    `MO_ASSERT(res_out_a, out_clear)
    `MO_ASSERT(res_trim_a, trim_clear)
    `MO_ASSERT(res_pass_a, pass_clear)
    `MO_ASSERT(res_covered_a, covered_ahead)
    `MO_ASSERT(res_watch_a, watch_clear)
    `MO_ASSERT(trim_fits_a, trim_fits)
    `MO_ASSERT(tail_forward_a, tail_forward)
    `MO_ASSERT(out_near_a, out_near)
    `MO_ASSERT(trim_state_a, trim_state)
    `MO_ASSERT(trim_room_a, trim_room)
    `MO_ASSERT(trim_span_settled_a, trim_span_settled)
    `MO_ASSERT(path_ordered_a, path_ordered)
    `MO_ASSERT(path_after_pushed_a, path_after_pushed)
    `MO_ASSERT(path_before_last_a, path_before_last)
    `MO_ASSERT(youngest_last_a, youngest_last)
    `MO_ASSERT(pushed_before_last_a, pushed_before_last)
    `MO_ASSERT(watch_fixed_behind_a, watch_fixed_behind)
    `MO_ASSERT(path_recent_m, path_recent)
    `MO_ASSERT(path_ahead_a, path_ahead)
    `MO_ASSERT(ends_ahead_a, ends_ahead)
    `MO_ASSERT(path_fixed_a, path_fixed)
    `MO_ASSERT(stage_c_exact_a, stage_c_exact)
    `MO_ASSERT(stage_d_exact_a, stage_d_exact)
    `MO_ASSERT(out_fixed_exact_a, out_fixed_exact)
    `MO_ASSERT(lengths_exact_a, lengths_exact)
    `MO_ASSERT(fifos_shape_a, fifos_shape)
    `MO_ASSERT(release_rtts_legal_a, release_rtts_legal)
`endif
  end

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
  passed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_timeline.u_output.settle && u_timeline.u_output.out_decision_q == 3'd4);

  // With the walkers cut, a swap is covered in the walker proof, and here a
  // main burst is compared with the watched reservation's fixed burst
  if (CUT) begin : g_cut_covers
    reservation_checked_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        push_fixed && reservation_push && watch_valid_q && !watch_fixed_q && !watch_discovery_q);
  end else begin : g_calendar_covers
    swap_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        started_q && cal_active_bank_i != active_bank_q && u_timeline.u_release_walker.started_q);
    switch_taken_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) u_timeline.switch_taken);
  end

  // Helpers for the induction
  // Only the stopped proof uses them. The bounded check of a running
  // scheduler leaves them to the Verilator run, which keeps the solver on the
  // four properties.
  tail_tracked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT))
      RUNNING || u_timeline.u_output.tail_valid_q == last_valid_q);
  tail_equal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT))
      RUNNING || !last_valid_q || u_timeline.u_output.tail_q == last_end_q);
  now_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) now_q.phase <= LAST_PHASE);
  last_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT))
      !last_valid_q || last_end_q.phase <= LAST_PHASE);
  tail_covers_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) tail_covers_last);
  watch_behind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) watch_behind);
  watch_recent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) watch_recent);
  no_fixed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT))
      RUNNING || (!watch_fixed_q && !fixed_valid_q));
  leads_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) !settled_q || leads_match);
  s5_lead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) !u_timeline.u_lead.s5_valid_q || lead_legal(
    u_timeline.u_lead.s5_lead_q
  ));
  place_lead_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) !u_timeline.u_place.place_valid_q || lead_legal(
    u_timeline.u_place.place_lead_q
  ));
  s5_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT))
      !u_timeline.u_lead.s5_valid_q || u_timeline.u_lead.s5_rtt_phase_q <= LAST_PHASE);
  place_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT))
      !u_timeline.u_place.place_valid_q || u_timeline.u_place.place_rtt_phase_q <= LAST_PHASE);
  place_span_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) !u_timeline.u_place.place_valid_q || span_matches);
  responses_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) responses_shape);
  responses_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) responses_phase);
  earliest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT))
      !(started_q && u_timeline.u_place.place_valid_q) || u_timeline.u_place.earliest_now_q == earliest_now);
  calendar_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) RUNNING || calendar_idle);
  no_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || (RUNNING && !CUT)) no_frame);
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
