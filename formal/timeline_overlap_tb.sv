// Random legal stimulus for mo_timeline_overlap, so its SVA runs in Verilator
module mo_timeline_overlap_tb #(
  parameter bit    RUNNING = 1'b0,
  parameter bit    CUT     = 1'b0,
  parameter string NAME    = "timeline_overlap"
);
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned NUM_LLIDS = 4;
  localparam int unsigned CAL_USED = 3;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned CYCLES = RUNNING ? 1_000_000 : 300_000;
  // A running scheduler gets long busy spans, so the tail meets the blocks
  localparam int unsigned BUSY_CYCLES = RUNNING ? 1_000 : 24;
  localparam int unsigned QUIET_LIMIT = 60_000;
  // Requests stop once the bursts reach this far ahead of now, well inside
  // the wrapper's backlog limit of 2^25 TQ
  localparam int unsigned BACKLOG_STOP_TQ = RUNNING ? 1 << 13 : 1 << 20;

  logic                                          clk;
  logic                                          rst_n;
  time_t                                         start_time;
  logic            [      TQ_W+7:0]               boundary_offset;
  cfg_t                                          cfg;
  logic                                          grant_valid;
  logic                                          grant_ready;
  grant_req_t                                    grant;
  logic                                          ack_valid;
  logic                                          ack_ready;
  grant_req_t                                    ack;
  logic                                          disc_valid;
  logic                                          disc_ready;
  discovery_req_t                                disc;
  logic                                          move_valid;
  logic                                          move_ready;
  gate_desc_t                                    move;
  logic                                          move_pending;
  logic                                          rtt_ready;
  rtt_t                                          rtt_value;
  logic                                          expect_ready;
  logic                                          gate_ready;
  logic                                          refund_ready;
  exp_index_t                                    expect_index;
  logic                                          watch;
  logic                                          watch_drawn;
  time_t                                         watch_arrival;
  logic            [            QLEN_W-1:0]       watch_bytes;

  logic            [NUM_LLIDS-1:0]               active;
  calendar_entry_t [          1:0][CAL_USED-1:0] cal_entries;
  cal_count_t      [          1:0]               cal_counts;
  cal_starts_t     [          1:0]               cal_block_starts;
  logic                                          cal_active_bank;

  mo_timeline_overlap #(
    .NUM_LLIDS(NUM_LLIDS),
    .RUNNING  (RUNNING),
    .CUT      (CUT),
    .CAL_USED (CAL_USED)
  ) u_props (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .start_time_i     (start_time),
    .boundary_offset_i(boundary_offset),
    .cfg_i            (cfg),
    .active_i         (active),
    .cal_entries_i    (cal_entries),
    .cal_counts_i     (cal_counts),
    .cal_block_starts_i(cal_block_starts),
    .cal_active_bank_i(cal_active_bank),
    .grant_valid_i    (grant_valid),
    .grant_ready_o    (grant_ready),
    .grant_i          (grant),
    .ack_grant_valid_i(ack_valid),
    .ack_grant_ready_o(ack_ready),
    .ack_grant_i      (ack),
    .disc_req_valid_i (disc_valid),
    .disc_req_ready_o (disc_ready),
    .disc_req_i       (disc),
    .move_valid_i     (move_valid),
    .move_ready_o     (move_ready),
    .move_i           (move),
    .move_pending_i   (move_pending),
    .rtt_req_ready_i  (rtt_ready),
    .rtt_value_i      (rtt_value),
    .expect_ready_i   (expect_ready),
    .gate_ready_i     (gate_ready),
    .refund_ready_i   (refund_ready),
    .expect_index_i   (expect_index),
    .watch_i          (watch),
    .watch_arrival_i  (watch_arrival),
    .watch_bytes_i    (watch_bytes)
  );

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  // Random pieces
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic llid_t pick_llid();
    return llid_t'($urandom_range(NUM_LLIDS - 1));
  endfunction

  // Mostly short grants, so the tail often lapses, and now and then a long one
  function automatic bytes_t pick_bytes();
    return chance(99) ? bytes_t'($urandom_range(2_000)) : bytes_t'($urandom());
  endfunction

  function automatic grant_req_t pick_grant(grant_kind_e kind);
    grant_req_t request;
    request = grant_req_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    request.kind = kind;
    request.llid = pick_llid();
    request.total_bytes = (kind == GRANT_DYNAMIC) ? pick_bytes() : '0;
    return request;
  endfunction

  function automatic gate_desc_t pick_move();
    gate_desc_t desc;
    desc = gate_desc_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    desc.kind = chance(80) ? GRANT_DYNAMIC : GRANT_POLL;
    desc.llid = pick_llid();
    desc.length_tq = chance(99) ? 16'($urandom_range(400)) : 16'($urandom());
    // A running scheduler gets moves of the length their bytes give, as the
    // builder returns them, so a long move cannot pass block after block
    if (RUNNING) begin
      desc.total_bytes = desc.kind == GRANT_DYNAMIC ? pick_bytes() : '0;
      desc.length_tq   = 16'(burst_length(32'(desc.total_bytes)));
    end
    return desc;
  endfunction

  // Up to 4 km nearly always, so the last burst passes within the quiet span.
  // A running scheduler keeps every RTT within the discovery range.
  function automatic rtt_t pick_rtt();
    rtt_t rtt;
    if (RUNNING) begin
      rtt.tq = RTT_TQ_W'($urandom_range(32'(cfg.disc_rtt_range_tq)));
    end else begin
      rtt.tq = chance(99) ? RTT_TQ_W'($urandom_range(2_500)) : RTT_TQ_W'($urandom());
    end
    rtt.phase = phase_t'($urandom_range(32'(LAST_PHASE)));
    return rtt;
  endfunction

  // Burst length by the bytes-to-TQ rule
  function automatic int unsigned burst_length(int unsigned bytes);
    longint unsigned length;
    length = ((longint'(bytes) + REPORT_WIRE_BYTES) * longint'(cfg.coding_mult) + 64'hFFFF) >> 16;
    length += cfg.laser_on_tq + cfg.sync_tq + cfg.laser_off_tq;
    return length > 65_535 ? 65_535 : int'(length);
  endfunction

  // A legal calendar bank, built in phase order. Entries are added while the
  // gap across the period's end still holds a minimum grant, and now and then
  // two sit as close as the spacing rule allows, so they form one block.
  function automatic void pick_bank(output calendar_entry_t [CAL_USED-1:0] entries,
                                    output cal_count_t count);
    int unsigned period_tq;
    int unsigned min_length;
    int unsigned guard;
    int unsigned phase;
    int unsigned length;
    int unsigned first;
    int unsigned bytes;
    int unsigned wanted;
    period_tq = cfg.cycle_period >> FRACTION_W;
    min_length = burst_length(cfg.min_grant_bytes);
    guard = cfg.guard_tq;
    entries = '0;
    count = '0;
    wanted = chance(90) ? $urandom_range(1, CAL_USED) : 0;
    // The cut proof takes no reservation at phase 0, see the formal notes
    phase = $urandom_range(period_tq / 4);
    if (CUT && phase == 0) begin
      phase = 1;
    end
    first = phase;
    for (int index = 0; index < int'(wanted); index++) begin
      bytes  = chance(90) ? $urandom_range(1_500) : $urandom_range(20_000);
      length = burst_length(bytes);
      if (phase + length + min_length + 2 * guard + 2 > period_tq + first) begin
        break;
      end
      entries[index].valid = 1'b1;
      entries[index].llid = pick_llid();
      entries[index].phase_tq = CAL_PHASE_W'(phase);
      entries[index].length_bytes = QLEN_W'(bytes);
      count++;
      if (chance(40)) begin
        phase += length + guard + 1;
      end else begin
        phase += length + min_length + 2 * guard + 2 + $urandom_range(period_tq / 3);
      end
      if (phase >= period_tq) begin
        break;
      end
    end
  endfunction

  // Configuration, fixed for the run
  initial begin
    cfg = cfg_t'('0);
    cfg.laser_on_tq = 8'($urandom_range(10));
    cfg.laser_off_tq = 8'($urandom_range(10));
    cfg.sync_tq = 8'($urandom_range(10));
    cfg.guard_tq = 8'(chance(80) ? $urandom_range(1, 16) : $urandom_range(1, 255));
    cfg.proc_margin_tq = 16'($urandom_range(2_500));
    cfg.gate_lead_tq = 16'($urandom_range(300));
    cfg.coding_mult = chance(80) ? 18'($urandom_range(18'h0_0800, 18'h0_1000)) :
      18'($urandom_range(1, 18'h3_FFFF));
    cfg.trim_bytes_per_tq = 32'(((64'd1 << 32) / 64'(cfg.coding_mult)) > 64'hFFFF_FFFF ?
                                64'hFFFF_FFFF : (64'd1 << 32) / 64'(cfg.coding_mult));
    cfg.min_grant_bytes = 16'($urandom_range(1_000));
    cfg.cycle_period = 24'($urandom_range(4_096 << FRACTION_W, 6_000 << FRACTION_W));
    cfg.disc_rtt_range_tq = 16'($urandom_range(2_500));
    cfg.release_lead_tq = 20'(32'(cfg.disc_rtt_range_tq) + 32'(cfg.proc_margin_tq) +
                              32'(cfg.gate_lead_tq) + 540 + $urandom_range(1_000));
    if (RUNNING) begin
      do begin
        pick_bank(cal_entries[0], cal_counts[0]);
      end while (cal_counts[0] == '0);
      pick_bank(cal_entries[1], cal_counts[1]);
    end else begin
      cal_entries = '0;
      cal_counts  = '0;
    end
    cal_active_bank = 1'b0;
    active = '1;
    boundary_offset = (TQ_W + 8)'($urandom_range(32'(cfg.cycle_period) - 256));
    start_time.tq = chance(50) ? 32'hFFFF_F000 + $urandom_range(4_000) : $urandom();
    start_time.phase = phase_t'($urandom_range(32'(LAST_PHASE)));
  end

  // Busy spans, each followed by a quiet one that lasts until the last burst
  // has passed
  int unsigned cycle;
  int unsigned span_cycle;
  logic        busy;
  tq_t         backlog;

  assign backlog = u_props.last_valid_q ? time_sub(u_props.last_end_q, u_props.now_q).tq : '0;
  assign busy = span_cycle < BUSY_CYCLES && backlog < BACKLOG_STOP_TQ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_cycle <= 0;
    end else if (span_cycle >= BUSY_CYCLES + QUIET_LIMIT ||
                 (span_cycle >= BUSY_CYCLES && !u_props.last_valid_q && !u_props.u_timeline.u_output.out_valid_q)) begin
      span_cycle <= 0;
    end else begin
      span_cycle <= span_cycle + 1;
    end
  end

  // Block starts drawn afresh every cycle, as the proof leaves them free
  always_ff @(posedge clk) begin
    cal_block_starts <= {$urandom(), $urandom()};
  end

  // Requests, each held until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid  <= 1'b0;
      ack_valid    <= 1'b0;
      disc_valid   <= 1'b0;
      move_valid   <= 1'b0;
      move_pending <= 1'b0;
      grant        <= pick_grant(GRANT_DYNAMIC);
      ack          <= pick_grant(GRANT_REG_ACK);
      disc         <= '0;
      move         <= pick_move();
    end else begin
      if (!grant_valid || grant_ready) begin
        grant_valid <= busy && chance(50);
        grant       <= pick_grant(chance(80) ? GRANT_DYNAMIC : GRANT_POLL);
      end
      if (!ack_valid || ack_ready) begin
        ack_valid <= busy && chance(10);
        ack       <= pick_grant(GRANT_REG_ACK);
      end
      if (!disc_valid || disc_ready) begin
        disc_valid     <= busy && chance(5);
        disc.length_tq <= chance(99) ? 16'($urandom_range(2_000)) : 16'($urandom());
      end
      if (!move_valid || move_ready) begin
        move_valid <= busy && chance(5);
        move       <= pick_move();
      end
      move_pending <= busy && chance(5);
    end
  end

  // Watched reservation of the contract, the first one after the walkers'
  // start. Before that no head is shown, so the contract's record of it
  // starts clean.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_arrival <= time_add(start_time, tq_to_time(32'h4000_0000));
      watch_bytes   <= '0;
    end else if (u_props.u_timeline.walkers_start && cal_counts[cal_active_bank] != '0) begin
      watch_arrival <= time_add(exact_to_time(u_props.u_timeline.search_q),
                                tq_to_time(TQ_W'(cal_entries[cal_active_bank][0].phase_tq)));
      watch_bytes   <= cal_entries[cal_active_bank][0].length_bytes;
    end
  end

  // The wrapper watches every trimmed grant, because it ends next to a block,
  // and one in ten of the other bursts
  assign watch = u_props.refund_valid || watch_drawn;

  // Receivers and the RTT table
  always_ff @(posedge clk) begin
    rtt_ready    <= chance(70);
    rtt_value    <= pick_rtt();
    expect_ready <= chance(80);
    gate_ready   <= chance(80);
    refund_ready <= chance(80);
    expect_index <= exp_index_t'($urandom());
    watch_drawn  <= chance(10);
    if (chance(1)) begin
      active[$urandom_range(NUM_LLIDS-1)] <= chance(80);
    end
  end

  // Scheduler start, table swaps and shadow writes
  // They are decided between clock edges, because a swap must fall on a
  // boundary pulse and a write must wait until the walkers have left the bank.
  int unsigned enable_cycle;
  int unsigned swaps;

  initial begin
    enable_cycle = 10 + $urandom_range(3_000);
    swaps = 0;
  end

  always @(negedge clk) begin
    calendar_entry_t [CAL_USED-1:0] entries;
    cal_count_t count;
    if (RUNNING && rst_n) begin
      if (cycle >= enable_cycle) begin
        cfg.sched_enable = 1'b1;
      end
      if (u_props.boundary && u_props.release_bank_q == u_props.active_bank_q &&
          cal_active_bank == u_props.active_bank_q && chance(
          50
        )) begin
        cal_active_bank = !cal_active_bank;
        swaps++;
      end else if (cal_active_bank == u_props.active_bank_q &&
                   u_props.cal_release_bank == cal_active_bank && chance(
          1
        )) begin
        pick_bank(entries, count);
        cal_entries[!cal_active_bank] = entries;
        cal_counts[!cal_active_bank]  = count;
      end
    end
  end

  // Every pair of bursts against each other, a discovery window and a
  // reservation excepted
  typedef struct {
    time_t       arrival;
    time_t       finish;
    grant_kind_e kind;
  } burst_t;

  burst_t      bursts       [$];
  burst_t      pushed;
  int unsigned fixed_pushed;
  int unsigned trimmed;
  int unsigned passed;
  int unsigned clashes;

  always @(posedge clk) begin
    if (rst_n && u_props.settled_q && u_props.u_timeline.u_output.settle &&
        u_props.u_timeline.u_output.out_decision_q == 3'd4) begin
      passed++;
    end
    if (rst_n && u_props.refund_valid) begin
      trimmed++;
    end
    if (rst_n && u_props.expect_valid) begin
      pushed.arrival = u_props.expect_data.arrival;
      pushed.finish  = u_props.burst_end;
      pushed.kind    = u_props.expect_data.kind;
      if (pushed.kind == GRANT_FIXED) begin
        fixed_pushed++;
      end
      foreach (bursts[index]) begin
        if (!((pushed.kind == GRANT_DISCOVERY && bursts[index].kind == GRANT_FIXED) ||
              (pushed.kind == GRANT_FIXED && bursts[index].kind == GRANT_DISCOVERY)) &&
            time_before(
            pushed.arrival, bursts[index].finish
          ) && time_before(
            bursts[index].arrival, pushed.finish
          )) begin
          if (clashes < 10) begin
            $display("%%Error: %s: %s at %0d.%0d clashes with %s at %0d.%0d", NAME,
                     pushed.kind.name(), pushed.arrival.tq, pushed.arrival.phase,
                     bursts[index].kind.name(), bursts[index].arrival.tq,
                     bursts[index].arrival.phase);
          end
          clashes++;
        end
      end
      bursts.push_back(pushed);
    end
    while (bursts.size() != 0 && time_before(
      time_add(bursts[0].finish, tq_to_time(100_000)), u_props.now_q
    )) begin
      void'(bursts.pop_front());
    end
  end

  // Run
  int unsigned at_tail;
  int unsigned at_now;

  always @(posedge clk) begin
    if (rst_n && u_props.push_main) begin
      if (u_props.last_valid_q || !u_props.placed_q) begin
        at_tail++;
      end else begin
        at_now++;
      end
    end
  end

  initial begin
    at_tail = 0;
    at_now = 0;
    fixed_pushed = 0;
    trimmed = 0;
    passed = 0;
    clashes = 0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    if (at_tail == 0 || at_now == 0 || clashes != 0 ||
        (RUNNING && (fixed_pushed == 0 || trimmed == 0 || passed == 0))) begin
      $display(
        "FAIL %s: %0d clashes, %0d bursts after the last one, %0d after a lapse, %0d fixed, %0d trimmed, %0d passes",
        NAME, clashes, at_tail, at_now, fixed_pushed, trimmed, passed);
    end else if (RUNNING) begin
      $display(
        "PASS %s: %0d main bursts after the last one, %0d after a lapse, %0d fixed, %0d trimmed, %0d passes, %0d swaps",
        NAME, at_tail, at_now, fixed_pushed, trimmed, passed, swaps);
    end else begin
      $display("PASS %s: %0d bursts placed after the last one, %0d after a lapse", NAME, at_tail,
               at_now);
    end
    $finish;
  end

endmodule
