// Random test of mo_timeline against a placement model in cycles
`ifdef TIMELINE_CASE
`define TIMELINE_CASE_NAME `"`TIMELINE_CASE`"
`endif

module tb_timeline;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam longint unsigned TIME_MOD = 64'd5 << 32;
  localparam longint unsigned HALF_MOD = TIME_MOD / 2;
  localparam int unsigned REPORT_BYTES_ON_WIRE = 84;
  localparam int unsigned MOVE_EXTRA_TQ = 480;
  localparam int unsigned LATENCY_BUDGET = 18;
  localparam int unsigned WATCHDOG_CYCLES = 5_000_000;
  localparam int unsigned STALL_LIMIT = 5_000;
  localparam int unsigned THROUGHPUT_WINDOW = 2_000;
  localparam int unsigned MAX_RTT_CYCLES = 62_500;
  localparam int unsigned PRODUCT_CASES = 10;

  // Products at the length limit, one 1 above a whole TQ (0x0D33 x 0xB5FB has
  // low half 1), and cases where each partial product carries weight
  typedef struct packed {
    logic [17:0] mult;
    bytes_t      total_bytes;
  } product_case_t;

  localparam product_case_t PRODUCT[PRODUCT_CASES] = '{
    '{18'h3_FFFF, 20'hF_FFFF},
    '{18'h3_FFFF, 20'h0_FFFF},
    '{18'h3_FFFF, 20'h0_3FA2},
    '{18'h3_FFFF, 20'h0_3FA1},
    '{18'h3_FFFF, 20'h0_0000},
    '{18'h0_0D33, 20'h0_B5A7},
    '{18'h0_0D33, 20'h0_B5A6},
    '{18'h0_0F00, 20'hF_FFFF},
    '{18'h1_0000, 20'h0_03E8},
    '{18'h2_ABCD, 20'h0_0F12}
  };

  typedef enum int {
    SOURCE_MOVE,
    SOURCE_GRANT,
    SOURCE_ACK,
    SOURCE_DISC,
    SOURCE_RELEASE
  } source_e;

  typedef struct {
    source_e         source;
    gate_desc_t      move;
    grant_req_t      grant;
    discovery_req_t  disc;
    bit              rtt_known;
    longint unsigned rtt;
    longint unsigned offer_cycle;
  } request_t;

  logic              clk = 1'b0;
  logic              rst_n;
  time_t             now;
  cfg_t              cfg;
  logic              grant_valid;
  logic              grant_ready;
  grant_req_t        grant;
  logic              ack_valid;
  logic              ack_ready;
  grant_req_t        ack;
  logic              disc_valid;
  logic              disc_ready;
  discovery_req_t    disc;
  logic              move_valid;
  logic              move_ready;
  gate_desc_t        move;
  logic              window_valid;
  discovery_window_t window;
  logic              lookup_valid;
  logic              lookup_ready;
  llid_t             lookup_llid;
  logic              response_valid;
  rtt_t              response;
  logic              expect_valid;
  logic              expect_ready;
  expect_t           expect_entry;
  exp_index_t        expect_index;
  logic              gate_valid;
  logic              gate_ready;
  gate_desc_t        gate;
  logic              refund_valid;
  logic              refund_ready;
  refund_t           refund;
  logic [TQ_W+7:0]   last_boundary;
  logic              cycle_boundary;
  logic [MAX_LLIDS-1:0] active;
  epoch_t [MAX_LLIDS-1:0] epoch;
  calendar_bank_t [1:0] cal_banks;
  cal_count_t [1:0]  cal_counts;
  logic [1:0][CAL_ENTRIES-1:0] cal_block_starts;
  logic              cal_active_bank;
  logic              cal_release_bank;

  always #5 clk = ~clk;

  mo_timeline u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .now_i              (now),
    .cfg_i              (cfg),
    .last_boundary_i    (last_boundary),
    .cycle_boundary_i   (cycle_boundary),
    .active_i           (active),
    .epoch_i            (epoch),
    .cal_banks_i        (cal_banks),
    .cal_counts_i       (cal_counts),
    .cal_block_starts_i (cal_block_starts),
    .cal_active_bank_i  (cal_active_bank),
    .cal_release_bank_o (cal_release_bank),
    .grant_valid_i      (grant_valid),
    .grant_ready_o      (grant_ready),
    .grant_i            (grant),
    .ack_grant_valid_i  (ack_valid),
    .ack_grant_ready_o  (ack_ready),
    .ack_grant_i        (ack),
    .disc_req_valid_i   (disc_valid),
    .disc_req_ready_o   (disc_ready),
    .disc_req_i         (disc),
    .move_valid_i       (move_valid),
    .move_ready_o       (move_ready),
    .move_i             (move),
    .move_pending_i     (1'b0),
    .frame_req_valid_i  (1'b0),
    .frame_req_ready_o  (),
    .frame_req_i        ('0),
    .frame_placed_valid_o(),
    .frame_placed_o     (),
    .disc_window_valid_o(window_valid),
    .disc_window_o      (window),
    .rtt_req_valid_o    (lookup_valid),
    .rtt_req_ready_i    (lookup_ready),
    .rtt_req_llid_o     (lookup_llid),
    .rtt_rsp_valid_i    (response_valid),
    .rtt_rsp_i          (response),
    .expect_valid_o     (expect_valid),
    .expect_ready_i     (expect_ready),
    .expect_o           (expect_entry),
    .expect_index_i     (expect_index),
    .gate_valid_o       (gate_valid),
    .gate_ready_i       (gate_ready),
    .gate_o             (gate),
    .gate_waiting_o     (),
    .refund_valid_o     (refund_valid),
    .refund_ready_i     (refund_ready),
    .refund_o           (refund)
  );

  string name;
  longint unsigned cycle;

  function automatic void fail(string reason);
    $display("FAIL %s: cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endfunction

  // Every draw goes through these two functions, kept out of line. Verilator
  // merges or repeats inline $urandom calls that fill neighbouring fields
  // depending on its optimizations, and a coverage build then draws another
  // sequence from the same seed and runs another test.
  function automatic int unsigned random_word();
    /*verilator no_inline_task*/
    return $urandom;
  endfunction

  function automatic int unsigned random_range(int unsigned high, int unsigned low = 0);
    /*verilator no_inline_task*/
    return $urandom_range(high, low);
  endfunction

  // Time in cycles, modulo 2^32 TQ
  function automatic longint unsigned cycles_of(time_t value);
    return longint'(value.tq) * 5 + longint'(value.phase);
  endfunction

  function automatic time_t time_of(longint unsigned value);
    time_t result;
    result.tq = tq_t'(value / 5);
    result.phase = 3'(value % 5);
    return result;
  endfunction

  function automatic rtt_t rtt_of(longint unsigned value);
    rtt_t result;
    result.tq = RTT_TQ_W'(value / 5);
    result.phase = 3'(value % 5);
    return result;
  endfunction

  function automatic longint unsigned cycles_add(longint unsigned a, longint unsigned b);
    return (a + b) % TIME_MOD;
  endfunction

  function automatic longint unsigned cycles_sub(longint unsigned a, longint unsigned b);
    return (a + TIME_MOD - b) % TIME_MOD;
  endfunction

  function automatic bit cycles_before(longint unsigned a, longint unsigned b);
    return a != b && cycles_sub(a, b) >= HALF_MOD;
  endfunction

  // Burst length in TQ from bytes on the wire
  function automatic longint unsigned burst_length(bytes_t total_bytes);
    longint unsigned wire_bytes;
    longint unsigned payload;
    longint unsigned length;
    wire_bytes = longint'(total_bytes) + REPORT_BYTES_ON_WIRE;
    payload = (wire_bytes * longint'(cfg.coding_mult) + 65_535) >> 16;
    length = longint'(cfg.laser_on_tq) + longint'(cfg.sync_tq) + payload +
             longint'(cfg.laser_off_tq);
    return length > 65_535 ? 65_535 : length;
  endfunction

  // Stimulus settings
  int unsigned move_rate;
  int unsigned grant_rate;
  int unsigned ack_rate;
  int unsigned disc_rate;
  int unsigned expect_ready_rate;
  int unsigned gate_ready_rate;
  int unsigned lookup_ready_rate;
  int unsigned max_bytes;
  int unsigned max_window;
  bit sources_on;
  longint unsigned rtt_table[MAX_LLIDS];

  // Model state
  // Releases take a path of their own and may overtake the other requests,
  // so they are kept in order apart from them
  request_t pending[$];
  request_t release_pending[$];
  bit model_tail_valid;
  longint unsigned model_tail;
  longint unsigned model_prev_end;
  longint unsigned model_prev_guard;
  time_t now_before;
  longint unsigned response_due[$];
  longint unsigned response_value[$];
  int unsigned response_extra;
  bit window_due;
  discovery_window_t window_expected;
  longint unsigned last_push_cycle;
  exp_index_t index_counter;

  // Cycle in which each source's current offer was first seen
  longint unsigned move_since;
  longint unsigned grant_since;
  longint unsigned ack_since;
  longint unsigned disc_since;

  // Results
  int unsigned pushes;
  int unsigned counts[5];
  int unsigned at_tail;
  int unsigned at_now;
  int unsigned stalled_cycles;
  int unsigned wraps_inside;
  int unsigned saturated;
  int unsigned resets_in_traffic;
  int unsigned latency_min = 1000;
  int unsigned latency_max;
  int unsigned latency_samples;
  bit measure_latency;

  // Fixed-grant calendar model
  // Period p of a run starts at the exact time first_exact + p x period (TQ
  // with 8 fraction bits), in the cycle floor(5 x that). Reservations are
  // generated period by period from the calendar bank that period uses.
  localparam longint unsigned EXACT_MOD = 64'd1 << 40;
  // A release reaches its push within RELEASE_BOUND cycles of its release
  // time while ranging, the burst monitor and the GATE builder are ready,
  // whatever the DBA's refund port does. Under backpressure the timeline
  // stalls, and the 540 TQ margin of the release lead bounds the delay.
  localparam int unsigned RELEASE_BOUND = 24;
  // A request behind a discovery window: the timeline's own 18 cycles and
  // the cycle budget's allowance for lower-priority work
  localparam int unsigned WINDOW_WAIT_BUDGET = LATENCY_BUDGET + 20;
  // Cycles from the release walker's step to cal_release_bank_o
  localparam int unsigned HANDOVER_SLACK = 20;
  localparam int unsigned RELEASE_SLACK_LOADED = 2_700;

  typedef struct {
    longint unsigned astar;
    int unsigned     llid;
    int unsigned     bytes;
    longint unsigned length;
    int unsigned     period;
    bit              released;
  } reservation_t;

  typedef struct {
    longint unsigned start;
    longint unsigned finish;
    bit              fixed;
    bit              window;
  } interval_t;

  bit cal_model_on;
  bit model_stopped;
  bit refund_held;
  bit start_check;
  longint unsigned start_after;
  longint unsigned last_latency;
  bit gap_watch;
  longint unsigned gap_arrivals[$];
  longint unsigned first_exact;
  int unsigned generated_periods;
  bit old_bank;
  bit switch_seen;
  int unsigned switch_periods[$];
  bit switch_banks[$];
  time_t flip_now;
  bit swap_made;
  longint unsigned swap_cycle;
  longint unsigned swap_horizon;
  longint unsigned swap_end;
  time_t trim_now;
  time_t now_prev;
  reservation_t reservations[$];
  interval_t intervals[$];
  longint unsigned tb_last_exact;
  longint unsigned max_gap_tq;

  // Results of the calendar runs
  int unsigned releases;
  int unsigned silent_releases;
  int unsigned trims;
  int unsigned passes;
  int unsigned long_served;
  int unsigned far_ahead;
  int unsigned windows_over_fixed;
  int unsigned bank_switches;
  longint unsigned handover_max;
  longint unsigned handover_limit;
  int unsigned release_late_max;
  int unsigned release_late_loaded_max;
  bit backpressure_on;
  string phase_name;
  longint signed arrival_error_max;

  function automatic longint unsigned exact_cycle(longint unsigned exact);
    longint unsigned fraction;
    fraction = exact % 256;
    return ((exact / 256) * 5 + (fraction * 5) / 256) % TIME_MOD;
  endfunction

  // floor(2^32 / coding_mult), saturated to 32 bits
  function automatic longint unsigned bytes_per_tq();
    longint unsigned value;
    value = (64'd1 << 32) / longint'(cfg.coding_mult);
    return value > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : value;
  endfunction

  function automatic longint unsigned min_length();
    return burst_length(bytes_t'(cfg.min_grant_bytes));
  endfunction

  function automatic bit bank_of(int unsigned period);
    bit bank;
    bank = old_bank;
    foreach (switch_periods[i]) begin
      if (period >= switch_periods[i]) bank = switch_banks[i];
    end
    return bank;
  endfunction

  function automatic longint unsigned period_start(int unsigned period);
    return exact_cycle((first_exact + longint'(period) * longint'(cfg.cycle_period)) % EXACT_MOD);
  endfunction

  // Reservations of every period that starts before the given cycle
  function automatic void generate_until(longint unsigned limit);
    while (cycles_before(period_start(generated_periods), limit)) begin
      bit bank;
      bank = bank_of(generated_periods);
      for (int i = 0; i < int'(cal_counts[bank]); i++) begin
        reservation_t item;
        item.astar = cycles_add(period_start(generated_periods),
                                5 * longint'(cal_banks[bank][i].phase_tq));
        item.llid = int'(cal_banks[bank][i].llid);
        item.bytes = int'(cal_banks[bank][i].length_bytes);
        item.length = burst_length(bytes_t'(cal_banks[bank][i].length_bytes));
        item.period = generated_periods;
        item.released = 1'b0;
        reservations.push_back(item);
      end
      generated_periods++;
    end
  endfunction

  function automatic longint unsigned reservation_finish(reservation_t item);
    return cycles_add(item.astar, 5 * (item.length + longint'(cfg.guard_tq)) + 2);
  endfunction

  // A gap holds a minimum grant when the next A* is at least the last one's
  // A* plus its burst, the minimum grant, two guard times and 2 TQ
  function automatic longint unsigned reservation_limit(reservation_t item);
    return cycles_add(item.astar, 5 * (item.length + min_length() + 2 * longint'(cfg.guard_tq) + 2));
  endfunction

  // The first block whose end is after the given time. A reservation joins
  // the block unless the gap before it holds a minimum grant.
  function automatic bit head_block(longint unsigned after, output longint unsigned start,
                                    output longint unsigned finish);
    int unsigned index;
    longint unsigned limit;
    generate_until(cycles_add(after, 15 * longint'(cfg.cycle_period) / 256 + 5 * 70_000));
    index = 0;
    while (index < reservations.size()) begin
      start  = cycles_sub(reservations[index].astar, 2);
      finish = reservation_finish(reservations[index]);
      limit  = reservation_limit(reservations[index]);
      index++;
      while (index < reservations.size() && cycles_before(reservations[index].astar, limit)) begin
        finish = reservation_finish(reservations[index]);
        limit  = reservation_limit(reservations[index]);
        index++;
      end
      if (cycles_before(after, finish)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Block starts as the calendar check gives them with each bank: an entry
  // begins a block when the gap before it holds a minimum grant, and every
  // entry past the last valid one is marked
  always @(cal_banks or cal_counts or cfg) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = 0; i < CAL_ENTRIES; i++) begin
        cal_block_starts[bank][i] = i == 0 || i >= int'(cal_counts[bank]) ||
            longint'(cal_banks[bank][i].phase_tq) >=
            longint'(cal_banks[bank][i-1].phase_tq) +
            burst_length(bytes_t'(cal_banks[bank][i-1].length_bytes)) + min_length() +
            2 * longint'(cfg.guard_tq) + 2;
      end
    end
  end

  // Drops reservations that are released and well behind now
  function automatic void prune_reservations();
    while (reservations.size() > 0 && reservations[0].released &&
           cycles_before(reservation_finish(reservations[0]),
                         cycles_sub(cycles_of(now), 100_000))) begin
      void'(reservations.pop_front());
    end
  endfunction

  // No two bursts closer than the guard at the receiver, except a
  // reservation inside a discovery window
  function automatic void check_overlap(interval_t item);
    foreach (intervals[i]) begin
      interval_t other;
      other = intervals[i];
      if ((item.fixed && other.window) || (item.window && other.fixed)) begin
        if (cycles_before(item.start, other.finish) && cycles_before(other.start, item.finish)) begin
          windows_over_fixed++;
          window_over_reservation_c : cover (1'b1);
        end
        continue;
      end
      if (cycles_before(item.start, cycles_add(other.finish, 5 * longint'(cfg.guard_tq))) &&
          cycles_before(other.start, cycles_add(item.finish, 5 * longint'(cfg.guard_tq)))) begin
        fail($sformatf("bursts overlap: %0d..%0d (fixed %0d) and %0d..%0d (fixed %0d)",
                       item.start, item.finish, item.fixed, other.start, other.finish,
                       other.fixed));
      end
    end
    intervals.push_back(item);
    if (intervals.size() > 400) void'(intervals.pop_front());
  endfunction

  // Next reservation due for release, in arrival order
  function automatic int next_release();
    generate_until(cycles_add(cycles_of(now), 5 * longint'(cfg.release_lead_tq) + 5 * 70_000));
    foreach (reservations[i]) begin
      if (!reservations[i].released) return i;
    end
    return -1;
  endfunction

  // A release that settled, pushed or silent: checks and the model's tail
  task automatic check_release(bit pushed);
    int index;
    reservation_t item;
    longint unsigned horizon;
    longint unsigned late;
    longint unsigned rtt;
    longint unsigned start;
    longint unsigned arrival;
    longint unsigned finish;
    bit active_now;
    index = next_release();
    if (index < 0) fail("release with no reservation due");
    item = reservations[index];
    reservations[index].released = 1'b1;
    horizon = cycles_add(cycles_of(now_before), 5 * longint'(cfg.release_lead_tq));
    if (cycles_before(horizon, item.astar)) fail("reservation released before its release time");
    late = cycles_sub(horizon, item.astar);
    if (late > (backpressure_on ? RELEASE_SLACK_LOADED : RELEASE_BOUND)) begin
      fail($sformatf("reservation released %0d cycles late (%s)", late, phase_name));
    end
    if (backpressure_on && late > release_late_loaded_max) release_late_loaded_max = late;
    if (!backpressure_on && late > release_late_max) release_late_max = late;
    active_now = active[item.llid];
    if (!pushed) begin
      if (active_now) fail("reservation of an active LLID sent nothing");
      silent_releases++;
    end else begin
      gate_desc_t expected;
      expect_t expected_entry;
      longint signed error;
      if (!active_now) fail("reservation of an inactive LLID sent a GATE");
      rtt = rtt_table[item.llid];
      start = ((cycles_sub(item.astar, rtt) + 2) / 5) % (64'd1 << 32);
      arrival = cycles_add(start * 5, rtt);
      expected = '0;
      expected.kind = GRANT_FIXED;
      expected.llid = llid_t'(item.llid);
      expected.epoch = epoch[item.llid];
      expected.bitmap = 8'h01;
      expected.force_report = 8'hFF;
      expected.lengths[0] = qlen_t'(item.bytes);
      expected.total_bytes = bytes_t'(item.bytes);
      expected.start_tq = tq_t'(start);
      expected.length_tq = 16'(item.length);
      expected.arrival = time_of(arrival);
      expected.latest_egress_tq = tq_t'(start - longint'(cfg.proc_margin_tq) - PCS_TX_LATENCY_TQ);
      expected.expect_index = index_counter;
      if (gate !== expected) begin
        $display("  got      %p", gate);
        $display("  expected %p", expected);
        fail($sformatf("fixed GATE wrong (period %0d, rtt %0d)", item.period, rtt));
      end
      expected_entry.kind = GRANT_FIXED;
      expected_entry.llid = expected.llid;
      expected_entry.epoch = expected.epoch;
      expected_entry.tag = '0;
      expected_entry.arrival = expected.arrival;
      expected_entry.length_tq = expected.length_tq;
      if (expect_entry !== expected_entry) fail("fixed expected entry wrong");
      if (refund_valid) fail("refund with a fixed grant");
      error = longint'(cycles_sub(cycles_add(arrival, 10), item.astar)) - 10;
      if (error > 2 || error < -2) fail("fixed arrival more than 2 cycles from A*");
      if (error < 0) error = -error;
      if (error > arrival_error_max) arrival_error_max = error;
      check_overlap('{start: arrival, finish: cycles_add(arrival, 5 * item.length), fixed: 1'b1,
                      window: 1'b0});
      releases++;
    end
    finish = reservation_finish(item);
    if (!model_tail_valid || cycles_before(model_tail, finish)) begin
      model_tail = finish;
      model_prev_end = cycles_sub(finish, 5 * longint'(cfg.guard_tq));
      model_prev_guard = longint'(cfg.guard_tq);
    end
    model_tail_valid = 1'b1;
    prune_reservations();
  endtask

  function automatic longint unsigned lead_of(request_t request);
    longint unsigned lead;
    lead = longint'(cfg.proc_margin_tq) + longint'(cfg.gate_lead_tq) + PCS_TX_LATENCY_TQ;
    if (request.source == SOURCE_MOVE) lead += MOVE_EXTRA_TQ;
    return lead;
  endfunction

  // Expected descriptor for the request at the head, then the model update
  task automatic check_push();
    request_t request;
    gate_desc_t expected;
    expect_t expected_entry;
    longint unsigned rtt;
    longint unsigned length;
    longint unsigned earliest_now;
    longint unsigned earliest;
    longint unsigned start;
    longint unsigned arrival;
    longint unsigned egress;
    longint unsigned gap;
    bit tail_decides;
    bit trimmed;
    bit passed;
    time_t placed_now;
    longint unsigned trimmed_refund;
    longint unsigned trim_finish;

    if (pending.size() == 0) fail("push with no request in flight");
    request  = pending.pop_front();
    expected = '0;
    unique case (request.source)
      SOURCE_MOVE: begin
        expected.kind = request.move.kind;
        expected.llid = request.move.llid;
        expected.epoch = request.move.epoch;
        expected.tag = request.move.tag;
        expected.bitmap = request.move.bitmap;
        expected.force_report = request.move.force_report;
        expected.lengths = request.move.lengths;
        expected.total_bytes = request.move.total_bytes;
        expected.moved = 1'b1;
        length = longint'(request.move.length_tq);
      end
      SOURCE_GRANT, SOURCE_ACK: begin
        expected.kind = request.grant.kind;
        expected.llid = request.grant.llid;
        expected.epoch = request.grant.epoch;
        expected.tag = request.grant.tag;
        expected.bitmap = request.grant.bitmap;
        expected.force_report = request.grant.force_report;
        expected.lengths = request.grant.lengths;
        expected.total_bytes = request.grant.total_bytes;
        length = burst_length(request.grant.total_bytes);
        if (length == 65_535) saturated++;
      end
      default: begin
        expected.kind = GRANT_DISCOVERY;
        length = longint'(request.disc.length_tq);
      end
    endcase
    if (request.source == SOURCE_DISC) begin
      rtt = 0;
    end else begin
      if (!request.rtt_known) fail("placed before its RTT look-up");
      rtt = request.rtt;
    end

    // Placement, before the next block, trimmed to its room, or after it
    // A trimmed grant was placed when the trim started, and the trim unit
    // holds it while it works
    placed_now = refund_valid === 1'b1 ? trim_now : now_before;
    earliest_now = cycles_add(cycles_of(placed_now), rtt + 5 * lead_of(request));
    trimmed = 1'b0;
    passed = 1'b0;
    forever begin
      longint unsigned block_start;
      longint unsigned block_finish;
      tail_decides = model_tail_valid && !cycles_before(model_tail, earliest_now);
      earliest = tail_decides ? model_tail : earliest_now;
      start = ((cycles_sub(earliest, rtt) + 4) / 5) % (64'd1 << 32);
      arrival = cycles_add(start * 5, rtt);
      // A trim was decided before the stop, and anything else after it
      if (!cal_model_on || request.source == SOURCE_DISC || (model_stopped && refund_valid !== 1'b1))
        break;
      if (!head_block(model_tail_valid ? model_tail : cycles_sub(cycles_of(placed_now), 1),
                      block_start, block_finish)) begin
        break;
      end
      if (!cycles_before(block_start, cycles_add(arrival, 5 * (length + longint'(cfg.guard_tq)))))
        break;
      if ((request.source == SOURCE_GRANT || request.source == SOURCE_MOVE) &&
          expected.kind == GRANT_DYNAMIC &&
          expected.total_bytes > bytes_t'(cfg.min_grant_bytes) &&
          !cycles_before(block_start,
                         cycles_add(arrival, 5 * (min_length() + longint'(cfg.guard_tq))))) begin
        longint unsigned room;
        longint unsigned payload;
        longint unsigned wire_bytes;
        longint unsigned granted;
        longint unsigned left;
        room = cycles_sub(block_start, arrival) / 5;
        payload = room - longint'(cfg.guard_tq) - longint'(cfg.laser_on_tq) -
                  longint'(cfg.sync_tq) - longint'(cfg.laser_off_tq);
        if (payload > 65_535) payload = 65_535;
        wire_bytes = (payload * bytes_per_tq()) >> 16;
        granted = wire_bytes < longint'(cfg.min_grant_bytes) + REPORT_BYTES_ON_WIRE ?
                  longint'(cfg.min_grant_bytes) : wire_bytes - REPORT_BYTES_ON_WIRE;
        trimmed_refund = longint'(expected.total_bytes) - granted;
        left = granted;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          longint unsigned keep;
          keep = longint'(expected.lengths[q]) < left ? longint'(expected.lengths[q]) : left;
          expected.lengths[q] = qlen_t'(keep);
          if (keep == 0) expected.bitmap[q] = 1'b0;
          left -= keep;
        end
        if (length > max_gap_tq) long_served++;
        expected.total_bytes = bytes_t'(granted);
        length = burst_length(bytes_t'(granted));
        if (cycles_before(block_start, cycles_add(arrival, 5 * (length + longint'(cfg.guard_tq)))))
          fail("trimmed grant does not fit its room");
        trimmed = 1'b1;
        trim_finish = block_finish;
        trims++;
        break;
      end
      if (passed) fail("placement passes a second block");
      passed = 1'b1;
      passes++;
      model_tail = block_finish;
      model_tail_valid = 1'b1;
      model_prev_end = cycles_sub(block_finish, 5 * longint'(cfg.guard_tq));
      model_prev_guard = longint'(cfg.guard_tq);
    end
    egress = (start + (64'd1 << 32) - longint'(cfg.proc_margin_tq) - PCS_TX_LATENCY_TQ) %
             (64'd1 << 32);
    expected.start_tq = tq_t'(start);
    expected.length_tq = 16'(length);
    expected.arrival = time_of(arrival);
    expected.latest_egress_tq = tq_t'(egress);
    expected.expect_index = index_counter;

    expected_entry.kind = expected.kind;
    expected_entry.llid = expected.llid;
    expected_entry.epoch = expected.epoch;
    expected_entry.tag = expected.tag;
    expected_entry.arrival = expected.arrival;
    expected_entry.length_tq = expected.length_tq;

    if (gate !== expected) begin
      $display("  got      kind %0d start %0d len %0d arr %0d total %0d bitmap %h egress %0d moved %0d",
               gate.kind, gate.start_tq, gate.length_tq, cycles_of(gate.arrival), gate.total_bytes, gate.bitmap,
               gate.latest_egress_tq, gate.moved);
      $display("  expected kind %0d start %0d len %0d arr %0d total %0d bitmap %h egress %0d moved %0d",
               expected.kind, expected.start_tq, expected.length_tq, cycles_of(expected.arrival),
               expected.total_bytes, expected.bitmap, expected.latest_egress_tq, expected.moved);
      $display("  tail %0d valid %0d trimmed %0d passed %0d", model_tail, model_tail_valid, trimmed, passed);
      foreach (reservations[i]) begin
        if (cycles_before(reservations[i].astar, cycles_add(arrival, 100_000)) &&
            cycles_before(cycles_sub(arrival, 100_000), reservations[i].astar))
          $display("  res astar %0d len %0d period %0d released %0d finish %0d", reservations[i].astar,
                   reservations[i].length, reservations[i].period, reservations[i].released,
                   reservation_finish(reservations[i]));
      end
      $display("  rtl head valid %0d frontier %0d start %0d end %0d blocks %0d open %0d", u_dut.head_valid,
               u_dut.head_frontier, cycles_of(u_dut.head_start), cycles_of(u_dut.head_end),
               u_dut.u_place_walker.block_count_q, u_dut.u_place_walker.open_valid_q);
      $display("  first_exact %0d period %0d cfgperiod %0d gen %0d min_len %0d guard %0d", first_exact, exact_cycle(first_exact), cfg.cycle_period, generated_periods, min_length(), cfg.guard_tq);
      fail($sformatf(
           "GATE descriptor wrong (source %s, rtt %0d cycles, %s)",
           request.source.name(),
           rtt,
           tail_decides ? "tail" : "now"
           ));
    end
    if (expect_entry !== expected_entry) fail("expected entry wrong");
    if (refund_valid !== trimmed) fail(trimmed ? "no refund with a trimmed grant" : "refund without a trim");
    if (trimmed && refund !== '{llid: expected.llid, epoch: expected.epoch,
                                bytes: bytes_t'(trimmed_refund)}) begin
      fail("refund wrong");
    end

    // Invariants, checked apart from the field comparison
    if (cycles_sub(arrival, earliest) >= 5) fail("arrival not within one TQ of E");
    if (model_tail_valid && cycles_before(arrival, model_tail)) fail("arrival before the tail");
    if (model_tail_valid && tail_decides && !cal_model_on) begin
      gap = cycles_sub(arrival, model_prev_end);
      if (gap < 5 * model_prev_guard || gap >= 5 * model_prev_guard + 5) begin
        fail($sformatf("gap %0d cycles for guard %0d TQ", gap, model_prev_guard));
      end
    end
    if (tq_t'(gate.latest_egress_tq + cfg.proc_margin_tq + PCS_TX_LATENCY_TQ) != gate.start_tq) begin
      fail("latest egress rule");
    end
    if (tq_t'(gate.latest_egress_tq - now.tq - cfg.gate_lead_tq + 1) >= 32'h8000_0000) begin
      fail("GATE already late when pushed");
    end
    if (request.source == SOURCE_DISC) begin
      window_due = 1'b1;
      window_expected.open_time = time_of(arrival);
      window_expected.close_time = time_of(cycles_add(arrival, 5 * length));
    end
    if (arrival + 5 * length >= TIME_MOD) begin
      wraps_inside++;
      burst_across_wrap_c : cover (1'b1);
    end

    // Harness cover records
    case (cycles_sub(arrival, earliest))
      0: round_delta_0_c : cover (1'b1);
      1: round_delta_1_c : cover (1'b1);
      2: round_delta_2_c : cover (1'b1);
      3: round_delta_3_c : cover (1'b1);
      4: round_delta_4_c : cover (1'b1);
      default: ;
    endcase
    if (request.source == SOURCE_MOVE) move_c : cover (1'b1);
    if (measure_latency && !trimmed && !passed) begin
      int unsigned latency;
      latency = int'(cycle - request.offer_cycle);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_samples++;
    end

    last_latency = cycle - request.offer_cycle;
    if (gap_watch && request.source == SOURCE_GRANT) gap_arrivals.push_back(arrival);
    if (tail_decides) at_tail++;
    else at_now++;
    counts[request.source]++;
    pushes++;
    if (cal_model_on) begin
      check_overlap('{start: arrival, finish: cycles_add(arrival, 5 * length), fixed: 1'b0,
                      window: request.source == SOURCE_DISC});
      if (cycles_before(cycles_add(cycles_of(now), 5 * (longint'(cfg.release_lead_tq) +
                                                        2 * longint'(cfg.cycle_period) / 256)),
                        arrival)) begin
        far_ahead++;
      end
    end
    model_tail_valid = 1'b1;
    model_tail = trimmed ? trim_finish : cycles_add(arrival, 5 * (length + longint'(cfg.guard_tq)));
    model_prev_end = cycles_add(arrival, 5 * length);
    model_prev_guard = longint'(cfg.guard_tq);
    note_swap(request.offer_cycle);
  endtask

  // Model reset, with the sources and the ranging model
  task automatic clear_model();
    pending.delete();
    release_pending.delete();
    model_tail_valid = 1'b0;
    response_due.delete();
    response_value.delete();
    window_due = 1'b0;
    move_valid = 1'b0;
    grant_valid = 1'b0;
    ack_valid = 1'b0;
    disc_valid = 1'b0;
    response_valid = 1'b0;
  endtask

  // Monitor, on values before the edge
  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    bit taken[4];
    request_t settled;
    if (!rst_n) begin
      if (move_ready || grant_ready || ack_ready || disc_ready) fail("ready in reset");
      if (expect_valid || gate_valid || lookup_valid || window_valid) fail("valid in reset");
    end else begin
      // Arbitration
      taken[SOURCE_MOVE]  = move_valid && move_ready;
      taken[SOURCE_GRANT] = grant_valid && grant_ready;
      taken[SOURCE_ACK]   = ack_valid && ack_ready;
      taken[SOURCE_DISC]  = disc_valid && disc_ready;
      if (int'(taken[0]) + int'(taken[1]) + int'(taken[2]) + int'(taken[3]) > 1) begin
        fail("two requests taken in one cycle");
      end
      if (grant_ready && move_valid) fail("DBA grant ready while a move waits");
      if (ack_ready && (move_valid || grant_valid)) fail("ack grant ready ahead of priority");
      if (disc_ready && (move_valid || grant_valid || ack_valid))
        fail("discovery ahead of priority");
      for (int source = 0; source < 4; source++) begin
        if (taken[source]) begin
          request_t request;
          request = '{
            source: source_e'(source),
            move: move,
            grant: grant,
            disc: disc,
            rtt_known: 1'b0,
            rtt: 0,
            offer_cycle: 0
          };
          unique case (source)
            SOURCE_MOVE: request.offer_cycle = move_since;
            SOURCE_GRANT: request.offer_cycle = grant_since;
            SOURCE_ACK: begin
              request.grant = ack;
              request.offer_cycle = ack_since;
            end
            default: request.offer_cycle = disc_since;
          endcase
          pending.push_back(request);
        end
      end
      if (u_dut.u_output.trim_start) trim_now = now_before;
      if (u_dut.u_release_path.release_take && start_check &&
          cycles_before(cycles_of(u_dut.release_arrival), start_after)) begin
        fail($sformatf("reservation at %0d released, before now + release_lead_tq at the start (%0d)",
                       cycles_of(u_dut.release_arrival), start_after));
      end
      if (u_dut.u_release_path.release_take) begin
        request_t request;
        request = '{
          source: SOURCE_RELEASE,
          move: '0,
          grant: '0,
          disc: '0,
          rtt_known: 1'b0,
          rtt: 0,
          offer_cycle: cycle
        };
        request.grant.llid = u_dut.release_llid;
        if (!cal_model_on) fail("release while the calendar is off");
        release_pending.push_back(request);
      end
      if (!cfg.sched_enable && cal_release_bank !== cal_active_bank) begin
        fail("release bank does not follow the active bank while stopped");
      end

      // Bank hand-over recorded by the placement walker
      if (u_dut.u_place_walker.switch_valid_q && !switch_seen) begin
        int unsigned period;
        switch_seen = 1'b1;
        period = int'(u_dut.u_place_walker.switch_period_q);
        if (u_dut.u_place_walker.switch_bank_q !== cal_active_bank) fail("switch to the wrong bank");
        if (!cycles_before(cycles_of(flip_now), period_start(period))) begin
          fail("bank change applied to a period that began before the swap");
        end
        foreach (reservations[i]) begin
          if (reservations[i].period >= period && reservations[i].released) begin
            fail("a reservation of the new bank's period was released from the old bank");
          end
        end
        while (reservations.size() > 0 && reservations[$].period >= period) begin
          void'(reservations.pop_back());
        end
        if (generated_periods > period) generated_periods = period;
        switch_periods.push_back(period);
        switch_banks.push_back(cal_active_bank);
        bank_switches++;
      end else if (!u_dut.u_place_walker.switch_valid_q) begin
        switch_seen = 1'b0;
      end

      // Look-ups are made in request order, on each path
      if (lookup_valid && lookup_ready && u_dut.u_release_path.own_lookup) begin
        int unsigned found;
        found = release_pending.size();
        for (int i = 0; i < release_pending.size(); i++) begin
          if (!release_pending[i].rtt_known) begin
            found = i;
            break;
          end
        end
        if (found == release_pending.size()) fail("look-up with no release waiting for one");
        if (lookup_llid != release_pending[found].grant.llid) fail("release look-up for the wrong LLID");
        release_pending[found].rtt_known = 1'b1;
        begin
          longint unsigned due;
          due = cycle + 2 + random_range(response_extra);
          if (response_due.size() != 0 && due <= response_due[$]) due = response_due[$] + 1;
          response_due.push_back(due);
          response_value.push_back(rtt_table[lookup_llid]);
        end
      end else if (lookup_valid && lookup_ready) begin
        int unsigned found;
        found = pending.size();
        for (int i = 0; i < pending.size(); i++) begin
          if (pending[i].source != SOURCE_DISC && !pending[i].rtt_known) begin
            found = i;
            break;
          end
        end
        if (found == pending.size()) fail("look-up with no request waiting for one");
        if (pending[found].source == SOURCE_MOVE ? lookup_llid != pending[found].move.llid :
            lookup_llid != pending[found].grant.llid) begin
          fail("look-up for the wrong LLID");
        end
        pending[found].rtt_known = 1'b1;
        pending[found].rtt = rtt_table[lookup_llid];
        begin
          longint unsigned due;
          due = cycle + 2 + random_range(response_extra);
          if (response_due.size() != 0 && due <= response_due[$]) due = response_due[$] + 1;
          response_due.push_back(due);
          response_value.push_back(rtt_table[lookup_llid]);
        end
      end

      // Placements
      if (expect_valid !== gate_valid) fail("expected entry and descriptor not pushed together");
      if (gate_valid && !(gate_ready && expect_ready)) fail("valid while a receiver is not ready");
      if (refund_valid && !gate_valid) fail("refund without a push");
      if (window_valid) begin
        if (!window_due) fail("discovery window report with no window placed");
        if (window !== window_expected) fail("discovery window report wrong");
        window_due = 1'b0;
      end else if (window_due) begin
        fail("discovery window not reported in the cycle after its push");
      end
      if (gate_valid && gate.kind == GRANT_FIXED) begin
        if (release_pending.size() == 0) fail("fixed GATE with no release in flight");
        if (!release_pending[0].rtt_known) fail("release pushed before its RTT look-up");
        settled = release_pending.pop_front();
        check_release(1'b1);
        note_swap(settled.offer_cycle);
        counts[SOURCE_RELEASE]++;
        index_counter   = index_counter + 1'b1;
        last_push_cycle = cycle;
      end else if (gate_valid) begin
        check_push();
        index_counter   = index_counter + 1'b1;
        last_push_cycle = cycle;
      end else if (u_dut.u_output.settle && u_dut.u_output.out_decision_q == 2) begin
        if (release_pending.size() == 0) fail("silent settle of no release");
        settled = release_pending.pop_front();
        check_release(1'b0);
        note_swap(settled.offer_cycle);
        last_push_cycle = cycle;
      end else if (pending.size() + release_pending.size() != 0 &&
                   cycle - last_push_cycle > STALL_LIMIT) begin
        fail("no placement for too long");
      end
      if (pending.size() + release_pending.size() == 0) last_push_cycle = cycle;
      if (!(expect_ready && gate_ready)) stalled_cycles++;
    end
    now_prev = now_before;
    now_before = now;
  end

  // Drivers, one time unit after the edge
  function automatic gate_desc_t noise_desc();
    logic [$bits(gate_desc_t)-1:0] bits;
    for (int i = 0; i < $bits(gate_desc_t); i += 32) bits[i+:32] = random_word();
    return bits;
  endfunction

  function automatic grant_req_t noise_grant();
    logic [$bits(grant_req_t)-1:0] bits;
    for (int i = 0; i < $bits(grant_req_t); i += 32) bits[i+:32] = random_word();
    return bits;
  endfunction

  function automatic grant_req_t random_grant(bit poll_allowed);
    grant_req_t result;
    result.kind = (poll_allowed && random_range(3) == 0) ? GRANT_POLL : GRANT_DYNAMIC;
    result.llid = llid_t'(random_word());
    result.epoch = epoch_t'(random_word());
    result.tag = tag_t'(random_word());
    result.bitmap = qmask_t'(random_word());
    result.force_report = qmask_t'(random_word());
    for (int q = 0; q < NUM_QUEUES; q++) result.lengths[q] = qlen_t'(random_word());
    if (result.kind == GRANT_POLL) begin
      result.total_bytes = '0;
    end else if (max_bytes > 1_000 && random_range(50) == 0) begin
      result.total_bytes = bytes_t'(random_word());
    end else begin
      result.total_bytes = bytes_t'(random_range(max_bytes));
    end
    return result;
  endfunction

  function automatic gate_desc_t random_move();
    gate_desc_t result;
    grant_req_t base;
    result = noise_desc();
    base = random_grant(1'b1);
    result.kind = random_range(4) == 0 ? GRANT_REG_ACK : base.kind;
    result.moved = 1'b0;
    result.length_tq = 16'(random_range(1, max_window > 3_000 ? 3_000 : max_window));
    if (cal_model_on) begin
      if (result.kind != GRANT_DYNAMIC) result.total_bytes = '0;
      result.length_tq = 16'(burst_length(result.total_bytes));
    end
    return result;
  endfunction

  always @(posedge clk) begin
    bit move_taken;
    bit grant_taken;
    bit ack_taken;
    bit disc_taken;
    move_taken  = move_valid && move_ready;
    grant_taken = grant_valid && grant_ready;
    ack_taken   = ack_valid && ack_ready;
    disc_taken  = disc_valid && disc_ready;
    #1;
    if (!rst_n) begin
      clear_model();
    end else begin
      if (move_taken) move_valid = 1'b0;
      if (grant_taken) grant_valid = 1'b0;
      if (ack_taken) ack_valid = 1'b0;
      if (disc_taken) disc_valid = 1'b0;
      if (!move_valid && sources_on && random_range(9_999) < move_rate) begin
        move_valid = 1'b1;
        move = random_move();
        move_since = cycle + 1;
      end
      if (!grant_valid && sources_on && random_range(9_999) < grant_rate) begin
        grant_valid = 1'b1;
        grant = random_grant(1'b1);
        grant_since = cycle + 1;
      end
      if (!ack_valid && sources_on && random_range(9_999) < ack_rate) begin
        ack_valid = 1'b1;
        ack = random_grant(1'b0);
        ack.kind = GRANT_REG_ACK;
        ack.total_bytes = '0;
        ack_since = cycle + 1;
      end
      if (!disc_valid && sources_on && random_range(9_999) < disc_rate) begin
        disc_valid = 1'b1;
        disc.length_tq = 16'(random_range(1, max_window));
        disc_since = cycle + 1;
      end
      if (!move_valid) move = random_move();
      if (!grant_valid) grant = noise_grant();
      if (!ack_valid) ack = noise_grant();
      if (!disc_valid) disc = discovery_req_t'(random_word());

      // Ranging model, answering in order 2 cycles or more after acceptance
      if (response_due.size() != 0 && response_due[0] == cycle + 1) begin
        response_valid = 1'b1;
        response = rtt_of(response_value[0]);
        void'(response_due.pop_front());
        void'(response_value.pop_front());
      end else begin
        response_valid = 1'b0;
        response = rtt_t'(random_word());
      end
      lookup_ready = random_range(99) < lookup_ready_rate;

      // Receivers
      expect_ready = random_range(99) < expect_ready_rate;
      gate_ready   = random_range(99) < gate_ready_rate;
      refund_ready = random_range(99) < expect_ready_rate && !refund_held;
      expect_index = index_counter;
    end
  end

  // TB time base, with boundaries as the time base pulses them
  always @(posedge clk) begin
    time_t next;
    next = now;
    if (now.phase == 3'd4) begin
      next.tq = now.tq + 1;
      next.phase = '0;
    end else begin
      next.phase = now.phase + 1'b1;
    end
    now <= next;
    if (cfg.cycle_period != '0 &&
        exact_cycle((tb_last_exact + longint'(cfg.cycle_period)) % EXACT_MOD) == cycles_of(next)) begin
      tb_last_exact = (tb_last_exact + longint'(cfg.cycle_period)) % EXACT_MOD;
      cycle_boundary <= 1'b1;
    end else begin
      cycle_boundary <= 1'b0;
    end
    last_boundary <= (TQ_W + 8)'(tb_last_exact);
  end

  // Test sequence
  task automatic run(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic drain();
    int unsigned waited;
    sources_on = 1'b0;
    expect_ready_rate = 100;
    gate_ready_rate = 100;
    lookup_ready_rate = 100;
    response_extra = 0;
    while (pending.size() != 0 || release_pending.size() != 0 || move_valid || grant_valid || ack_valid || disc_valid ||
           response_due.size() != 0 || response_valid) begin
      run(1);
      waited++;
      if (waited > 20_000) fail("drain did not finish");
    end
    run(4);
  endtask

  // A jump of now (a time load) makes the timeline forget its tail
  task automatic jump_now(tq_t distance);
    now.tq = now.tq + distance;
    tb_last_exact = longint'(now.tq) * 256;
    model_tail_valid = 1'b0;
    run(2);
  endtask

  task automatic reset_dut(int unsigned cycles);
    #1;
    rst_n = 1'b0;
    run(cycles);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic random_config(bit light);
    cfg.laser_on_tq = 8'(random_range(light ? 4 : 255));
    cfg.laser_off_tq = 8'(random_range(light ? 4 : 255));
    cfg.sync_tq = 8'(random_range(light ? 8 : 255));
    cfg.guard_tq = 8'(random_range(light ? 4 : 255));
    cfg.proc_margin_tq = 16'(random_range(4000));
    cfg.gate_lead_tq = 16'(random_range(4000));
    cfg.coding_mult = (random_range(3) == 0 && !light) ? 18'(random_word()) : 18'h0_0D33;
    run(6);
  endtask

  // RTTs over 0 to 20 km, or bunched within a few TQ when close is set
  task automatic random_rtts(bit close);
    longint unsigned base;
    base = random_range(MAX_RTT_CYCLES);
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      if (close) begin
        rtt_table[llid] = base + random_range(40);
      end else begin
        unique case (random_range(
          9
        ))
          0: rtt_table[llid] = 0;
          1: rtt_table[llid] = 5 * ((1 << RTT_TQ_W) - 1) + 4;
          default: rtt_table[llid] = random_range(MAX_RTT_CYCLES + 4);
        endcase
      end
    end
  endtask

  // Offer rates in requests per 10000 cycles. A light load leaves time for
  // now to overtake the tail between requests.
  task automatic traffic(int unsigned cycles, int unsigned load);
    sources_on = 1'b1;
    for (int unsigned done = 0; done < cycles; done += 500) begin
      if (load < 100) begin
        move_rate  = load / 40;
        grant_rate = load / 2;
        ack_rate   = load / 8;
        disc_rate  = load / 40;
      end else begin
        move_rate  = random_range(load / 4);
        grant_rate = random_range(load);
        ack_rate   = random_range(load / 4);
        disc_rate  = random_range(load / 8);
      end
      expect_ready_rate = random_range(3) == 0 ? 100 : random_range(20, 100);
      gate_ready_rate = random_range(3) == 0 ? 100 : random_range(20, 100);
      lookup_ready_rate = random_range(3) == 0 ? 100 : random_range(30, 100);
      response_extra = random_range(3) == 0 ? random_range(12) : 0;
      if (load < 100) begin
        max_bytes  = 200;
        max_window = 30;
      end else begin
        max_bytes  = random_range(1) ? 2_000 : 65_000;
        max_window = 20_000;
      end
      run(500);
    end
  endtask

  // Calendar runs

  // Leads that keep every earliest arrival, moves included, below
  // now + release_lead_tq for the RTTs in use
  task automatic calendar_config(bit dense, bit far);
    cfg.sched_enable = 1'b0;
    run(4);
    reset_dut(2);
    cfg.laser_on_tq = 8'(random_range(40));
    cfg.laser_off_tq = 8'(random_range(40));
    cfg.sync_tq = 8'(random_range(60));
    cfg.guard_tq = 8'(random_range(1, 30));
    cfg.proc_margin_tq = 16'(random_range(100, far ? 2500 : 800));
    cfg.gate_lead_tq = 16'(random_range(32, far ? 500 : 200));
    cfg.coding_mult = random_range(2) == 0 ? 18'(random_range(18'h0800, 18'h2000)) : 18'h0_0D33;
    cfg.min_grant_bytes = 16'(random_range(200, 2000));
    cfg.cycle_period = dense ? 24'(random_range(4096 * 256, 5000 * 256)) :
                               24'(random_range(4096 * 256, 9000 * 256));
    cfg.trim_bytes_per_tq = 32'(bytes_per_tq());
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      rtt_table[llid] = far ? random_range(5 * 16_383 + 4) : random_range(5 * 1_500);
    end
    cfg.release_lead_tq = 20'((far ? 16_384 : 1_501) + int'(cfg.proc_margin_tq) + int'(cfg.gate_lead_tq) + 540 +
                              MOVE_EXTRA_TQ + random_range(far ? 4000 : 500));
    tb_last_exact = longint'(now.tq) * 256;
    run(8);
  endtask

  // Calendar in one bank: sorted phases, each reservation at least its burst
  // plus a guard plus 1 TQ from the next (across the period's end too), and
  // the gap across the end holding a minimum grant
  task automatic make_calendar(bit bank, int unsigned count, bit dense);
    longint unsigned period_tq;
    longint unsigned lengths[CAL_ENTRIES];
    longint unsigned bytes[CAL_ENTRIES];
    longint unsigned needed;
    longint unsigned slack;
    longint unsigned phase;
    longint unsigned guard;
    period_tq = longint'(cfg.cycle_period) / 256;
    guard = longint'(cfg.guard_tq);
    forever begin
      needed = min_length() + 2 * guard + 4;
      for (int i = 0; i < int'(count); i++) begin
        bytes[i] = dense ? random_range(64, 1500) : random_range(64, 12_000);
        lengths[i] = burst_length(bytes_t'(bytes[i]));
        needed += lengths[i] + guard + 1;
      end
      if (needed + 8 < period_tq) break;
      count = count > 1 ? count - 1 : 1;
    end
    slack = period_tq - needed - 4;
    phase = random_range(0, int'(slack / 8));
    slack -= phase;
    cal_banks[bank] = '0;
    max_gap_tq = 0;
    for (int i = 0; i < int'(count); i++) begin
      longint unsigned extra;
      cal_banks[bank][i].valid = 1'b1;
      cal_banks[bank][i].llid = llid_t'(random_word());
      cal_banks[bank][i].phase_tq = 23'(phase);
      cal_banks[bank][i].length_bytes = 16'(bytes[i]);
      extra = 0;
      if (!(dense && random_range(2) != 0) && slack > 0) begin
        extra = random_range(0, int'(slack / 2));
      end
      slack -= extra;
      if (i + 1 < int'(count) && 1 + extra > max_gap_tq) max_gap_tq = guard + 1 + extra;
      phase += lengths[i] + guard + 1 + extra;
    end
    if (period_tq - phase + guard + 1 > max_gap_tq) max_gap_tq = period_tq - phase + guard + 1;
    cal_counts[bank] = cal_count_t'(count);
  endtask

  // LLID state of the reservations: a few inactive, random epochs
  task automatic calendar_llids();
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      active[llid] = random_range(7) != 0;
      epoch[llid] = epoch_t'(random_word());
    end
  endtask

  // Start the walkers as the timeline does: the first period that begins
  // after now + release_lead_tq as it stood in the cycle before, and at least
  // 2 cycles after the tail
  task automatic calendar_start();
    longint unsigned after;
    longint unsigned exact;
    drain();
    old_bank = cal_active_bank;
    switch_periods.delete();
    switch_banks.delete();
    reservations.delete();
    intervals.delete();
    generated_periods = 0;
    swap_made = 1'b0;
    #1;
    cfg.sched_enable = 1'b1;
    after = cycles_add(cycles_sub(cycles_of(now), 1), 5 * longint'(cfg.release_lead_tq));
    if (model_tail_valid && cycles_before(after, cycles_add(model_tail, 1))) begin
      after = cycles_add(model_tail, 1);
    end
    exact = tb_last_exact;
    while (!cycles_before(after, exact_cycle(exact))) begin
      exact = (exact + longint'(cfg.cycle_period)) % EXACT_MOD;
    end
    first_exact = exact;
    cal_model_on = 1'b1;
    run(1);
  endtask

  task automatic calendar_stop();
    drain();
    backpressure_on = 1'b0;
    #1;
    cfg.sched_enable = 1'b0;
    run(20);
    drain();
    cal_model_on = 1'b0;
  endtask

  task automatic calendar_traffic(int unsigned cycles, int unsigned grants, int unsigned others,
                                  int unsigned windows, int unsigned bytes, bit backpressure);
    sources_on = 1'b1;
    backpressure_on = backpressure;
    for (int unsigned done = 0; done < cycles; done += 500) begin
      grant_rate = random_range(grants);
      move_rate = random_range(others / 4);
      ack_rate = random_range(others);
      disc_rate = random_range(windows);
      max_bytes = random_range(1) ? bytes : 4_000;
      max_window = 20_000;
      expect_ready_rate = !backpressure || random_range(3) == 0 ? 100 : random_range(50, 100);
      gate_ready_rate = !backpressure || random_range(3) == 0 ? 100 : random_range(50, 100);
      lookup_ready_rate = !backpressure || random_range(3) == 0 ? 100 : random_range(50, 100);
      response_extra = backpressure && random_range(3) == 0 ? random_range(12) : 0;
      run(500);
    end
    sources_on = 1'b0;
  endtask

  // Hand-over bound of the last swap
  // The release walker must reach the new bank within two service cycles of
  // the swap's boundary, plus however far the tail then stood beyond
  // now + release_lead_tq. The model's tail at the swap misses requests that
  // were placed but not yet pushed, so every request offered before the swap
  // moves the end when it is pushed. Under traffic we allow the release
  // lateness of a loaded run on top.
  function automatic void note_swap(longint unsigned offer_cycle);
    if (swap_made && offer_cycle <= swap_cycle && model_tail_valid && cycles_before(swap_end, model_tail)) begin
      swap_end = model_tail;
    end
  endfunction

  function automatic void record_swap();
    swap_made = 1'b1;
    swap_cycle = cycle;
    swap_horizon = cycles_add(cycles_of(flip_now), 5 * longint'(cfg.release_lead_tq));
    swap_end = swap_horizon;
    if (model_tail_valid && cycles_before(swap_end, model_tail)) swap_end = model_tail;
    foreach (reservations[i]) begin
      if (!cycles_before(swap_horizon, reservations[i].astar) &&
          cycles_before(swap_end, reservation_finish(reservations[i]))) begin
        swap_end = reservation_finish(reservations[i]);
      end
    end
  endfunction

  function automatic longint unsigned handover_bound(bit loaded);
    return 2 * ((5 * longint'(cfg.cycle_period) + 255) / 256) +
           cycles_sub(swap_end, swap_horizon) + (loaded ? RELEASE_SLACK_LOADED : HANDOVER_SLACK);
  endfunction

  task automatic wait_handover(bit loaded);
    longint unsigned waited;
    waited = cycles_sub(cycles_of(now), cycles_of(flip_now));
    while (cal_release_bank !== cal_active_bank) begin
      if (!swap_made) fail("release walker off the active bank with no swap");
      run(1);
      waited = cycles_sub(cycles_of(now), cycles_of(flip_now));
      if (waited > handover_bound(loaded)) begin
        fail($sformatf("release walker still on the old bank %0d cycles after the swap (limit %0d)", waited,
                       handover_bound(loaded)));
      end
    end
    if (!loaded && waited > handover_max) begin
      handover_max = waited;
      handover_limit = handover_bound(1'b0);
    end
  endtask

  // A swap at a service-cycle boundary, once the release walker has left the
  // old bank; the shadow bank gets a new calendar first
  task automatic flip_bank(int unsigned count, bit dense);
    wait_handover(1'b1);
    void'(next_release());
    make_calendar(!cal_active_bank, count, dense);
    run(random_range(100, 2000));
    @(posedge clk);
    while (cycle_boundary !== 1'b1) @(posedge clk);
    #1;
    cal_active_bank = !cal_active_bank;
    flip_now = now;
    record_swap();
    run(1);
  endtask

  task automatic calendar_runs();

    // Idle latency with a sparse calendar running
    calendar_config(1'b0, 1'b0);
    calendar_llids();
    make_calendar(cal_active_bank, 2, 1'b0);
    calendar_start();
    latency_max = 0;
    latency_samples = 0;
    measure_latency = 1'b1;
    for (int i = 0; i < 16; i++) begin
      grant_valid = 1'b1;
      grant = random_grant(1'b1);
      grant.total_bytes = bytes_t'(random_range(200));
      grant_since = cycle + 1;
      run(60);
    end
    measure_latency = 1'b0;
    $display("timeline: idle latency with the calendar running %0d cycles over %0d placements",
             latency_max, latency_samples);
    if (latency_samples < 8 || latency_max > LATENCY_BUDGET) fail("latency with the calendar on");
    calendar_stop();

    // Random calendars, random RTTs and load, with and without backpressure
    phase_name = "random calendars";
    for (int round = 0; round < 12; round++) begin
      calendar_config(round % 2 == 1, round == 0);
      calendar_llids();
      make_calendar(cal_active_bank, random_range(1, round % 2 == 1 ? 32 : 8), round % 2 == 1);
      calendar_start();
      calendar_traffic(round == 0 ? 250_000 : 80_000, round % 3 == 0 ? 3_000 : 800, 400, 0, 65_000, round % 2 == 0);
      calendar_stop();
    end

  endtask

  task automatic calendar_window_runs();

    // Tail far ahead of now: big grants at full rate
    phase_name = "tail far ahead";
    for (int round = 0; round < 2; round++) begin
      calendar_config(1'b1, 1'b0);
      calendar_llids();
      make_calendar(cal_active_bank, random_range(4, 16), 1'b1);
      calendar_start();
      calendar_traffic(6_000, 10_000, 0, 0, 65_000, 1'b0);
      calendar_stop();
    end

    // Discovery windows over reservations
    phase_name = "discovery windows";
    for (int round = 0; round < 5; round++) begin
      calendar_config(round % 2 == 1, 1'b0);
      calendar_llids();
      make_calendar(cal_active_bank, random_range(4, 20), round % 2 == 1);
      calendar_start();
      calendar_traffic(60_000, 1_500, 200, 400, 20_000, round % 3 == 2);
      calendar_stop();
    end

    // Bank changes while the walkers run
    phase_name = "bank changes";
    calendar_config(1'b0, 1'b0);
    calendar_llids();
    make_calendar(cal_active_bank, 6, 1'b0);
    calendar_start();
    for (int flip = 0; flip < 6; flip++) begin
      fork
        calendar_traffic(3_000, 400, 200, 0, 4_000, 1'b1);
        flip_bank(random_range(1, 12), flip % 2 == 1);
      join
    end
    calendar_traffic(20_000, 400, 200, 0, 4_000, 1'b1);
    calendar_stop();

    // Hand-over on idle one-entry calendars, where the placement walker could
    // otherwise read several periods ahead
    phase_name = "hand-over bound";
    for (int round = 0; round < 2; round++) begin
      calendar_config(1'b0, round == 1);
      calendar_llids();
      make_calendar(cal_active_bank, 1, 1'b0);
      calendar_start();
      run(random_range(30_000, 60_000));
      for (int flip = 0; flip < 4; flip++) begin
        flip_bank(flip == 2 ? 0 : 1, 1'b0);
        wait_handover(1'b0);
        run(random_range(1_000, 20_000));
      end
      calendar_stop();
    end
    $display("timeline: hand-over took up to %0d cycles after the boundary (limit then %0d)", handover_max,
             handover_limit);

    // Light load, so that windows reach past now + release_lead_tq and the
    // reservations under them are released while the windows are still in
    // the overlap list
    phase_name = "windows at light load";
    calendar_config(1'b0, 1'b0);
    calendar_llids();
    make_calendar(cal_active_bank, 8, 1'b0);
    calendar_start();
    // The random windows land at the tail, which their own lengths can carry
    // far past the releases of this phase, so one window is placed from now
    // first. It covers at least the first whole period the walkers release.
    disc_valid = 1'b1;
    disc.length_tq = 16'(cfg.release_lead_tq + 2 * (cfg.cycle_period / 256));
    disc_since = cycle + 1;
    calendar_traffic(100_000, 20, 20, 2, 2_000, 1'b0);
    calendar_stop();

    // A reset with the scheduler left enabled and bank 1 active. The release
    // walker must read the active bank from the first cycle after the reset,
    // before and after the walkers start. Both banks are empty, so nothing is
    // released while the calendar model is off.
    phase_name = "reset while enabled";
    calendar_config(1'b0, 1'b0);
    #1;
    cal_counts = '0;
    cal_active_bank = 1'b1;
    cfg.sched_enable = 1'b1;
    rst_n = 1'b0;
    run(3);
    #1;
    rst_n = 1'b1;
    for (int step = 0; step < 40; step++) begin
      @(negedge clk);
      if (cal_release_bank !== cal_active_bank) begin
        fail("release walker off the active bank after a reset with the scheduler enabled");
      end
    end
    begin
      int unsigned placed_before;
      placed_before = pushes;
      for (int i = 0; i < 8; i++) begin
        #1;
        grant_valid = 1'b1;
        grant = random_grant(1'b1);
        grant.total_bytes = bytes_t'(random_range(200));
        run(400);
      end
      drain();
      if (pushes < placed_before + 8) fail("grants after a reset with the scheduler enabled not placed");
    end
    #1;
    cfg.sched_enable = 1'b0;
    run(20);
    #1;
    cal_active_bank = 1'b0;
    run(2);
  endtask


  // Directed cases

  task automatic run_until(longint unsigned target);
    while (cycles_before(cycles_of(now), target)) run(1);
  endtask

  // A calendar run with every LLID active
  task automatic directed_start(int unsigned count, bit dense);
    calendar_config(dense, 1'b0);
    calendar_llids();
    active = '1;
    make_calendar(cal_active_bank, count, dense);
    calendar_start();
  endtask

  // First cycle whose previous now plus the release lead reaches A*
  function automatic longint unsigned release_cycle(longint unsigned astar);
    return cycles_add(cycles_sub(astar, 5 * longint'(cfg.release_lead_tq)), 1);
  endfunction

  // RTT that puts the earliest arrival of a request offered now at the given
  // time, for a request that reaches the placement stage after the given
  // number of cycles
  function automatic longint unsigned rtt_for(longint unsigned arrival, longint unsigned ahead);
    longint unsigned lead;
    lead = 5 * (longint'(cfg.proc_margin_tq) + longint'(cfg.gate_lead_tq) + PCS_TX_LATENCY_TQ);
    return cycles_sub(arrival, cycles_add(cycles_of(now), ahead + lead));
  endfunction

  task automatic offer_grant(int unsigned llid, bytes_t bytes);
    grant_valid = 1'b1;
    grant = random_grant(1'b0);
    grant.kind = GRANT_DYNAMIC;
    grant.llid = llid_t'(llid);
    grant.total_bytes = bytes;
    grant_since = cycle + 1;
  endtask

  // Full calendar of 32 reservations 50 TQ apart, which form one block
  task automatic full_calendar_config();
    calendar_config(1'b1, 1'b0);
    cfg.laser_on_tq = 8'd1;
    cfg.laser_off_tq = 8'd1;
    cfg.sync_tq = 8'd2;
    cfg.guard_tq = 8'd2;
    cfg.coding_mult = 18'h0_0D33;
    cfg.min_grant_bytes = 16'd200;
    cfg.trim_bytes_per_tq = 32'(bytes_per_tq());
    cfg.cycle_period = 24'(4096 * 256);
    run(8);
    calendar_llids();
    active = '1;
  endtask

  task automatic full_calendar(bit bank);
    cal_banks[bank] = '0;
    for (int i = 0; i < 32; i++) begin
      cal_banks[bank][i].valid = 1'b1;
      cal_banks[bank][i].llid = llid_t'(random_word());
      cal_banks[bank][i].phase_tq = 23'(100 + 50 * i);
      cal_banks[bank][i].length_bytes = 16'(500);
    end
    cal_counts[bank] = cal_count_t'(32);
  endtask

  // Window from the tail or t0 whose close is inside the block of entry
  // 4 x round + 1 of a period at least 60,000 TQ ahead
  task automatic window_into_block(int round);
    longint unsigned after;
    longint unsigned target;
    after = cycles_add(cycles_of(now), 5 * (longint'(cfg.proc_margin_tq) +
                                            longint'(cfg.gate_lead_tq) + PCS_TX_LATENCY_TQ) + 8);
    if (model_tail_valid && cycles_before(after, model_tail)) after = model_tail;
    target = cycles_add(period_start(generated_periods - 1), 5 * (100 + 50 * (4 * round + 1)));
    while (cycles_before(target, cycles_add(after, 5 * 60_000))) target = cycles_add(target, 5 * 4096);
    disc_valid = 1'b1;
    disc.length_tq = 16'(cycles_sub(target, after) / 5);
    disc_since = cycle + 1;
    while (disc_valid) run(1);
  endtask

  // Calendar whose only gap that holds a minimum grant is exactly the
  // minimum, after a random entry, and whose gap across the period's end is
  // shorter. Returns the gap's offsets in the period, in TQ.
  task automatic minimum_gap_calendar(bit bank, output longint unsigned gap_from,
                                      output longint unsigned gap_to);
    longint unsigned guard;
    longint unsigned minimum;
    longint unsigned phase;
    longint unsigned first;
    longint unsigned length;
    longint unsigned period;
    int unsigned bytes_high;
    int unsigned gap_after;
    int count;
    guard = longint'(cfg.guard_tq);
    minimum = min_length() + 2 * guard + 2;
    bytes_high = 3_000;
    forever begin
      gap_after = random_range(0, 7);
      cal_banks[bank] = '0;
      first = random_range(0, 60);
      phase = first;
      count = 0;
      while (count < CAL_ENTRIES && phase < first + 4_200) begin
        cal_banks[bank][count].valid = 1'b1;
        cal_banks[bank][count].llid = llid_t'(random_word());
        cal_banks[bank][count].phase_tq = 23'(phase);
        cal_banks[bank][count].length_bytes = 16'(random_range(64, bytes_high));
        length = burst_length(bytes_t'(cal_banks[bank][count].length_bytes));
        if (count == int'(gap_after)) begin
          gap_from = phase + length;
          gap_to = phase + length + minimum;
          phase = gap_to;
        end else begin
          phase += length + guard + 1 + random_range(0, int'(min_length() + guard < 40 ?
                                                            min_length() + guard : 40));
        end
        count++;
      end
      // The gap across the end stays below the minimum
      length = burst_length(bytes_t'(cal_banks[bank][count-1].length_bytes));
      if (count > int'(gap_after) + 1 && phase >= first + 4_200) begin
        period = longint'(cal_banks[bank][count-1].phase_tq) + length + guard + 1 +
                 random_range(0, int'(min_length() + guard - 1)) - first;
        break;
      end
      bytes_high += 2_000;
    end
    cal_counts[bank] = cal_count_t'(count);
    cfg.cycle_period = 24'(period * 256 + random_range(255));
  endtask

  // Grant placed at a tail far ahead of now, with an RTT and a length that
  // make its burst and guard end exactly at the given cycle
  task automatic grant_ending_at(int unsigned llid, longint unsigned target);
    longint unsigned rtt;
    longint unsigned arrival;
    longint unsigned length;
    longint unsigned bytes;
    rtt = 5 * 200 + target % 5;
    rtt_table[llid] = rtt;
    arrival = cycles_add((((cycles_sub(model_tail, rtt) + 4) / 5) % (64'd1 << 32)) * 5, rtt);
    length = cycles_sub(target, arrival) / 5 - longint'(cfg.guard_tq);
    bytes = longint'(cfg.laser_on_tq) + longint'(cfg.sync_tq) + longint'(cfg.laser_off_tq) + 1;
    bytes = length > bytes ? ((length - bytes) * 65_536) / longint'(cfg.coding_mult) : 0;
    bytes = bytes > REPORT_BYTES_ON_WIRE + 2 ? bytes - REPORT_BYTES_ON_WIRE - 2 : 0;
    while (bytes < 64'hF_FFFF && burst_length(bytes_t'(bytes)) < length) bytes++;
    if (burst_length(bytes_t'(bytes)) != length) fail("no grant ends at the target cycle");
    offer_grant(llid, bytes_t'(bytes));
  endtask

  // +case=NAME, or the define TIMELINE_CASE of a variant, runs one group:
  // basic, directed, calendar or calendar_windows, or one directed case alone:
  // stop, bound, window, window_swap, gap, held, reset, trim, phase0 or long
  string only_case;

  function automatic bit case_on(string which);
    return only_case == "" || only_case == "directed" || only_case == which;
  endfunction

  task automatic directed_cases();
    int index;
    int unsigned llid;
    int unsigned waited;
    longint unsigned astar;
    int unsigned count_before;

    // Stop with a request and a release in the pipeline. The request meets
    // the reservation's block a few cycles before the release is taken, and
    // the scheduler stops as the release path takes it. Placed at the tail
    // once stopped, the request would cover the released reservation.
    phase_name = "stop with a release in flight";
    for (int round = 0; round < (case_on("stop") ? 6 : 0); round++) begin
      directed_start(1, 1'b0);
      index = next_release();
      astar = reservations[index].astar;
      llid = (reservations[index].llid + 1) % MAX_LLIDS;
      run_until(cycles_sub(release_cycle(astar), 2 + round));
      rtt_table[llid] = rtt_for(cycles_sub(astar, 5 * 200), 6);
      offer_grant(llid, 60_000);
      waited = 0;
      while (!u_dut.u_release_path.release_take) begin
        run(1);
        if (++waited > 100) fail("no release in the stop case");
      end
      cfg.sched_enable = 1'b0;
      model_stopped = 1'b1;
      count_before = releases;
      drain();
      if (releases != count_before + 1) fail("release in flight at the stop not pushed");
      calendar_stop();
      model_stopped = 1'b0;
    end
    if (case_on("stop")) $display("timeline: stop with a release in flight, no overlap at the receiver");

    // Placement walker within one period at a swap. A request too long for
    // the first reservation's room waits for its block, and the swap at the
    // next boundary must reach the release walker within the hand-over bound.
    phase_name = "walker bound at a swap";
    if (case_on("bound")) begin
      directed_start(1, 1'b0);
      index = next_release();
      astar = reservations[index].astar;
      llid = (reservations[index].llid + 1) % MAX_LLIDS;
      rtt_table[llid] = rtt_for(cycles_sub(astar, 5 * 600), 8);
      offer_grant(llid, 20'hF_FFFF);
      run(200);
      drain();
      make_calendar(!cal_active_bank, 1, 1'b0);
      @(posedge clk);
      while (cycle_boundary !== 1'b1) @(posedge clk);
      #1;
      cal_active_bank = !cal_active_bank;
      flip_now = now;
      record_swap();
      run(1);
      begin
        longint unsigned max_before;
        longint unsigned limit_before;
        max_before = handover_max;
        limit_before = handover_limit;
        handover_max = 0;
        wait_handover(1'b0);
        $display("timeline: walker bound at a swap, hand-over %0d cycles (limit %0d)", handover_max,
                 handover_limit);
        handover_max = max_before;
        handover_limit = limit_before;
      end
      calendar_stop();
    end

    // A request behind a discovery window over a full 32-entry calendar, with
    // the window ending inside the block the whole period forms
    phase_name = "window over a full calendar";
    if (case_on("window")) begin
      full_calendar_config();
      full_calendar(cal_active_bank);
      calendar_start();
      run(5 * 4096 * 3);
      begin
        longint unsigned worst;
        worst = 0;
        for (int round = 0; round < 8; round++) begin
          drain();
          // Window end inside the block, a little further each round
          window_into_block(round);
          offer_grant(llid, 100);
          drain();
          if (last_latency > worst) worst = last_latency;
        end
        $display("timeline: window over a full calendar, request behind it placed within %0d cycles (limit %0d)",
                 worst, WINDOW_WAIT_BUDGET);
        if (worst > WINDOW_WAIT_BUDGET) fail("request behind a discovery window waited too long");
      end
      calendar_stop();
    end

    // The same request behind a window placed right after a swap to a full
    // bank, before the placement walker has read any block of it
    phase_name = "window after a swap";
    if (case_on("window_swap")) begin
      full_calendar_config();
      full_calendar(cal_active_bank);
      calendar_start();
      run(5 * 4096 * 3);
      begin
        longint unsigned worst;
        worst = 0;
        for (int round = 0; round < 8; round++) begin
          drain();
          if (swap_made) wait_handover(1'b1);
          full_calendar(!cal_active_bank);
          @(posedge clk);
          while (cycle_boundary !== 1'b1) @(posedge clk);
          #1;
          cal_active_bank = !cal_active_bank;
          flip_now = now;
          record_swap();
          window_into_block(round);
          offer_grant(llid, 100);
          drain();
          $display("timeline: window after swap %0d, request behind it placed in %0d cycles", round + 1,
                   last_latency);
          if (last_latency > worst) worst = last_latency;
        end
        $display("timeline: window after a swap to a full calendar, request behind it placed within %0d cycles (limit %0d)",
                 worst, WINDOW_WAIT_BUDGET);
        if (worst > WINDOW_WAIT_BUDGET) fail("request behind a discovery window after a swap waited too long");
      end
      calendar_stop();
    end

    // Only gap at the swap check's minimum: REPORT-driven grants are placed
    // in it in every period, and the receiver checks see no overlap
    phase_name = "gap at the minimum";
    if (case_on("gap")) begin
      longint unsigned gap_from;
      longint unsigned gap_to;
      longint unsigned horizon;
      int checked;
      int filled;
      calendar_config(1'b1, 1'b0);
      calendar_llids();
      active = '1;
      minimum_gap_calendar(cal_active_bank, gap_from, gap_to);
      run(8);
      calendar_start();
      gap_arrivals.delete();
      gap_watch = 1'b1;
      for (int unsigned step = 0; step < 30 * 5 * (cfg.cycle_period / 256); step++) begin
        horizon = cycles_add(cycles_of(now), 5 * (longint'(cfg.release_lead_tq) + 2 * longint'(cfg.cycle_period) / 256));
        if (!grant_valid && (!model_tail_valid || cycles_before(model_tail, horizon))) begin
          offer_grant(random_range(MAX_LLIDS - 1), bytes_t'(random_range(1, cfg.min_grant_bytes)));
        end
        run(1);
      end
      drain();
      gap_watch = 1'b0;
      if (gap_arrivals.size() < 2) fail("no grants placed with the gap at the minimum");
      checked = 0;
      filled = 0;
      for (int period = 0; cycles_before(period_start(period), gap_arrivals[$]); period++) begin
        longint unsigned from;
        longint unsigned to;
        bit found;
        from = cycles_add(period_start(period), 5 * gap_from);
        to = cycles_add(period_start(period), 5 * gap_to);
        if (cycles_before(from, gap_arrivals[0]) || cycles_before(gap_arrivals[$], to)) continue;
        found = 1'b0;
        foreach (gap_arrivals[i]) begin
          if (!cycles_before(gap_arrivals[i], from) && cycles_before(gap_arrivals[i], to)) found = 1'b1;
        end
        checked++;
        filled += found;
      end
      $display("timeline: only gap at the minimum (%0d TQ), %0d grants, a grant in the gap in %0d of %0d periods",
               gap_to - gap_from, gap_arrivals.size(), filled, checked);
      if (checked < 20) fail("too few periods with the gap at the minimum");
      if (filled != checked) fail("a period whose gap at the minimum holds no grant");
      calendar_stop();
    end

    // Release walker at a period's end under backpressure. Four
    // reservations late in the period form four blocks, and the GATE
    // builder holds off from just before the second one's release until
    // now + release_lead_tq is past the period's end, so the releases wait
    // in their path and the tail stays behind the second block. The release
    // walker's assertion checks that the placement walker has started the
    // next period all the same.
    phase_name = "release walker at a period's end";
    if (case_on("held")) begin
      int held;
      calendar_config(1'b0, 1'b0);
      cfg.laser_on_tq = 8'd1;
      cfg.laser_off_tq = 8'd1;
      cfg.sync_tq = 8'd2;
      cfg.guard_tq = 8'd2;
      cfg.coding_mult = 18'h0_0D33;
      cfg.min_grant_bytes = 16'd64;
      cfg.trim_bytes_per_tq = 32'(bytes_per_tq());
      cfg.cycle_period = 24'(4096 * 256);
      run(8);
      calendar_llids();
      active = '1;
      cal_banks[cal_active_bank] = '0;
      for (int i = 0; i < 4; i++) begin
        cal_banks[cal_active_bank][i].valid = 1'b1;
        cal_banks[cal_active_bank][i].llid = llid_t'(random_word());
        cal_banks[cal_active_bank][i].phase_tq = 23'(3730 + 70 * i);
        cal_banks[cal_active_bank][i].length_bytes = 16'(500);
      end
      cal_counts[cal_active_bank] = cal_count_t'(4);
      calendar_start();
      run(5 * 4096 * 2);
      index = next_release();
      while (cycles_sub(reservations[index].astar, period_start(reservations[index].period)) != 5 * 3800) index++;
      astar = reservations[index].astar;
      run_until(cycles_sub(release_cycle(astar), 10));
      backpressure_on = 1'b1;
      gate_ready_rate = 0;
      held = 0;
      while (cycles_before(cycles_of(now),
                           cycles_add(release_cycle(period_start(reservations[index].period + 1)), 250))) begin
        run(1);
        if (u_dut.u_release_walker.want_step) held++;
      end
      gate_ready_rate = 100;
      drain();
      backpressure_on = 1'b0;
      $display("timeline: release walker ready to step for %0d cycles with the GATE builder held off",
               held);
      if (held == 0) fail("the release walker never reached the period's end under backpressure");
      calendar_stop();
    end

    // Scheduler enabled from the first cycle after reset with a calendar
    phase_name = "enable high after reset";
    if (case_on("reset")) begin
      calendar_config(1'b0, 1'b0);
      calendar_llids();
      active = '1;
      make_calendar(cal_active_bank, 4, 1'b0);
      old_bank = cal_active_bank;
      switch_periods.delete();
      switch_banks.delete();
      reservations.delete();
      intervals.delete();
      generated_periods = 0;
      swap_made = 1'b0;
      #1;
      cfg.sched_enable = 1'b1;
      rst_n = 1'b0;
      run(3);
      #1;
      rst_n = 1'b1;
      begin
        longint unsigned exact;
        start_after = cycles_add(cycles_of(now), 5 * longint'(cfg.release_lead_tq));
        exact = tb_last_exact;
        while (!cycles_before(start_after, exact_cycle(exact))) begin
          exact = (exact + longint'(cfg.cycle_period)) % EXACT_MOD;
        end
        first_exact = exact;
      end
      cal_model_on = 1'b1;
      start_check = 1'b1;
      count_before = releases;
      for (int i = 0; i < 40; i++) begin
        offer_grant(random_range(MAX_LLIDS - 1), bytes_t'(random_range(2_000)));
        run(random_range(500, 3_000));
      end
      run(5 * longint'(cfg.release_lead_tq) + 10 * longint'(cfg.cycle_period) / 256);
      $display("timeline: enable high after reset, %0d releases", releases - count_before);
      if (releases - count_before < 8) fail("too few releases after a reset with the scheduler enabled");
      start_check = 1'b0;
      calendar_stop();
    end

    // A release behind a trim whose receivers stay not ready. The DBA holds
    // off the refund, so the trim cannot push.
    phase_name = "release behind a trim";
    for (int round = 0; round < (case_on("trim") ? 12 : 0); round++) begin
      int unsigned late_before;
      directed_start(1, 1'b0);
      index = next_release();
      astar = reservations[index].astar;
      llid = (reservations[index].llid + 1) % MAX_LLIDS;
      run_until(cycles_sub(cycles_add(release_cycle(astar), round), 6));
      refund_held = 1'b1;
      rtt_table[llid] = rtt_for(cycles_sub(astar, 5 * (min_length() + longint'(cfg.guard_tq) + 40)), 8);
      offer_grant(llid, 60_000);
      count_before = releases;
      late_before = release_late_max;
      release_late_max = 0;
      waited = 0;
      while (releases == count_before) begin
        run(1);
        if (++waited > 2_000) fail("release behind a trim not pushed");
      end
      $display("timeline: release behind a trim, grant offered %0d cycles from the release time, release pushed %0d cycles after it",
               round - 6, release_late_max);
      if (late_before > release_late_max) release_late_max = late_before;
      refund_held = 1'b0;
      calendar_stop();
    end

    // Reservation at phase 0 of the walkers' first period, whose burst can
    // arrive 2 cycles before the period's boundary. The tail stands ahead of
    // now + release_lead_tq at the enable. In even rounds it is 20 periods
    // or more ahead, so a grant offered with the enable reaches the
    // placement stage during the start search and is placed against the
    // walkers' first frontier. Its burst and guard would end exactly at the
    // boundary. In odd rounds the tail stands 1 cycle before a boundary, so
    // the walkers must start one period later.
    phase_name = "reservation at phase 0 at the start";
    for (int round = 0; round < (case_on("phase0") ? 4 : 0); round++) begin
      longint unsigned exact;
      longint unsigned boundary;
      int unsigned passes_before;
      int unsigned trims_before;
      calendar_config(1'b0, 1'b0);
      cfg.coding_mult = 18'h0_0D33;
      cfg.min_grant_bytes = 16'(random_range(200, 600));
      cfg.trim_bytes_per_tq = 32'(bytes_per_tq());
      cfg.cycle_period = 24'(random_range(4096 * 256, 5000 * 256));
      run(8);
      calendar_llids();
      active = '1;
      cal_banks[cal_active_bank] = '0;
      for (int i = 0; i < 2; i++) begin
        cal_banks[cal_active_bank][i].valid = 1'b1;
        cal_banks[cal_active_bank][i].llid = llid_t'(random_word());
        cal_banks[cal_active_bank][i].phase_tq = 23'(2000 * i);
        cal_banks[cal_active_bank][i].length_bytes = 16'(random_range(64, 1500));
      end
      cal_counts[cal_active_bank] = cal_count_t'(2);
      llid = random_range(MAX_LLIDS - 1);
      for (int i = 0; i < (round % 2 == 0 ? 2 : 1); i++) begin
        offer_grant(llid, round % 2 == 0 ? 20'hF_FFFF : 20'd200_000);
        drain();
      end
      exact = tb_last_exact;
      while (cycles_before(exact_cycle(exact), cycles_add(model_tail, 5 * 3000))) begin
        exact = (exact + longint'(cfg.cycle_period)) % EXACT_MOD;
      end
      boundary = exact_cycle(exact);
      grant_ending_at(llid, round % 2 == 0 ? cycles_sub(boundary, 5 * 1500) : cycles_sub(boundary, 1));
      drain();
      calendar_start();
      if (period_start(0) != (round % 2 == 0 ? boundary :
                              exact_cycle((exact + longint'(cfg.cycle_period)) % EXACT_MOD))) begin
        fail("walkers' first period in the model not the one the case aims at");
      end
      passes_before = passes;
      trims_before = trims;
      count_before = releases;
      if (round % 2 == 0) begin
        grant_ending_at(llid, boundary);
        drain();
        if (passes == passes_before && trims == trims_before) begin
          fail("grant ending at the first boundary neither trimmed nor passed");
        end
      end
      run_until(cycles_add(release_cycle(period_start(1)), 5 * 2100));
      drain();
      if (releases < count_before + 2) fail("too few releases after a start behind the tail");
      calendar_stop();
    end
    if (case_on("phase0")) begin
      $display("timeline: reservation at phase 0 at the start, grants before it trimmed or passed, no overlap at the receiver");
    end

    // Grant whose burst and guard are longer than two periods plus the
    // release lead, over an empty calendar, with ordinary grants behind it.
    // From now its earliest arrival moves on with now + release_lead_tq, so
    // it fits only once the placement walker reads on ahead for it. Round 0
    // is 21,280 bytes at 1 TQ a byte with a period of 4,096 TQ, round 1 a
    // saturated burst with the 125 us period, round 2 a grant placed at a
    // tail ahead of now, and in round 3 the banks swap while it waits, to a
    // bank with one reservation, and the hand-over bound is checked.
    phase_name = "request longer than two periods";
    for (int round = 0; round < (case_on("long") ? 4 : 0); round++) begin
      longint unsigned period_tq;
      longint unsigned long_bytes;
      int unsigned pushes_before;
      longint unsigned long_wait;
      calendar_config(1'b0, 1'b0);
      cfg.coding_mult = 18'h1_0000;
      cfg.trim_bytes_per_tq = 32'(bytes_per_tq());
      cfg.cycle_period = round == 1 ? 24'h1E_8480 : 24'(4096 * 256);
      run(8);
      calendar_llids();
      active = '1;
      cal_banks[cal_active_bank] = '0;
      cal_counts[cal_active_bank] = '0;
      calendar_start();
      run(random_range(100, 5_000));
      period_tq = (longint'(cfg.cycle_period) + 255) / 256;
      long_bytes = round == 0 ? 21_280 : round == 1 ? 65_535 : 40_000;
      if (burst_length(bytes_t'(long_bytes)) + longint'(cfg.guard_tq) <=
          2 * period_tq + longint'(cfg.release_lead_tq)) begin
        fail("long grant not longer than two periods and the release lead");
      end
      pushes_before = pushes;
      if (round == 2) begin
        for (int i = 0; i < 2; i++) begin
          offer_grant(random_range(MAX_LLIDS - 1), 6_000);
          while (grant_valid) run(1);
        end
      end
      if (round == 3) begin
        make_calendar(!cal_active_bank, 1, 1'b0);
        run_until(cycles_sub(exact_cycle((tb_last_exact + longint'(cfg.cycle_period)) % EXACT_MOD), 30));
      end
      llid = random_range(MAX_LLIDS - 1);
      offer_grant(llid, bytes_t'(long_bytes));
      if (round == 3) begin
        @(posedge clk);
        while (cycle_boundary !== 1'b1) @(posedge clk);
        #1;
        cal_active_bank = !cal_active_bank;
        flip_now = now;
        record_swap();
        run(1);
      end
      while (grant_valid) run(1);
      while (pushes == pushes_before + (round == 2 ? 2 : 0)) run(1);
      long_wait = last_latency;
      for (int i = 0; i < 6; i++) begin
        offer_grant(random_range(MAX_LLIDS - 1), bytes_t'(random_range(64, 2_000)));
        while (grant_valid) run(1);
      end
      if (round == 3) begin
        longint unsigned max_before;
        longint unsigned limit_before;
        max_before = handover_max;
        limit_before = handover_limit;
        handover_max = 0;
        wait_handover(1'b0);
        $display("timeline: request longer than two periods at a swap, hand-over %0d cycles (limit %0d)",
                 handover_max, handover_limit);
        handover_max = max_before;
        handover_limit = limit_before;
      end
      drain();
      if (pushes != pushes_before + (round == 2 ? 9 : 7)) fail("grants behind the long grant not placed");
      $display("timeline: grant of %0d bytes (%0d TQ) with a period of %0d TQ and a release lead of %0d TQ placed %0d cycles after its offer, with the grants behind it",
               long_bytes, burst_length(bytes_t'(long_bytes)), period_tq, cfg.release_lead_tq, long_wait);
      calendar_stop();
    end
  endtask

  // Placement without a calendar: idle latency, rate, products, random
  // traffic, resets and the TQ wrap
  task automatic basic_runs();
    int unsigned mark;

    // Latency from an idle timeline
    measure_latency = 1'b1;
    for (int i = 0; i < 8; i++) begin
      grant_valid = 1'b1;
      grant = random_grant(1'b1);
      grant_since = cycle + 1;
      run(40);
    end
    measure_latency = 1'b0;
    if (latency_samples != 8) fail("latency samples missing");
    if (latency_max > LATENCY_BUDGET) fail($sformatf("latency %0d cycles", latency_max));

    // Sustained rate with no backpressure
    move_rate  = 0;
    grant_rate = 10_000;
    ack_rate   = 0;
    disc_rate  = 0;
    sources_on = 1'b1;
    run(100);
    mark = pushes;
    run(THROUGHPUT_WINDOW);
    mark = pushes - mark;
    $display("timeline: %0d placements in %0d cycles with no backpressure", mark,
             THROUGHPUT_WINDOW);
    if (mark < THROUGHPUT_WINDOW / 2 - 1) fail("below one placement every 2 cycles");
    drain();

    // Products checked one by one, with the configuration changed in between
    for (int i = 0; i < PRODUCT_CASES; i++) begin
      cfg.coding_mult = PRODUCT[i].mult;
      run(6);
      grant_valid = 1'b1;
      grant = random_grant(1'b0);
      grant.total_bytes = PRODUCT[i].total_bytes;
      run(12);
    end
    drain();
    if (saturated == 0) fail("no length reached the limit");

    // Random traffic with backpressure, several configurations
    for (int round = 0; round < 12; round++) begin
      if (round % 3 == 2) jump_now(round % 2 == 0 ? 32'h1000_0000 : 32'hF000_0000);
      random_config(round % 3 == 2);
      random_rtts(round % 3 == 2);
      traffic(round % 3 == 2 ? 60_000 : 6_000,
              round % 3 == 0 ? 10_000 : round % 3 == 1 ? 3_000 : 40);
      drain();
      // Idle gap, so the next placements start from now
      run(random_range(10, 3000));
    end

    // Resets in mid-traffic
    for (int round = 0; round < 6; round++) begin
      int unsigned waited;
      traffic(1_500 + random_range(500), 10_000);
      while (pending.size() < 2) begin
        run(1);
        if (++waited > 2_000) fail("reset test found no traffic in flight");
      end
      run(random_range(3));
      resets_in_traffic++;
      reset_dut(random_range(1, 4));
      traffic(2_000, 6_000);
      drain();
    end

    // TQ wrap of now in flight, and bursts placed across the wrap
    for (int round = 0; round < 6; round++) begin
      sources_on = 1'b0;
      reset_dut(2);
      random_config(1'b0);
      cfg.coding_mult = 18'h0_0D33;
      if (round % 2 == 0) begin
        now = '{tq: 32'hFFFF_FFFF - 32'(random_range(800)), phase: 3'(random_range(4))};
      end else begin
        now = '{
          tq: 32'hFFFF_FFFF - 32'(random_range(30_000, 36_000)),
          phase: 3'(random_range(4))
        };
      end
      run(6);
      max_bytes = 65_000;
      traffic(4_000, 10_000);
      drain();
    end
    if (wraps_inside == 0) fail("no burst spans the TQ wrap");
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "timeline";
    only_case = "";
`ifdef TIMELINE_CASE
    only_case = `TIMELINE_CASE_NAME;
`endif
    void'($value$plusargs("case=%s", only_case));
    cfg = '0;
    cfg.sched_enable = 1'b0;
    cal_banks = '0;
    cal_counts = '0;
    cal_active_bank = 1'b0;
    active = '1;
    epoch = '0;
    cycle_boundary = 1'b0;
    last_boundary = '0;
    tb_last_exact = 0;
    now = '{tq: 32'h0001_0000, phase: 3'd2};
    sources_on = 1'b0;
    expect_ready_rate = 100;
    gate_ready_rate = 100;
    lookup_ready_rate = 100;
    max_bytes = 2_000;
    max_window = 20_000;
    move = '0;
    grant = '0;
    ack = '0;
    disc = '0;
    expect_ready = 1'b1;
    gate_ready = 1'b1;
    lookup_ready = 1'b1;
    refund_ready = 1'b0;
    response = '0;
    expect_index = '0;
    index_counter = exp_index_t'(random_word());
    clear_model();
    rst_n = 1'b1;
    #1;
    reset_dut(3);
    random_rtts(1'b0);
    cfg.laser_on_tq = 8'd10;
    cfg.laser_off_tq = 8'd10;
    cfg.sync_tq = 8'd20;
    cfg.guard_tq = 8'd8;
    cfg.proc_margin_tq = 16'd1000;
    cfg.gate_lead_tq = 16'd200;
    cfg.coding_mult = 18'h0_0D33;
    run(6);
    if (only_case == "" || only_case == "basic") basic_runs();
    if (only_case != "basic" && only_case != "calendar" && only_case != "calendar_windows") directed_cases();
    if (only_case == "" || only_case == "calendar") calendar_runs();
    if (only_case == "" || only_case == "calendar_windows") calendar_window_runs();

    $display("timeline: %0d placements (%0d moves, %0d grants, %0d ack grants, %0d windows)",
             pushes, counts[SOURCE_MOVE], counts[SOURCE_GRANT], counts[SOURCE_ACK],
             counts[SOURCE_DISC]);
    $display("timeline: %0d at the tail, %0d from now, %0d saturated lengths, %0d across the wrap",
             at_tail, at_now, saturated, wraps_inside);
    $display("timeline: %0d stalled cycles, %0d resets in traffic, latency %0d to %0d cycles",
             stalled_cycles, resets_in_traffic, latency_min, latency_max);
    $display("timeline: %0d releases (%0d silent), arrival within %0d cycles of A*",
             releases, silent_releases, arrival_error_max);
    $display("timeline: pushed up to %0d cycles after the release time, %0d under backpressure",
             release_late_max, release_late_loaded_max);
    $display("timeline: %0d trims, %0d longer than every gap, %0d passes, %0d placed beyond now + lead + 2 periods",
             trims, long_served, passes, far_ahead);
    $display("timeline: %0d bank changes, %0d reservations inside discovery windows",
             bank_switches, windows_over_fixed);
    // Coverage goals of each part
    if ((only_case == "" || only_case == "basic") &&
        (at_tail < 1000 || at_now < 300 || counts[SOURCE_MOVE] < 100 || counts[SOURCE_ACK] < 100 ||
         counts[SOURCE_DISC] < 50 || saturated == 0)) begin
      fail("coverage goals not met");
    end
    if ((only_case == "" || only_case == "calendar") &&
        (releases < 200 || silent_releases < 20 || trims < 100 || long_served < 20 || passes < 100 ||
         far_ahead < 100)) begin
      fail("calendar coverage goals not met");
    end
    if ((only_case == "" || only_case == "calendar_windows") &&
        (releases < 200 || bank_switches < 4 || windows_over_fixed == 0)) begin
      fail("bank change and window coverage goals not met");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
