// Unit test of mo_statistics
// The testbench keeps models in blocking variables of clocked processes,
// sizes values loosely and ignores some results, so these rules are off here
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_statistics;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;

  localparam string NAME = "statistics";
  localparam int unsigned NUM_LLIDS = MAX_LLIDS;
  localparam int unsigned NUM_SOURCES = NUM_STAT_SOURCES;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned SEED = 32'h5eed_0002;

  // Traffic: each source holds a token bucket of BURST events refilled one
  // token every REFILL_CYCLES, and reads are at least READ_GAP cycles apart.
  // At full rate a source sends whenever it holds a token.
  localparam int unsigned BURST = 3;
  localparam int unsigned REFILL_CYCLES = 24;
  localparam int unsigned READ_GAP = 10;
  localparam int unsigned HOT_LLIDS = 3;

  // An event is applied at most APPLY_LAG cycles after it is offered, and a
  // read completes at most READ_BOUND cycles after it is requested.
  localparam longint APPLY_LAG = 100;
  localparam int unsigned READ_BOUND = 16;
  // Each event served during the walk holds it up for a read and a write slot
  localparam int unsigned INIT_BOUND = NUM_LLIDS + 8;
  localparam int unsigned INIT_CYCLES_PER_EVENT = 2;
  localparam int unsigned MAX_SUBSET_EVENTS = 12;

  typedef struct {
    longint      cycle;
    logic [31:0] amount;
  } logged_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_SOURCES-1:0] stat_valid;
  stat_event_t [NUM_SOURCES-1:0] stat;
  logic read_valid = 1'b0;
  llid_t read_llid = '0;
  stat_counter_e read_counter = STAT_RX_FRAMES;
  logic read_done;
  logic [STAT_COUNTER_W-1:0] read_data;
  logic init_done;
  logic overflow;

  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned events_sent = 0;
  int unsigned reads_checked = 0;
  int unsigned window_reads = 0;
  int unsigned forwards_offered = 0;
  bit traffic_on = 1'b0;
  bit reads_on = 1'b0;
  bit overflow_expected = 1'b0;
  int unsigned overflow_seen = 0;
  bit full_rate = 1'b0;
  int unsigned walk_events[NUM_SOURCES];
  longint release_cycle = 0;
  int unsigned release_events = 0;

  // Reference counters: value of events older than the log, and the log
  logic [31:0] base[NUM_LLIDS][NUM_STAT_COUNTERS];
  logged_t log_queue[NUM_LLIDS][NUM_STAT_COUNTERS][$];

  always #5 clk = ~clk;

  mo_statistics #(
    .NUM_LLIDS  (NUM_LLIDS),
    .NUM_SOURCES(NUM_SOURCES)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .stat_valid_i  (stat_valid),
    .stat_i        (stat),
    .read_valid_i  (read_valid),
    .read_llid_i   (read_llid),
    .read_counter_i(read_counter),
    .read_done_o   (read_done),
    .read_data_o   (read_data),
    .init_done_o   (init_done),
    .overflow_o    (overflow)
  );

  function automatic void fail(string reason);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", NAME, reason, cycle);
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_range(0, 99) < percent;
  endfunction

  // Reference model
  function automatic void model_clear();
    for (int llid = 0; llid < NUM_LLIDS; llid++) begin
      for (int counter = 0; counter < NUM_STAT_COUNTERS; counter++) begin
        base[llid][counter] = '0;
        log_queue[llid][counter].delete();
      end
    end
  endfunction

  function automatic void model_add(int llid, int counter, logic [31:0] amount);
    logged_t entry;
    entry.cycle  = cycle;
    entry.amount = amount;
    log_queue[llid][counter].push_back(entry);
    while (log_queue[llid][counter].size() > 0 &&
           log_queue[llid][counter][0].cycle < cycle - 4 * APPLY_LAG) begin
      base[llid][counter] += log_queue[llid][counter].pop_front().amount;
    end
  endfunction

  function automatic void model_event(stat_event_t event_in);
    if (event_in.counter == STAT_RX_FRAMES) begin
      model_add(event_in.llid, STAT_RX_FRAMES, 32'd1);
      model_add(event_in.llid, STAT_RX_BYTES, 32'(event_in.amount));
    end else begin
      model_add(event_in.llid, event_in.counter, 32'(event_in.amount));
    end
  endfunction

  function automatic logic [31:0] model_value(int llid, int counter);
    logic [31:0] value;
    value = base[llid][counter];
    for (int index = 0; index < log_queue[llid][counter].size(); index++) begin
      value += log_queue[llid][counter][index].amount;
    end
    return value;
  endfunction

  // A read requested at request_cycle returns the events offered more than
  // APPLY_LAG cycles before it plus any subset of the later ones.
  function automatic void check_read(int llid, int counter, longint request_cycle,
                                     logic [31:0] value);
    logic [31:0] settled;
    logic [31:0] window     [$];
    logic [31:0] difference;
    bit          found;

    settled = base[llid][counter];
    for (int index = 0; index < log_queue[llid][counter].size(); index++) begin
      if (log_queue[llid][counter][index].cycle < request_cycle - APPLY_LAG) begin
        settled += log_queue[llid][counter][index].amount;
      end else begin
        window.push_back(log_queue[llid][counter][index].amount);
      end
    end
    reads_checked++;
    if (window.size() > 0) begin
      window_reads++;
    end
    difference = value - settled;
    found = 1'b0;
    if (window.size() <= MAX_SUBSET_EVENTS) begin
      for (int subset = 0; subset < (1 << window.size()) && !found; subset++) begin
        logic [31:0] sum;
        sum = '0;
        for (int index = 0; index < window.size(); index++) begin
          if (subset[index]) begin
            sum += window[index];
          end
        end
        found = sum == difference;
      end
    end else begin
      logic [31:0] total;
      total = '0;
      foreach (window[index]) begin
        total += window[index];
      end
      found = difference <= total;
    end
    if (!found) begin
      fail($sformatf(
           "read of LLID %0d counter %0d returned 0x%0h, settled 0x%0h, %0d recent",
           llid,
           counter,
           value,
           settled,
           window.size()
           ));
    end
  endfunction

  // Cycle count
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Event sources
  // A source sends an injected event first, whatever the reset, so the
  // sequence can offer events in the first cycle after a reset.
  int unsigned inject_request = 0;
  stat_event_t inject_event       [NUM_SOURCES];
  bit          flood_on = 1'b0;
  bit          flood_all = 1'b0;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    bit          valid_q = 1'b0;
    stat_event_t event_q = '0;
    int unsigned tokens = BURST;
    int unsigned refill = 0;
    int unsigned injected = 0;

    assign stat_valid[source] = valid_q;
    assign stat[source]       = event_q;

    always @(posedge clk) begin
      stat_event_t next_event;
      int unsigned next_tokens;
      int unsigned pick;

      next_tokens = tokens;
      if (refill + 1 >= REFILL_CYCLES) begin
        refill <= 0;
        if (next_tokens < BURST) begin
          next_tokens++;
        end
      end else begin
        refill <= refill + 1;
      end

      valid_q <= 1'b0;
      if (injected != inject_request) begin
        injected <= inject_request;
        valid_q  <= 1'b1;
        event_q  <= inject_event[source];
        model_event(inject_event[source]);
        events_sent++;
      end else if ((flood_on && source == NUM_SOURCES - 1) || flood_all) begin
        valid_q <= 1'b1;
        event_q <= '{llid: '0, counter: STAT_ERRORS, amount: 16'd1};
      end else if (rst_n && traffic_on && tokens > 0 && (full_rate || chance(30))) begin
        pick = random_range(0, 99);
        next_event.llid = (pick < 60) ? llid_t'(random_range(0, HOT_LLIDS - 1)) :
          llid_t'(random_range(0, NUM_LLIDS - 1));
        next_event.counter = stat_counter_e'(random_range(0, NUM_STAT_COUNTERS - 1));
        pick = random_range(0, 99);
        next_event.amount = (pick < 10) ? 16'hFFFF : (pick < 40) ? 16'd1 : 16'(random_word());
        valid_q <= 1'b1;
        event_q <= next_event;
        next_tokens--;
        model_event(next_event);
        events_sent++;
        if (!init_done) begin
          walk_events[source]++;
        end
      end
      tokens <= next_tokens;
    end
  end

  // Same-LLID events offered close together, so the design meets them back to back
  always @(posedge clk) begin
    int unsigned same;
    same = 0;
    for (int first = 0; first < NUM_SOURCES; first++) begin
      for (int second = first + 1; second < NUM_SOURCES; second++) begin
        if (stat_valid[first] && stat_valid[second] && stat[first].llid == stat[second].llid) begin
          same++;
        end
      end
    end
    forwards_offered += same;
  end

  // Reset release, the start of the walk
  always @(posedge rst_n) begin
    release_cycle  = cycle;
    release_events = events_sent;
  end

  // Source FIFOs seen full, for the harness cover record
  bit [NUM_SOURCES-1:0] fifo_full_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (int'(u_dut.fifo_count[source]) == int'(u_dut.FIFO_DEPTH)) begin
          fifo_full_seen[source] = 1'b1;
        end
      end
    end
  end

  // Overflow monitor
  always @(posedge clk) begin
    if (rst_n && overflow) begin
      if (overflow_expected) begin
        overflow_seen++;
      end else begin
        fail("overflow in normal traffic");
      end
    end
  end

  // One software read; returns 0 if reset cut it short
  task automatic do_read(int llid, int counter, output bit completed, output logic [31:0] value);
    longint request_cycle;
    longint start;
    completed = 1'b0;
    value = '0;
    read_valid   <= 1'b1;
    read_llid    <= llid_t'(llid);
    read_counter <= stat_counter_e'(counter);
    @(posedge clk);
    request_cycle = cycle;
    start = cycle;
    while (!read_done && rst_n) begin
      @(posedge clk);
      if (init_done && cycle - start > READ_BOUND) begin
        fail($sformatf("read of LLID %0d counter %0d starved", llid, counter));
        start = cycle;
      end
      if (!init_done) begin
        start = cycle;
      end
    end
    read_valid <= 1'b0;
    if (rst_n) begin
      completed = 1'b1;
      value = read_data;
      check_read(llid, counter, request_cycle, value);
    end
    @(posedge clk);
  endtask

  // Reads during traffic, mostly of the hot LLIDs
  initial begin
    bit          completed;
    logic [31:0] value;
    forever begin
      @(posedge clk);
      if (reads_on && rst_n) begin
        int llid;
        llid = (random_range(0, 99) < 70) ? random_range(0, HOT_LLIDS - 1) :
          random_range(0, NUM_LLIDS - 1);
        do_read(llid, random_range(0, NUM_STAT_COUNTERS - 1), completed, value);
        repeat (random_range(READ_GAP, 2 * READ_GAP)) @(posedge clk);
      end
    end
  end

  // Every counter of every LLID, once no event is in flight
  task automatic read_all();
    bit          completed;
    logic [31:0] value;
    traffic_on = 1'b0;
    reads_on   = 1'b0;
    repeat (int'(APPLY_LAG) + 2 * READ_BOUND) @(posedge clk);
    for (int llid = 0; llid < NUM_LLIDS; llid++) begin
      for (int counter = 0; counter < NUM_STAT_COUNTERS; counter++) begin
        do_read(llid, counter, completed, value);
        if (!completed) begin
          fail("final read cut short");
        end else if (value != model_value(llid, counter)) begin
          fail($sformatf(
               "LLID %0d counter %0d is 0x%0h, expected 0x%0h",
               llid,
               counter,
               value,
               model_value(
                 llid, counter
               )
               ));
        end
      end
    end
  endtask

  task automatic wait_init();
    longint limit;
    while (!init_done) begin
      @(posedge clk);
      limit = INIT_BOUND + INIT_CYCLES_PER_EVENT * (events_sent - release_events);
      if (cycle - release_cycle > limit) begin
        fail("init walk did not finish");
        break;
      end
    end
  endtask

  // Reset in mid-traffic, with an event from every source and a read request
  // in the first cycle after the reset ends
  task automatic reset_in_traffic();
    bit          completed;
    logic [31:0] value;
    repeat (random_range(50, 400)) @(posedge clk);
    traffic_on = 1'b0;
    reads_on   = 1'b0;
    rst_n <= 1'b0;
    repeat (random_range(1, 4)) @(posedge clk);
    model_clear();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      inject_event[source].llid    = llid_t'(NUM_LLIDS - 1 - source);
      inject_event[source].counter = stat_counter_e'(source);
      inject_event[source].amount  = 16'(source + 1);
    end
    inject_request <= inject_request + 1;
    @(posedge clk);
    rst_n <= 1'b1;
    do_read(NUM_LLIDS - 1, 0, completed, value);
    if (!completed) begin
      fail("read from the first cycle after reset did not complete");
    end
    wait_init();

    // Let the events queued during the walk drain before the sources burst
    repeat (int'(APPLY_LAG)) @(posedge clk);
  endtask

  // Reset with every source at full rate through the walk and reads waiting
  // on it. The final read_all finds every event of the walk counted once.
  task automatic walk_in_traffic();
    repeat (random_range(50, 400)) @(posedge clk);
    traffic_on = 1'b0;
    reads_on   = 1'b0;
    rst_n <= 1'b0;
    repeat (random_range(1, 4)) @(posedge clk);
    model_clear();
    foreach (walk_events[source]) begin
      walk_events[source] = 0;
    end
    full_rate  = 1'b1;
    traffic_on = 1'b1;
    reads_on   = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait_init();
    full_rate = 1'b0;
    foreach (walk_events[source]) begin
      if (walk_events[source] < BURST) begin
        fail($sformatf("source %0d sent %0d events during the walk", source, walk_events[source]));
      end
    end
  endtask

  // Overflow: one source floods a single LLID with the assertion off
  task automatic flood();
    traffic_on = 1'b0;
    reads_on   = 1'b0;
    repeat (int'(APPLY_LAG)) @(posedge clk);
    $assertoff;
    overflow_expected = 1'b1;
    flood_on = 1'b1;
    repeat (24) @(posedge clk);
    flood_on = 1'b0;
    repeat (4) @(posedge clk);
    if (overflow_seen == 0) begin
      fail("flood raised no overflow");
    end
    if (!overflow) begin
      fail("overflow flag did not stay set");
    end

    // Every source at once, which fills every source FIFO
    flood_all = 1'b1;
    repeat (12) @(posedge clk);
    flood_all = 1'b0;
    repeat (4) @(posedge clk);
    if (fifo_full_seen != '1) begin
      fail($sformatf("source FIFOs seen full %b, not every one", fifo_full_seen));
    end
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog expired", NAME);
    $fatal(1, "watchdog");
  end

  initial begin
    void'($urandom(SEED));
    model_clear();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait_init();

    // Traffic with reads
    traffic_on = 1'b1;
    reads_on   = 1'b1;
    repeat (40_000) @(posedge clk);
    read_all();

    // Resets in mid-traffic
    for (int round = 0; round < 3; round++) begin
      traffic_on = 1'b1;
      reads_on   = 1'b1;
      reset_in_traffic();
      traffic_on = 1'b1;
      reads_on   = 1'b1;
      repeat (5_000) @(posedge clk);
    end
    read_all();

    // Resets with the sources at full rate through the walk
    for (int round = 0; round < 3; round++) begin
      traffic_on = 1'b1;
      reads_on   = 1'b1;
      walk_in_traffic();
      repeat (1_000) @(posedge clk);
      read_all();
    end

    // Overflow, then a reset to clear the flag and start clean
    flood();
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    model_clear();
    overflow_expected = 1'b0;
    $asserton;

    // Harness cover record, made here because $assertoff stops cover
    // statements as well
    if (fifo_full_seen == '1) every_fifo_full_c : cover (1'b1);
    rst_n <= 1'b1;
    wait_init();
    traffic_on = 1'b1;
    reads_on   = 1'b1;
    repeat (2_000) @(posedge clk);
    read_all();

    if (forwards_offered == 0 || window_reads == 0) begin
      fail("traffic never met a read or a same-LLID pair");
    end
    if (errors == 0) begin
      $display("PASS %s (%0d events, %0d reads, %0d during updates)", NAME, events_sent,
               reads_checked, window_reads);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", NAME, errors);
      $fatal(1, "statistics mismatch");
    end
  end

endmodule
