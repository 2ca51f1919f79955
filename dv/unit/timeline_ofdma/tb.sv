// Unit test of mo_timeline in the OFDMA build: frames, discovery windows and
// reservation frames
module tb_timeline_ofdma;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned MOVE_EXTRA_TQ = 480;
  localparam int unsigned FRAMES = 4_000;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam longint EXACT_MOD = longint'(1) << 40;
  localparam longint TIME_MOD = longint'(5) << 32;
  localparam int unsigned ENTRIES = 7;

  typedef struct {
    bit               frame;
    ofdma_frame_req_t request;
    discovery_req_t   disc;
  } item_t;

  logic                   clk = 1'b0;
  logic                   rst_n;
  time_t                  now;
  cfg_t                   cfg;
  logic                   frame_valid;
  logic                   frame_ready;
  ofdma_frame_req_t       frame_req;
  logic                   placed_valid;
  ofdma_frame_placed_t    placed;
  logic                   disc_valid;
  logic                   disc_ready;
  discovery_req_t         disc;
  logic                   window_valid;
  discovery_window_t      window;
  logic                   grant_ready;
  logic                   ack_ready;
  logic                   move_ready;
  logic                   lookup_valid;
  logic                   expect_valid;
  logic                   expect_ready;
  expect_t                expect_entry;
  logic                   gate_valid;
  logic                   gate_ready;
  gate_desc_t             gate;
  logic                   gate_waiting;
  logic                   refund_valid;
  logic                   release_bank;
  logic [MAX_LLIDS-1:0]   active;
  epoch_t [MAX_LLIDS-1:0] epoch;
  logic [TQ_W+7:0]        last_boundary;
  logic                   cycle_boundary;
  calendar_bank_t [1:0]   cal_banks;
  cal_count_t [1:0]       cal_counts;
  logic [1:0][CAL_ENTRIES-1:0] cal_block_starts;
  logic                   lookup_ready;
  llid_t                  lookup_llid;
  logic                   response_valid;
  rtt_t                   response;
  exp_index_t             expect_index;

  always #5 clk = ~clk;

  mo_timeline #(
    .VARIANT(VARIANT_OFDMA)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .now_i               (now),
    .cfg_i               (cfg),
    .last_boundary_i     (last_boundary),
    .cycle_boundary_i    (cycle_boundary),
    .active_i            (active),
    .epoch_i             (epoch),
    .cal_banks_i         (cal_banks),
    .cal_counts_i        (cal_counts),
    .cal_block_starts_i  (cal_block_starts),
    .cal_active_bank_i   (1'b0),
    .cal_release_bank_o  (release_bank),
    .grant_valid_i       (1'b0),
    .grant_ready_o       (grant_ready),
    .grant_i             ('0),
    .ack_grant_valid_i   (1'b0),
    .ack_grant_ready_o   (ack_ready),
    .ack_grant_i         ('0),
    .disc_req_valid_i    (disc_valid),
    .disc_req_ready_o    (disc_ready),
    .disc_req_i          (disc),
    .move_valid_i        (1'b0),
    .move_ready_o        (move_ready),
    .move_i              ('0),
    .move_pending_i      (1'b0),
    .frame_req_valid_i   (frame_valid),
    .frame_req_ready_o   (frame_ready),
    .frame_req_i         (frame_req),
    .frame_placed_valid_o(placed_valid),
    .frame_placed_o      (placed),
    .disc_window_valid_o (window_valid),
    .disc_window_o       (window),
    .rtt_req_valid_o     (lookup_valid),
    .rtt_req_ready_i     (lookup_ready),
    .rtt_req_llid_o      (lookup_llid),
    .rtt_rsp_valid_i     (response_valid),
    .rtt_rsp_i           (response),
    .expect_valid_o      (expect_valid),
    .expect_ready_i      (expect_ready),
    .expect_o            (expect_entry),
    .expect_index_i      (expect_index),
    .gate_valid_o        (gate_valid),
    .gate_ready_i        (gate_ready),
    .gate_o              (gate),
    .gate_waiting_o      (gate_waiting),
    .refund_valid_o      (refund_valid),
    .refund_ready_i      (1'b1),
    .refund_o            ()
  );

  string           name;
  longint unsigned cycle;
  item_t           sent        [$];
  longint          tail;
  bit              tail_known;
  int unsigned     frames_placed;
  int unsigned     frames_at_tail;
  int unsigned     frames_moved;
  int unsigned     windows_placed;
  int unsigned     expect_stalls;

  function automatic void fail(string reason);
    $display("FAIL %s: cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endfunction

  function automatic longint cycles_of(time_t value);
    return longint'(value.tq) * 5 + longint'(value.phase);
  endfunction

  // Frame lead from the specification, in TQ
  function automatic longint frame_lead(bit moved);
    return longint'(cfg.disc_rtt_range_tq) + 1 + longint'(cfg.proc_margin_tq) +
           longint'(cfg.eq_margin_tq) + PCS_TX_LATENCY_TQ + longint'(cfg.gate_lead_tq) +
           (moved ? MOVE_EXTRA_TQ : 0);
  endfunction

  // Time and stimulus
  int unsigned frame_rate;
  int unsigned disc_rate;
  int unsigned ready_rate;
  int unsigned next_frame;
  int unsigned longest;
  int unsigned long_frame;
  int unsigned round_limit;
  int unsigned frame_permille;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= time_add(now, '{tq: '0, phase: 3'd1});
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_valid && frame_ready) begin
        sent.push_back('{frame: 1'b1, request: frame_req, disc: '0});
        frame_valid <= 1'b0;
      end
      if (disc_valid && disc_ready) begin
        sent.push_back('{frame: 1'b0, request: '0, disc: disc});
        disc_valid <= 1'b0;
      end
      if ((!frame_valid || frame_ready) && next_frame < round_limit && random_range(99) < frame_rate &&
          (!reserving || random_range(999) < frame_permille)) begin
        frame_valid         <= 1'b1;
        frame_req.frame     <= frame_index_t'(next_frame);
        frame_req.length_tq <= 16'(random_range(1, longest));
        if (next_frame == long_frame) frame_req.length_tq <= 16'(frame_tq());
        frame_req.moved     <= longest > 8 && random_range(4) == 0;
        next_frame          <= next_frame + 1;
      end
      if ((!disc_valid || disc_ready) && random_range(999) < disc_rate) begin
        disc_valid     <= 1'b1;
        disc.length_tq <= 16'(random_range(100, 3000));
      end
      expect_ready <= random_range(99) < ready_rate;
      if (reserving) gate_ready <= random_range(99) < ready_rate;
    end
  end

  // Time base, with boundaries in the cycles the time base pulses them
  longint      tb_last_exact;
  longint      tb_origin_exact;
  int unsigned boundaries;

  function automatic longint exact_cycle(longint exact);
    return ((exact / 256) * 5 + ((exact % 256) * 5) / 256) % TIME_MOD;
  endfunction

  always @(posedge clk) begin
    time_t next;
    next = time_add(now, '{tq: '0, phase: 3'd1});
    if (cfg.cycle_period != '0 &&
        exact_cycle((tb_last_exact + longint'(cfg.cycle_period)) % EXACT_MOD) == cycles_of(next)) begin
      tb_last_exact = (tb_last_exact + longint'(cfg.cycle_period)) % EXACT_MOD;
      boundaries++;
      cycle_boundary <= 1'b1;
    end else begin
      cycle_boundary <= 1'b0;
    end
    last_boundary <= (TQ_W + 8)'(tb_last_exact);
  end

  // Ranging, answering exactly two cycles after it accepts
  longint      rtt_table      [MAX_LLIDS];
  logic  [1:0] asked_q;
  llid_t       asked_llid_q   [2];
  int unsigned lookup_rate;
  int unsigned lookup_waits;

  function automatic rtt_t rtt_of(longint value);
    return '{tq: RTT_TQ_W'(value / 5), phase: phase_t'(value % 5)};
  endfunction

  always @(posedge clk) begin
    asked_q         <= {asked_q[0], lookup_valid && lookup_ready};
    asked_llid_q[0] <= lookup_llid;
    asked_llid_q[1] <= asked_llid_q[0];
    lookup_ready    <= random_range(99) < lookup_rate;
    if (lookup_valid && !lookup_ready) lookup_waits++;
  end

  assign response_valid = asked_q[1];
  assign response = response_valid ? rtt_of(rtt_table[asked_llid_q[1]]) : rtt_t'('1);

  // Expected-burst indexes as the monitor gives them, bit 8 for the
  // reservation list
  logic [7:0] main_count;
  logic [7:0] reservation_count;

  assign expect_index = expect_entry.kind == GRANT_FIXED ? {1'b1, reservation_count} :
      {1'b0, main_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      main_count        <= '0;
      reservation_count <= '0;
    end else if (expect_valid && expect_ready) begin
      if (expect_entry.kind == GRANT_FIXED) reservation_count <= reservation_count + 1'b1;
      else main_count <= main_count + 1'b1;
    end
  end

  // Reservation model from the specification
  // A group is a run of entries with one phase. Its frame arrives at A*,
  // cycle phase included, each entry takes the next blocks in entry order,
  // and S = round_nearest(A* - RTT) over cycles.
  calendar_entry_t entries     [ENTRIES];
  bit              reserving;
  bit              synced;
  int unsigned     first_period;
  int unsigned     due_period;
  int unsigned     due_entry;
  exp_index_t      group_index;
  int unsigned     members_sent;
  int unsigned     members_following;
  int unsigned     groups_sent;
  int unsigned     frames_passed;
  int unsigned     frames_checked;
  longint          release_wait_max;
  longint          release_wait_sum;

  function automatic int blocks_of(int bytes);
    return int'(((longint'(bytes) + REPORT_WIRE_BYTES) * longint'(cfg.ofdma_block_recip) + 65535) /
                65536);
  endfunction

  function automatic longint frame_tq();
    longint length;
    length = longint'(cfg.ofdma_frame_symbols) * longint'(cfg.ofdma_symbol_tq);
    return length > 65535 ? 65535 : length;
  endfunction

  // Block starts as the calendar check gives them: a group begins a block
  // when the gap before it holds a dynamic frame (a frame plus 1 TQ) with
  // its guards and 2 TQ
  always @(cal_banks or cal_counts or cfg) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = 0; i < CAL_ENTRIES; i++) begin
        cal_block_starts[bank][i] = i == 0 || i >= int'(cal_counts[bank]) ||
            longint'(cal_banks[bank][i].phase_tq) >= longint'(cal_banks[bank][i-1].phase_tq) +
            2 * frame_tq() + 1 + 2 * longint'(cfg.guard_tq) + 2;
      end
    end
  end

  function automatic longint period_cycle(int unsigned period);
    return exact_cycle((tb_origin_exact + longint'(period) * longint'(cfg.cycle_period)) % EXACT_MOD);
  endfunction

  function automatic longint astar_of(int unsigned period, int index);
    return period_cycle(period) + 5 * longint'(entries[index].phase_tq);
  endfunction

  function automatic longint arrival_of(int unsigned period, int index);
    return astar_of(period, index);
  endfunction

  function automatic int first_block(int index);
    int block = 0;
    for (int k = 0; k < index; k++) begin
      if (entries[k].phase_tq == entries[index].phase_tq) block += blocks_of(int'(entries[k].length_bytes));
    end
    return block;
  endfunction

  function automatic bit first_sender(int index);
    for (int k = 0; k < index; k++) begin
      if (entries[k].phase_tq == entries[index].phase_tq && active[entries[k].llid]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic longint target_of(longint arrival, longint rtt);
    return (arrival - rtt + 2) / 5;
  endfunction

  // The next sending member, skipping entries whose LLID is not active
  function automatic void skip_silent();
    while (!active[entries[due_entry].llid]) begin
      due_entry++;
      if (due_entry == ENTRIES) begin
        due_entry = 0;
        due_period++;
      end
    end
  endfunction

  task automatic check_member();
    int     index;
    longint arrival;
    longint target;
    longint wait_cycles;
    int     block;
    if (!synced) begin
      // The first member found fixes the period the walkers started at
      bit found = 1'b0;
      for (int unsigned period = (boundaries > 2 ? boundaries - 2 : 0); period < boundaries + 6 && !found;
           period++) begin
        for (int k = 0; k < ENTRIES && !found; k++) begin
          if (entries[k].llid == gate.llid && arrival_of(period, k) == cycles_of(gate.arrival)) begin
            found = 1'b1;
            first_period = period;
            due_period = period;
            due_entry = k;
          end
        end
      end
      if (!found || due_entry != 0) fail($sformatf("first member %p matches no period start", gate));
      synced = 1'b1;
    end
    skip_silent();
    index = int'(due_entry);
    arrival = arrival_of(due_period, index);
    target = target_of(arrival, rtt_table[gate.llid]);
    block = first_block(index);
    if (gate.kind != GRANT_FIXED || gate.llid != entries[index].llid ||
        gate.epoch != epoch[gate.llid] || gate.tag != '0 || gate.moved ||
        cycles_of(gate.arrival) != arrival || longint'(gate.start_tq) != target ||
        longint'(gate.latest_egress_tq) != target - longint'(cfg.proc_margin_tq) -
            longint'(cfg.eq_margin_tq) - PCS_TX_LATENCY_TQ ||
        longint'(gate.length_tq) != frame_tq() || gate.bitmap != 8'h01 || gate.force_report != 8'hFF ||
        longint'(gate.total_bytes) != longint'(entries[index].length_bytes) ||
        gate.lengths[0] != entries[index].length_bytes ||
        int'(gate.block_first) != block ||
        int'(gate.block_last) != block + blocks_of(int'(entries[index].length_bytes)) - 1) begin
      fail($sformatf("member %p, expected entry %0d of period %0d: arrival %0d, S %0d, blocks %0d+%0d",
                     gate, index, due_period, arrival, target, block,
                     blocks_of(int'(entries[index].length_bytes))));
    end
    if (first_sender(index)) begin
      if (!expect_valid || expect_entry.kind != GRANT_FIXED || expect_entry.llid != gate.llid ||
          expect_entry.epoch != gate.epoch || expect_entry.tag != '0 ||
          cycles_of(expect_entry.arrival) != arrival || longint'(expect_entry.length_tq) != frame_tq() ||
          gate.expect_index != expect_index || !expect_index[EXP_INDEX_W-1]) begin
        fail($sformatf("group entry %p with index %0d for member %p", expect_entry, expect_index, gate));
      end
      group_index = gate.expect_index;
      groups_sent++;
    end else begin
      if (expect_valid) fail("a later member pushed an entry of its own");
      if (gate.expect_index != group_index) fail("later member without its group's entry index");
      members_following++;
    end
    wait_cycles = cycles_of(now) - (astar_of(due_period, index) - 5 * longint'(cfg.release_lead_tq));
    if (wait_cycles > release_wait_max) release_wait_max = wait_cycles;
    release_wait_sum += wait_cycles;
    members_sent++;
    tail = arrival + 5 * (frame_tq() + cfg.guard_tq) + 2 > tail || !tail_known ?
        arrival + 5 * (frame_tq() + cfg.guard_tq) + 2 : tail;
    due_entry++;
    if (due_entry == ENTRIES) begin
      due_entry = 0;
      due_period++;
    end
  endtask

  // A dynamic frame and its guard end by a reservation's start, or start at
  // or after the reservation's end, every group counted whether it sends
  function automatic void check_clear_of_reservations(longint arrival, longint length);
    longint finish;
    longint nearest;
    finish = arrival + 5 * (length + cfg.guard_tq + 1);
    nearest = (arrival - period_cycle(0)) * 256 / (5 * longint'(cfg.cycle_period));
    for (longint period = nearest - 1; period <= nearest + 1; period++) begin
      if (period < longint'(first_period)) continue;
      for (int k = 0; k < ENTRIES; k++) begin
        longint astar;
        astar = astar_of(int'(period), k);
        if (finish > astar - 2 && arrival < astar + 5 * (frame_tq() + cfg.guard_tq) + 2) begin
          fail($sformatf("frame at %0d to %0d over the reservation of entry %0d at %0d", arrival,
                         finish, k, astar));
        end
      end
    end
    frames_checked++;
  endfunction

  // Checks on every push
  always @(negedge clk) begin
    if (rst_n) begin
      if (grant_ready || ack_ready || move_ready) fail("a TDMA input is ready");
      if (lookup_valid && !reserving) fail("RTT look-up without reservations");
      if (lookup_valid && reserving && !(lookup_llid inside {[3:9]})) fail("look-up for a frame");
      if (refund_valid) fail("refund from the timeline");
      if (frame_valid && disc_valid && disc_ready) fail("discovery taken ahead of a frame");
      if (expect_valid && !expect_ready) fail("expected entry offered without ready");
      if (gate_valid && !gate_ready) fail("GATE offered without ready");
      if (gate_valid && gate.kind == GRANT_FIXED) begin
        check_member();
        tail_known = 1'b1;
      end else if (expect_valid) begin
        item_t  item;
        longint arrival;
        longint earliest;
        if (sent.size() == 0) fail("push with no request");
        item = sent.pop_front();
        arrival = cycles_of(expect_entry.arrival);
        if (item.frame) begin
          if (!placed_valid || gate_valid || gate_waiting) fail("frame pushed with a GATE or no answer");
          if (expect_entry.kind != GRANT_FRAME || expect_entry.llid != llid_t'(item.request.frame) ||
              expect_entry.epoch != '0 || expect_entry.tag != '0 ||
              expect_entry.length_tq != item.request.length_tq) begin
            fail($sformatf("frame entry %p for request %p", expect_entry, item.request));
          end
          if (placed.frame != item.request.frame || placed.arrival != expect_entry.arrival) begin
            fail("answer does not match the entry");
          end
          if (expect_entry.arrival.phase != '0) fail("frame arrival not on a TQ edge");
          // At the latest one cycle of now has passed since the placement.
          // With reservations the tail also moves on releases the model does
          // not see, and a frame may pass a block, so only the lower bound
          // holds there.
          earliest = cycles_of(now) + 5 * frame_lead(item.request.moved) - 1;
          if (tail_known && tail > earliest) earliest = tail;
          if (arrival < earliest || (!reserving && arrival >= earliest + 5 + 1)) begin
            fail($sformatf("frame at %0d, earliest %0d (tail %0d known %0d, now %0d)", arrival,
                           earliest, tail, tail_known, cycles_of(now)));
          end
          if (reserving && arrival >= earliest + 5 + 1) frames_passed++;
          if (reserving && synced) check_clear_of_reservations(arrival, longint'(item.request.length_tq));
          if (tail_known && arrival == tail) frames_at_tail++;
          if (item.request.moved) frames_moved++;
          tail = arrival + 5 * (longint'(item.request.length_tq) + cfg.guard_tq + 1);
          frames_placed++;
        end else begin
          if (placed_valid || !gate_valid || gate.kind != GRANT_DISCOVERY) fail("window pushed wrong");
          if (expect_entry.kind != GRANT_DISCOVERY || expect_entry.length_tq != item.disc.length_tq) begin
            fail("window entry");
          end
          // The discovery GATE leaves the equalization margin like a member's
          if (longint'(gate.start_tq) - longint'(gate.latest_egress_tq) != longint'(cfg.proc_margin_tq) +
              longint'(cfg.eq_margin_tq) + PCS_TX_LATENCY_TQ) begin
            fail($sformatf("window GATE with start %0d and latest egress %0d", gate.start_tq,
                           gate.latest_egress_tq));
          end
          if (tail_known && arrival < tail) fail("window before the tail");
          tail = arrival + 5 * (longint'(item.disc.length_tq) + cfg.guard_tq);
          windows_placed++;
        end
        tail_known = 1'b1;
      end else if (placed_valid || gate_valid) begin
        fail("answer or GATE without a push");
      end
      if (tail_known && tail < cycles_of(now)) tail_known = 1'b0;
      if (!expect_ready && sent.size() != 0) expect_stalls++;
    end
  end

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    frame_rate = 0;
    disc_rate  = 0;
    ready_rate = 100;
    run(30);
    if (sent.size() != 0) fail("requests left over");
  endtask

  task automatic wait_for_requests();
    int unsigned waited = 0;
    frame_rate = 0;
    ready_rate = 100;
    while (sent.size() != 0 || frame_valid) begin
      run(1);
      waited++;
      if (waited > 50_000) fail("requests left over with reservations");
    end
    run(30);
  endtask

  // Reservation frames beside dynamic frames: a group of two entries, a
  // group of one, a group of three with an inactive member and a group
  // whose only member is inactive, with the blocks and the period the
  // specification's worked numbers use
  task automatic reservation_phase();
    int unsigned start_frames;
    // A reset drops the tail of the dense rounds, which lies far ahead, so
    // that the walkers start within a period of now
    rst_n = 1'b0;
    run(3);
    #1 rst_n = 1'b1;
    tail_known = 1'b0;
    cfg.guard_tq            = 8'd8;
    cfg.laser_on_tq         = 8'd0;
    cfg.proc_margin_tq      = 16'd2188;
    cfg.gate_lead_tq        = 16'd64;
    cfg.disc_rtt_range_tq   = 16'd12500;
    cfg.eq_margin_tq        = 16'd625;
    cfg.release_lead_tq     = 20'(12500 + 2188 + 64 + 540 + 625);
    cfg.ofdma_symbol_tq     = 16'd40;
    cfg.ofdma_frame_symbols = 8'd16;
    cfg.ofdma_block_recip   = 16'd365;
    cfg.coding_mult         = 18'h0_0D33;
    cfg.min_grant_bytes     = 16'd1622;
    entries[0] = '{valid: 1'b1, llid: 8'd3, phase_tq: 23'd1000, length_bytes: 16'd2000};
    entries[1] = '{valid: 1'b1, llid: 8'd4, phase_tq: 23'd1000, length_bytes: 16'd500};
    entries[2] = '{valid: 1'b1, llid: 8'd5, phase_tq: 23'd3000, length_bytes: 16'd100};
    entries[3] = '{valid: 1'b1, llid: 8'd6, phase_tq: 23'd5000, length_bytes: 16'd3000};
    entries[4] = '{valid: 1'b1, llid: 8'd7, phase_tq: 23'd5000, length_bytes: 16'd1000};
    entries[5] = '{valid: 1'b1, llid: 8'd8, phase_tq: 23'd5000, length_bytes: 16'd1500};
    entries[6] = '{valid: 1'b1, llid: 8'd9, phase_tq: 23'd6500, length_bytes: 16'd200};
    cal_banks = '0;
    for (int k = 0; k < ENTRIES; k++) cal_banks[0][k] = entries[k];
    cal_counts[0] = cal_count_t'(ENTRIES);
    active = '1;
    active[7] = 1'b0;
    active[9] = 1'b0;
    // Phases 3 and 4 round the target one TQ earlier, 0 to 2 do not
    rtt_table[3] = 5 * 6250 + 3;
    rtt_table[4] = 5 * 9375 + 1;
    rtt_table[5] = 5 * 12500 + 4;
    rtt_table[6] = 0;
    rtt_table[7] = 5 * 100 + 2;
    rtt_table[8] = 5 * 3000 + 2;
    rtt_table[9] = 5 * 7000;
    tb_origin_exact = longint'(now.tq) * 256;
    tb_last_exact = tb_origin_exact;
    boundaries = 0;
    cfg.cycle_period = 24'h1E8480;
    longest = 640;
    lookup_rate = 100;
    reserving = 1'b1;
    run(10);
    cfg.sched_enable = 1'b1;
    start_frames = frames_placed;

    // Light traffic, then dynamic frames far beyond the release horizon with
    // receivers and the look-up port often busy
    round_limit = next_frame + 3000;
    frame_rate = 100;
    frame_permille = 1;
    run(4 * 39_063);
    frame_permille = 100;
    ready_rate = 60;
    lookup_rate = 50;
    run(4 * 39_063);
    wait_for_requests();
    cfg.sched_enable = 1'b0;
    run(100);

    $display("timeline_ofdma reservations: %0d members in %0d frames (%0d later members), %0d dynamic frames (%0d checked, %0d after a block), %0d look-up waits",
             members_sent, groups_sent, members_following, frames_placed - start_frames,
             frames_checked, frames_passed, lookup_waits);
    $display("timeline_ofdma reservations: release to push at most %0d cycles, mean %0d",
             release_wait_max, members_sent != 0 ? release_wait_sum / members_sent : 0);
    // Eight periods hold 32 sending members in 24 frames, less the
    // periods the walkers start after
    if (members_sent < 24 || groups_sent < 18 || members_following < 6 || frames_checked < 100 ||
        frames_passed < 10 || lookup_waits < 5) begin
      fail("reservation coverage goals not met");
    end
  endtask

  // A frame of 255 symbols of 64 TQ (16,320 TQ) over an empty calendar,
  // with short frames behind it, for a period of 4,096 TQ and the 125 us
  // period. Its burst and guard are longer than two periods plus the
  // release lead less its own lead, the distance by which its earliest
  // arrival from now trails the reach. That arrival moves on with now, so
  // the frame fits only once the placement walker reads on ahead for it.
  task automatic long_frame_phase();
    for (int round = 0; round < 2; round++) begin
      int unsigned placed_before;
      int unsigned waited;
      longint      period_tq;
      cfg.sched_enable = 1'b0;
      rst_n = 1'b0;
      run(3);
      #1 rst_n = 1'b1;
      tail_known = 1'b0;
      reserving = 1'b0;
      synced = 1'b0;
      cal_banks = '0;
      cal_counts = '0;
      cfg.ofdma_symbol_tq = 16'd64;
      cfg.ofdma_frame_symbols = 8'd255;
      cfg.cycle_period = round == 0 ? 24'(4096 * 256) : 24'h1E_8480;
      tb_origin_exact = longint'(now.tq) * 256;
      tb_last_exact = tb_origin_exact;
      longest = 640;
      ready_rate = 100;
      run(10);
      period_tq = (longint'(cfg.cycle_period) + 255) / 256;
      if (frame_tq() + longint'(cfg.guard_tq) + 1 <=
          2 * period_tq + longint'(cfg.release_lead_tq) - frame_lead(1'b0)) begin
        fail("long frame fits the distance the walker keeps");
      end
      cfg.sched_enable = 1'b1;
      run(random_range(100, 3000));
      placed_before = frames_placed;
      long_frame = next_frame;
      round_limit = next_frame + 7;
      frame_rate = 100;
      waited = 0;
      while (frames_placed != placed_before + 7) begin
        run(1);
        if (++waited > 50_000) fail("frames behind a long frame not placed");
      end
      frame_rate = 0;
      run(30);
      if (sent.size() != 0) fail("requests left over after the long frame");
      $display("timeline_ofdma: frame of %0d TQ with a period of %0d TQ placed with 6 frames behind it in %0d cycles",
               frame_tq(), period_tq, waited);
    end
    cfg.sched_enable = 1'b0;
    run(100);
  endtask

  task automatic random_config(bit sparse);
    longest               = sparse ? 8 : 1500;
    cfg.guard_tq          = 8'(random_range(1, sparse ? 4 : 255));
    cfg.proc_margin_tq    = 16'(random_range(4000));
    cfg.gate_lead_tq      = 16'(random_range(4000));
    cfg.disc_rtt_range_tq = 16'(random_range(12500));
    cfg.eq_margin_tq      = 16'(random_range(1000));
    cfg.laser_on_tq       = 8'(random_range(255));
    run(10);
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "timeline_ofdma";
    cfg          = '0;
    now          = '{tq: 32'h0001_0000, phase: 3'd3};
    cal_banks    = '0;
    cal_counts   = '0;
    reserving    = 1'b0;
    synced       = 1'b0;
    lookup_rate  = 100;
    lookup_ready = 1'b1;
    asked_q      = '0;
    tb_last_exact = 0;
    tb_origin_exact = 0;
    boundaries   = 0;
    frame_permille = 1000;
    members_sent = 0;
    members_following = 0;
    groups_sent  = 0;
    frames_passed = 0;
    frames_checked = 0;
    release_wait_max = 0;
    release_wait_sum = 0;
    lookup_waits = 0;
    foreach (rtt_table[k]) rtt_table[k] = 0;
    active       = '1;
    epoch        = '0;
    cycle        = 0;
    frame_valid  = 1'b0;
    frame_req    = '0;
    disc_valid   = 1'b0;
    disc         = '0;
    expect_ready = 1'b1;
    gate_ready   = 1'b1;
    next_frame   = 0;
    long_frame   = '1;
    round_limit  = 0;
    tail_known   = 1'b0;
    frame_rate   = 0;
    disc_rate    = 0;
    ready_rate   = 100;
    rst_n        = 1'b0;
    run(3);
    #1 rst_n = 1'b1;
    random_config(1'b0);

    // Short sparse frames are placed from now, dense ones at the tail, and
    // backpressure and discovery windows come in between
    for (int round = 0; round < 8; round++) begin
      random_config(round % 2 == 0);
      round_limit = (round + 1) * FRAMES / 8;
      frame_rate = round % 2 == 0 ? 1 : 60;
      disc_rate  = round % 4 == 3 ? 20 : 0;
      ready_rate = round % 3 == 2 ? 40 : 100;
      run(FRAMES / 8 * 60);
      drain();
    end

    $display("timeline_ofdma: %0d frames (%0d at the tail, %0d moved), %0d windows, %0d stalled cycles",
             frames_placed, frames_at_tail, frames_moved, windows_placed, expect_stalls);
    if (frames_placed < FRAMES / 2 || frames_at_tail < 100 || frames_placed - frames_at_tail < 100 ||
        frames_moved < 100 || windows_placed < 5 ||
        expect_stalls < 100) begin
      fail("coverage goals not met");
    end

    reservation_phase();
    long_frame_phase();
    $display("PASS %s", name);
    $finish;
  end

endmodule
