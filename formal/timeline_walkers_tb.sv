// Random legal stimulus for mo_timeline_walkers, so the contract's SVA runs
// in Verilator
module mo_timeline_walkers_tb;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam string NAME = "timeline_walkers";
  localparam int unsigned NUM_LLIDS = 4;
  localparam int unsigned CAL_USED = 2;
  localparam int unsigned CYCLES = 2_000_000;
  localparam int unsigned FRACTION_W = 8;

  logic                                          clk;
  logic                                          rst_n;
  time_t                                         start_time;
  tq_t                                           now_step;
  cfg_t                                          cfg;
  calendar_entry_t [          1:0][CAL_USED-1:0] cal_entries;
  cal_count_t      [          1:0]               cal_counts;
  logic                                          cal_active_bank;
  logic                                          enable;
  logic                                          start;
  logic            [                 3:0]       start_periods;
  time_t                                         tail;
  logic                                          tail_valid;
  logic                                          frontier_wait;
  time_t                                         frontier_need;
  logic                                          release_ready;
  time_t                                         watch_arrival;
  logic            [            QLEN_W-1:0]       watch_bytes;
  logic                                          release_valid;

  mo_timeline_walkers #(
    .NUM_LLIDS(NUM_LLIDS),
    .CAL_USED (CAL_USED)
  ) u_walkers (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .start_time_i     (start_time),
    .now_step_i       (now_step),
    .cfg_i            (cfg),
    .cal_entries_i    (cal_entries),
    .cal_counts_i     (cal_counts),
    .cal_active_bank_i(cal_active_bank),
    .enable_i         (enable),
    .start_i          (start),
    .start_periods_i  (start_periods),
    .tail_i           (tail),
    .tail_valid_i     (tail_valid),
    .frontier_wait_i  (frontier_wait),
    .frontier_need_i  (frontier_need),
    .release_ready_i  (release_ready),
    .watch_arrival_i  (watch_arrival),
    .watch_bytes_i    (watch_bytes),
    .release_valid_o  (release_valid)
  );

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned burst_length(int unsigned bytes);
    longint unsigned length;
    length = ((longint'(bytes) + REPORT_WIRE_BYTES) * longint'(u_walkers.cfg.coding_mult) +
              64'hFFFF) >> 16;
    length += cfg.laser_on_tq + cfg.sync_tq + cfg.laser_off_tq;
    return length > 65_535 ? 65_535 : int'(length);
  endfunction

  // A bank whose entries end with room for a minimum grant before the
  // period's end, so any two banks keep the spacing across a swap
  function automatic void pick_bank(output calendar_entry_t [CAL_USED-1:0] entries,
                                    output cal_count_t count);
    int unsigned period_tq;
    int unsigned min_length;
    int unsigned guard;
    int unsigned phase;
    int unsigned length;
    int unsigned bytes;
    period_tq = cfg.cycle_period >> FRACTION_W;
    min_length = burst_length(cfg.min_grant_bytes);
    guard = cfg.guard_tq;
    entries = '0;
    count = '0;
    phase = $urandom_range(0, period_tq / 4);
    for (int index = 0; index < CAL_USED; index++) begin
      if (chance(15)) begin
        break;
      end
      bytes  = $urandom_range(3_000);
      length = burst_length(bytes);
      if (phase + length + min_length + 2 * guard + 2 > period_tq) begin
        break;
      end
      entries[index].valid = 1'b1;
      entries[index].llid = llid_t'($urandom_range(NUM_LLIDS - 1));
      entries[index].phase_tq = CAL_PHASE_W'(phase);
      entries[index].length_bytes = QLEN_W'(bytes);
      count++;
      if (chance(40)) begin
        phase += length + guard + 1;
      end else begin
        phase += length + min_length + 2 * guard + 2 + $urandom_range(period_tq / 3);
      end
    end
  endfunction

  // Configuration, fixed for the run
  initial begin
    cfg = cfg_t'('0);
    cfg.laser_on_tq = 8'($urandom_range(10));
    cfg.laser_off_tq = 8'($urandom_range(10));
    cfg.sync_tq = 8'($urandom_range(10));
    cfg.guard_tq = 8'($urandom_range(1, 16));
    cfg.proc_margin_tq = 16'($urandom_range(400));
    cfg.gate_lead_tq = 16'($urandom_range(200));
    cfg.coding_mult = 18'h0_0D33;
    cfg.min_grant_bytes = 16'($urandom_range(1_000));
    cfg.cycle_period = 24'($urandom_range(500 << FRACTION_W, 4_000 << FRACTION_W));
    cfg.disc_rtt_range_tq = 16'($urandom_range(400));
    cfg.release_lead_tq = 20'(32'(cfg.disc_rtt_range_tq) + 32'(cfg.proc_margin_tq) +
                              32'(cfg.gate_lead_tq) + 540 + $urandom_range(200));
    pick_bank(cal_entries[0], cal_counts[0]);
    pick_bank(cal_entries[1], cal_counts[1]);
    cal_active_bank = 1'b0;
    start_time.tq = chance(50) ? 32'hFFFF_0000 + $urandom_range(60_000) : $urandom();
    start_time.phase = phase_t'($urandom_range(32'(LAST_PHASE)));
  end

  // Start, time steps, tail and receivers, decided between clock edges
  // The tail moves on as a placement stage would: past a shown block now and
  // then, by a few TQ at other times, and it lapses once now passes it.
  int unsigned cycle;
  int unsigned enable_cycle;
  int unsigned releases;
  int unsigned blocks;
  int unsigned swaps;
  int unsigned rewrites;
  int unsigned watched;

  initial begin
    enable_cycle = 4 + $urandom_range(200);
    releases = 0;
    blocks = 0;
    swaps = 0;
    rewrites = 0;
    watched = 0;
  end

  always @(negedge clk) begin
    calendar_entry_t [CAL_USED-1:0] entries;
    cal_count_t count;
    time_t reach;
    time_t candidate;
    time_t start_cycle;
    if (!rst_n) begin
      enable = 1'b0;
      start = 1'b0;
      start_periods = '0;
      tail = '0;
      tail_valid = 1'b0;
      now_step = '0;
      watch_arrival = time_add(start_time, tq_to_time(32'h4000_0000));
      watch_bytes = '0;
    end else begin
      enable = cycle >= enable_cycle;
      start = 1'b0;
      start_periods = '0;
      if (enable && !u_walkers.started_q && cycle > enable_cycle + 2) begin
        for (int periods = 15; periods >= 1; periods--) begin
          candidate = exact_to_time(u_walkers.grid_q + (TQ_W + 8)'(cfg.cycle_period) *
                                    (TQ_W + 8)'(periods));
          if (!time_before(candidate, u_walkers.horizon_q) &&
              (!tail_valid || !time_before(candidate, time_add(tail, '{tq: '0, phase: 3'd2})))) begin
            start_periods = 4'(periods);
            start_cycle = candidate;
          end
        end
        if (start_periods != '0 && chance(50)) begin
          start = 1'b1;
          if (cal_counts[cal_active_bank] != '0) begin
            watch_arrival = time_add(start_cycle,
                                     tq_to_time(TQ_W'(cal_entries[cal_active_bank][0].phase_tq)));
            watch_bytes = cal_entries[cal_active_bank][0].length_bytes;
            watched++;
          end
        end
      end
      now_step = chance(2) ? tq_t'($urandom_range((32'(cfg.cycle_period) >> FRACTION_W) - 1)) : '0;
      if (tail_valid && time_before(tail, u_walkers.now_q)) begin
        tail_valid = 1'b0;
      end
      if (u_walkers.head_valid && !u_walkers.head_frontier && chance(30)) begin
        reach = u_walkers.head_end;
        if (!tail_valid || time_before(tail, reach)) begin
          tail = reach;
          tail_valid = 1'b1;
        end
      end else if (u_walkers.started_q && !start && chance(5)) begin
        reach = time_add(tail_valid ? tail : u_walkers.horizon_q, tq_to_time($urandom_range(40)));
        tail = reach;
        tail_valid = 1'b1;
      end
      // A waiting request's end lies mostly within a few periods of the
      // reach, and now and then past the walker's limit
      frontier_wait = chance(20);
      frontier_need = time_add(tail_valid && time_before(u_walkers.horizon_q, tail) ? tail :
                               u_walkers.horizon_q,
                               tq_to_time(chance(2) ? $urandom_range(1 << 20) :
                                                      $urandom_range(1 << 14)));
      release_ready = chance(70);
      if (u_walkers.boundary && u_walkers.release_bank_q == u_walkers.active_bank_q &&
          cal_active_bank == u_walkers.active_bank_q && chance(50)) begin
        cal_active_bank = !cal_active_bank;
      end else if (cal_active_bank == u_walkers.active_bank_q &&
                   u_walkers.cal_release_bank == cal_active_bank && chance(1)) begin
        pick_bank(entries, count);
        cal_entries[!cal_active_bank] = entries;
        cal_counts[!cal_active_bank]  = count;
        rewrites++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && release_valid && release_ready) begin
      releases++;
    end
    if (rst_n && u_walkers.head_valid && !u_walkers.head_frontier) begin
      blocks++;
    end
    if (rst_n && u_walkers.switch_taken) begin
      swaps++;
    end
  end

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    if (releases == 0 || blocks == 0 || swaps == 0 || watched == 0 ||
        !u_walkers.u_contract.released_q) begin
      $display("FAIL %s: %0d releases, %0d block cycles, %0d swaps taken, watched reservation %s",
               NAME, releases, blocks, swaps,
               u_walkers.u_contract.released_q ? "released" : "never released");
    end else begin
      $display("PASS %s: %0d releases, %0d block cycles, %0d swaps taken, %0d shadow writes",
               NAME, releases, blocks, swaps, rewrites);
    end
    $finish;
  end

endmodule
