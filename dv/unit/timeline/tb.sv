// Random test of mo_timeline against a placement model in cycles
module tb_timeline;
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam longint unsigned TIME_MOD = 64'd5 << 32;
  localparam longint unsigned HALF_MOD = TIME_MOD / 2;
  localparam int unsigned REPORT_BYTES_ON_WIRE = 84;
  localparam int unsigned MOVE_EXTRA_TQ = 480;
  localparam int unsigned LATENCY_BUDGET = 18;
  localparam int unsigned WATCHDOG_CYCLES = 600_000;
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
    SOURCE_DISC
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

  always #5 clk = ~clk;

  mo_timeline u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .now_i              (now),
    .cfg_i              (cfg),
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
  request_t pending[$];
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
  int unsigned counts[4];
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

    // Placement
    earliest_now = cycles_add(cycles_of(now_before), rtt + 5 * lead_of(request));
    tail_decides = model_tail_valid && !cycles_before(model_tail, earliest_now);
    earliest = tail_decides ? model_tail : earliest_now;
    start = ((cycles_sub(earliest, rtt) + 4) / 5) % (64'd1 << 32);
    arrival = cycles_add(start * 5, rtt);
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
      $display("  got      %p", gate);
      $display("  expected %p", expected);
      fail($sformatf(
           "GATE descriptor wrong (source %s, rtt %0d cycles, %s)",
           request.source.name(),
           rtt,
           tail_decides ? "tail" : "now"
           ));
    end
    if (expect_entry !== expected_entry) fail("expected entry wrong");

    // Invariants, checked apart from the field comparison
    if (cycles_sub(arrival, earliest) >= 5) fail("arrival not within one TQ of E");
    if (model_tail_valid && cycles_before(arrival, model_tail)) fail("arrival before the tail");
    if (model_tail_valid && tail_decides) begin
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
    if (arrival + 5 * length >= TIME_MOD) wraps_inside++;
    if (measure_latency) begin
      int unsigned latency;
      latency = int'(cycle - request.offer_cycle);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_samples++;
    end

    if (tail_decides) at_tail++;
    else at_now++;
    counts[request.source]++;
    pushes++;
    model_tail_valid = 1'b1;
    model_tail = cycles_add(arrival, 5 * (length + longint'(cfg.guard_tq)));
    model_prev_end = cycles_add(arrival, 5 * length);
    model_prev_guard = longint'(cfg.guard_tq);
  endtask

  // Model reset, with the sources and the ranging model
  task automatic clear_model();
    pending.delete();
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

      // Look-ups are made in request order
      if (lookup_valid && lookup_ready) begin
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
          due = cycle + 2 + $urandom_range(response_extra);
          if (response_due.size() != 0 && due <= response_due[$]) due = response_due[$] + 1;
          response_due.push_back(due);
          response_value.push_back(rtt_table[lookup_llid]);
        end
      end

      // Placements
      if (expect_valid !== gate_valid) fail("expected entry and descriptor not pushed together");
      if (gate_valid && !(gate_ready && expect_ready)) fail("valid while a receiver is not ready");
      if (refund_valid) fail("refund in this build");
      if (window_valid) begin
        if (!window_due) fail("discovery window report with no window placed");
        if (window !== window_expected) fail("discovery window report wrong");
        window_due = 1'b0;
      end else if (window_due) begin
        fail("discovery window not reported in the cycle after its push");
      end
      if (gate_valid) begin
        check_push();
        index_counter   = index_counter + 1'b1;
        last_push_cycle = cycle;
      end else if (pending.size() != 0 && cycle - last_push_cycle > STALL_LIMIT) begin
        fail("no placement for too long");
      end
      if (pending.size() == 0) last_push_cycle = cycle;
      if (!(expect_ready && gate_ready)) stalled_cycles++;
    end
    now_before = now;
  end

  // Drivers, one time unit after the edge
  function automatic gate_desc_t noise_desc();
    logic [$bits(gate_desc_t)-1:0] bits;
    for (int i = 0; i < $bits(gate_desc_t); i += 32) bits[i+:32] = $urandom;
    return bits;
  endfunction

  function automatic grant_req_t noise_grant();
    logic [$bits(grant_req_t)-1:0] bits;
    for (int i = 0; i < $bits(grant_req_t); i += 32) bits[i+:32] = $urandom;
    return bits;
  endfunction

  function automatic grant_req_t random_grant(bit poll_allowed);
    grant_req_t result;
    result.kind = (poll_allowed && $urandom_range(3) == 0) ? GRANT_POLL : GRANT_DYNAMIC;
    result.llid = llid_t'($urandom);
    result.epoch = epoch_t'($urandom);
    result.tag = tag_t'($urandom);
    result.bitmap = qmask_t'($urandom);
    result.force_report = qmask_t'($urandom);
    for (int q = 0; q < NUM_QUEUES; q++) result.lengths[q] = qlen_t'($urandom);
    if (result.kind == GRANT_POLL) begin
      result.total_bytes = '0;
    end else if (max_bytes > 1_000 && $urandom_range(50) == 0) begin
      result.total_bytes = bytes_t'($urandom);
    end else begin
      result.total_bytes = bytes_t'($urandom_range(max_bytes));
    end
    return result;
  endfunction

  function automatic gate_desc_t random_move();
    gate_desc_t result;
    grant_req_t base;
    result = noise_desc();
    base = random_grant(1'b1);
    result.kind = $urandom_range(4) == 0 ? GRANT_REG_ACK : base.kind;
    result.moved = 1'b0;
    result.length_tq = 16'($urandom_range(1, max_window > 3_000 ? 3_000 : max_window));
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
      if (!move_valid && sources_on && $urandom_range(9_999) < move_rate) begin
        move_valid = 1'b1;
        move = random_move();
        move_since = cycle + 1;
      end
      if (!grant_valid && sources_on && $urandom_range(9_999) < grant_rate) begin
        grant_valid = 1'b1;
        grant = random_grant(1'b1);
        grant_since = cycle + 1;
      end
      if (!ack_valid && sources_on && $urandom_range(9_999) < ack_rate) begin
        ack_valid = 1'b1;
        ack = random_grant(1'b0);
        ack.kind = GRANT_REG_ACK;
        ack.total_bytes = '0;
        ack_since = cycle + 1;
      end
      if (!disc_valid && sources_on && $urandom_range(9_999) < disc_rate) begin
        disc_valid = 1'b1;
        disc.length_tq = 16'($urandom_range(1, max_window));
        disc_since = cycle + 1;
      end
      if (!move_valid) move = random_move();
      if (!grant_valid) grant = noise_grant();
      if (!ack_valid) ack = noise_grant();
      if (!disc_valid) disc = discovery_req_t'($urandom);

      // Ranging model, answering in order 2 cycles or more after acceptance
      if (response_due.size() != 0 && response_due[0] == cycle + 1) begin
        response_valid = 1'b1;
        response = rtt_of(response_value[0]);
        void'(response_due.pop_front());
        void'(response_value.pop_front());
      end else begin
        response_valid = 1'b0;
        response = rtt_t'($urandom);
      end
      lookup_ready = $urandom_range(99) < lookup_ready_rate;

      // Receivers
      expect_ready = $urandom_range(99) < expect_ready_rate;
      gate_ready   = $urandom_range(99) < gate_ready_rate;
      refund_ready = 1'($urandom);
      expect_index = index_counter;
    end
  end

  // TB time base
  always @(posedge clk) begin
    if (now.phase == 3'd4) begin
      now.tq <= now.tq + 1;
      now.phase <= '0;
    end else begin
      now.phase <= now.phase + 1'b1;
    end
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
    while (pending.size() != 0 || move_valid || grant_valid || ack_valid || disc_valid ||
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
    cfg.laser_on_tq = 8'($urandom_range(light ? 4 : 255));
    cfg.laser_off_tq = 8'($urandom_range(light ? 4 : 255));
    cfg.sync_tq = 8'($urandom_range(light ? 8 : 255));
    cfg.guard_tq = 8'($urandom_range(light ? 4 : 255));
    cfg.proc_margin_tq = 16'($urandom_range(4000));
    cfg.gate_lead_tq = 16'($urandom_range(4000));
    cfg.coding_mult = ($urandom_range(3) == 0 && !light) ? 18'($urandom) : 18'h0_0D33;
    run(6);
  endtask

  // RTTs over 0 to 20 km, or bunched within a few TQ when close is set
  task automatic random_rtts(bit close);
    longint unsigned base;
    base = $urandom_range(MAX_RTT_CYCLES);
    for (int llid = 0; llid < MAX_LLIDS; llid++) begin
      if (close) begin
        rtt_table[llid] = base + $urandom_range(40);
      end else begin
        unique case ($urandom_range(
          9
        ))
          0: rtt_table[llid] = 0;
          1: rtt_table[llid] = 5 * ((1 << RTT_TQ_W) - 1) + 4;
          default: rtt_table[llid] = $urandom_range(MAX_RTT_CYCLES + 4);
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
        move_rate  = $urandom_range(load / 4);
        grant_rate = $urandom_range(load);
        ack_rate   = $urandom_range(load / 4);
        disc_rate  = $urandom_range(load / 8);
      end
      expect_ready_rate = $urandom_range(3) == 0 ? 100 : $urandom_range(20, 100);
      gate_ready_rate = $urandom_range(3) == 0 ? 100 : $urandom_range(20, 100);
      lookup_ready_rate = $urandom_range(3) == 0 ? 100 : $urandom_range(30, 100);
      response_extra = $urandom_range(3) == 0 ? $urandom_range(12) : 0;
      if (load < 100) begin
        max_bytes  = 200;
        max_window = 30;
      end else begin
        max_bytes  = $urandom_range(1) ? 2_000 : 65_000;
        max_window = 20_000;
      end
      run(500);
    end
  endtask

  initial begin
    int unsigned mark;
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "timeline";
    cfg = '0;
    cfg.sched_enable = 1'b1;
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
    index_counter = exp_index_t'($urandom);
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
      run($urandom_range(10, 3000));
    end

    // Resets in mid-traffic
    for (int round = 0; round < 6; round++) begin
      int unsigned waited;
      traffic(1_500 + $urandom_range(500), 10_000);
      while (pending.size() < 2) begin
        run(1);
        if (++waited > 2_000) fail("reset test found no traffic in flight");
      end
      run($urandom_range(3));
      resets_in_traffic++;
      reset_dut($urandom_range(1, 4));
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
        now = '{tq: 32'hFFFF_FFFF - 32'($urandom_range(800)), phase: 3'($urandom_range(4))};
      end else begin
        now = '{
          tq: 32'hFFFF_FFFF - 32'($urandom_range(30_000, 36_000)),
          phase: 3'($urandom_range(4))
        };
      end
      run(6);
      max_bytes = 65_000;
      traffic(4_000, 10_000);
      drain();
    end
    if (wraps_inside == 0) fail("no burst spans the TQ wrap");

    $display("timeline: %0d placements (%0d moves, %0d grants, %0d ack grants, %0d windows)",
             pushes, counts[SOURCE_MOVE], counts[SOURCE_GRANT], counts[SOURCE_ACK],
             counts[SOURCE_DISC]);
    $display("timeline: %0d at the tail, %0d from now, %0d saturated lengths, %0d across the wrap",
             at_tail, at_now, saturated, wraps_inside);
    $display("timeline: %0d stalled cycles, %0d resets in traffic, latency %0d to %0d cycles",
             stalled_cycles, resets_in_traffic, latency_min, latency_max);
    if (at_tail < 1000 || at_now < 300 || counts[SOURCE_MOVE] < 100 || counts[SOURCE_ACK] < 100 ||
        counts[SOURCE_DISC] < 50 || saturated == 0) begin
      fail("coverage goals not met");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
