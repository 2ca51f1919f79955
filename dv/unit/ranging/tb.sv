// Directed test of mo_ranging: RTT values, reference, drift alarm, look-up priority
module tb_ranging;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 40_000;
  localparam int unsigned REPORT_BUDGET = 6;
  localparam int unsigned THRESHOLD = 10;

  logic         clk = 1'b0;
  logic         rst_n;
  cfg_t         cfg;
  logic         event_valid;
  logic         event_ready;
  range_event_t event_in;
  logic         report_valid;
  logic         report_ready;
  report_t      report;
  logic         drift_valid;
  drift_alarm_t drift;
  logic         lookup_valid;
  logic         lookup_ready;
  llid_t        lookup_llid;
  logic         response_valid;
  rtt_t         response;
  logic         init_done;
  logic         stat_valid;
  stat_event_t  stat;

  always #5 clk = ~clk;

  mo_ranging u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .event_valid_i  (event_valid),
    .event_ready_o  (event_ready),
    .event_i        (event_in),
    .report_valid_o (report_valid),
    .report_ready_i (report_ready),
    .report_o       (report),
    .drift_valid_o  (drift_valid),
    .drift_o        (drift),
    .rtt_req_valid_i(lookup_valid),
    .rtt_req_ready_o(lookup_ready),
    .rtt_req_llid_i (lookup_llid),
    .rtt_rsp_valid_o(response_valid),
    .rtt_rsp_o      (response),
    .init_done_o    (init_done),
    .stat_valid_o   (stat_valid),
    .stat_o         (stat)
  );

  string name;
  longint unsigned cycle;

  function automatic void fail(string reason);
    $display("FAIL %s: %s", name, reason);
    $fatal(1, reason);
  endfunction

  // Reference model, RTTs in cycles
  int unsigned reference_rtt[MAX_LLIDS];
  bit alarmed[MAX_LLIDS];

  function automatic rtt_t to_rtt(int unsigned cycles);
    rtt_t result;
    result.tq = RTT_TQ_W'(cycles / 5);
    result.phase = 3'(cycles % 5);
    return result;
  endfunction

  // Arrival in cycles, as time_t, for a frame stamped at tq sent on a TQ edge
  function automatic time_t arrival_of(tq_t timestamp, int unsigned rtt_cycles);
    longint unsigned total;
    time_t result;
    total = longint'(timestamp) * 5 + rtt_cycles;
    result.tq = tq_t'(total / 5);
    result.phase = 3'(total % 5);
    return result;
  endfunction

  // Observed outputs
  report_t reports[$];
  drift_alarm_t alarms[$];
  stat_event_t stats[$];
  rtt_t responses[$];
  longint unsigned report_cycles[$];
  longint unsigned response_cycles[$];

  // Counted on the falling edge so every process sees one value at the rising edge
  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n) begin
      if (report_valid && report_ready) begin
        reports.push_back(report);
        report_cycles.push_back(cycle);
      end
      if (drift_valid) alarms.push_back(drift);
      if (stat_valid) stats.push_back(stat);
      if (response_valid) begin
        responses.push_back(response);
        response_cycles.push_back(cycle);
      end
      if (!init_done && (event_ready || lookup_ready)) fail("ready during the table walk");
    end else if (event_ready || lookup_ready || report_valid || response_valid) begin
      fail("port active in reset");
    end
  end

  // Drivers
  range_event_t sent_event;
  longint unsigned accept_cycle;
  int unsigned worst_report_latency;

  task automatic send_event(mpcp_kind_e kind, llid_t llid, epoch_t epoch, bit set_reference,
                            tq_t timestamp, int unsigned rtt_cycles);
    event_in = '0;
    event_in.kind = kind;
    event_in.llid = llid;
    event_in.epoch = epoch;
    event_in.set_reference = set_reference;
    event_in.timestamp = timestamp;
    event_in.arrival = arrival_of(timestamp, rtt_cycles);
    event_in.bitmap = qmask_t'(random_word());
    for (int q = 0; q < NUM_QUEUES; q++) event_in.lengths[q] = qlen_t'(random_word());
    event_valid = 1'b1;
    do @(posedge clk); while (!event_ready);
    accept_cycle = cycle;
    sent_event   = event_in;
    #1;
    event_valid = 1'b0;
    event_in = range_event_t'(random_word());
  endtask

  // Expected effect of one event on the model
  task automatic expect_event(llid_t llid, epoch_t epoch, bit set_reference, int unsigned rtt,
                              bit report_expected, bit alarm_expected);
    int difference;
    int unsigned reports_before;
    reports_before = reports.size();
    if (set_reference) begin
      reference_rtt[llid] = rtt;
      alarmed[llid] = 1'b0;
    end
    difference = int'(rtt) - int'(reference_rtt[llid]);
    if (difference < 0) difference = -difference;

    // Harness cover records
    if (!set_reference && difference == THRESHOLD) drift_at_threshold_c : cover (1'b1);
    if (!set_reference && difference == THRESHOLD - 1) drift_below_threshold_c : cover (1'b1);
    if (!set_reference && difference >= THRESHOLD && alarmed[llid]) begin
      second_alarm_suppressed_c : cover (1'b1);
    end

    if (!set_reference && difference >= THRESHOLD && !alarmed[llid]) begin
      if (!alarm_expected) fail($sformatf("model raises an alarm the test did not plan"));
      alarmed[llid] = 1'b1;
    end else if (alarm_expected) begin
      fail("test plans an alarm the model does not raise");
    end
    repeat (12) @(posedge clk);
    #1;
    if (report_expected) begin
      report_t got;
      int unsigned latency;
      if (reports.size() != 1) fail($sformatf("%0d REPORTs out, expected 1", reports.size()));
      got = reports.pop_front();
      latency = int'(report_cycles.pop_front() - accept_cycle);
      if (latency > worst_report_latency) worst_report_latency = latency;
      if (got.llid != llid || got.epoch != epoch || got.bitmap != sent_event.bitmap ||
          got.lengths != sent_event.lengths) begin
        fail("REPORT fields wrong");
      end
    end else if (reports.size() != 0) begin
      fail("REPORT forwarded for another kind of event");
    end
    if (alarm_expected) begin
      drift_alarm_t got;
      stat_event_t  stat_got;
      if (alarms.size() != 1) fail($sformatf("%0d alarms, expected 1", alarms.size()));
      got = alarms.pop_front();
      if (got.llid != llid || got.epoch != epoch) fail("alarm llid or epoch wrong");
      if (stats.size() != 1) fail("no STAT_ERRORS event with the alarm");
      stat_got = stats.pop_front();
      if (stat_got.llid != llid || stat_got.counter != STAT_ERRORS || stat_got.amount != 1) begin
        fail("stat event wrong");
      end
    end else if (alarms.size() != 0 || stats.size() != 0) begin
      fail($sformatf("unexpected drift alarm on llid %0d (difference %0d cycles)", llid, difference
           ));
    end
  endtask

  task automatic event_and_check(mpcp_kind_e kind, llid_t llid, epoch_t epoch, bit set_reference,
                                 tq_t timestamp, int unsigned rtt, bit alarm_expected = 1'b0);
    send_event(kind, llid, epoch, set_reference, timestamp, rtt);
    expect_event(llid, epoch, set_reference, rtt, kind == MPCP_REPORT, alarm_expected);
  endtask

  task automatic lookup(llid_t llid, int unsigned expected_cycles);
    rtt_t got;
    lookup_valid = 1'b1;
    lookup_llid  = llid;
    do @(posedge clk); while (!lookup_ready);
    #1;
    lookup_valid = 1'b0;
    @(posedge clk);
    #1;
    if (responses.size() != 0) fail("look-up response one cycle after acceptance");
    @(posedge clk);
    #1;
    if (responses.size() != 1) fail("look-up response not 2 cycles after acceptance");
    got = responses.pop_front();
    void'(response_cycles.pop_front());
    if (got != to_rtt(expected_cycles)) begin
      fail($sformatf(
           "llid %0d RTT %0d.%0d, expected %0d cycles", llid, got.tq, got.phase, expected_cycles));
    end
  endtask

  initial begin
    int unsigned walk_cycles;
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "ranging";
    cfg = '0;
    cfg.drift_threshold_cycles = 16'(THRESHOLD);
    event_valid = 1'b0;
    event_in = '0;
    report_ready = 1'b1;
    lookup_valid = 1'b0;
    lookup_llid = '0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Table walk, then every entry reads zero
    while (!init_done) begin
      @(posedge clk);
      walk_cycles++;
    end
    #1;
    if (walk_cycles > MAX_LLIDS + 4) fail($sformatf("walk took %0d cycles", walk_cycles));
    for (int llid = 0; llid < MAX_LLIDS; llid++) lookup(llid_t'(llid), 0);

    // References, with a timestamp wrap and sub-TQ RTTs
    event_and_check(MPCP_REGISTER_REQ, 8'd1, 8'd3, 1'b1, 32'h0000_1000, 3001);
    event_and_check(MPCP_REGISTER_REQ, 8'd2, 8'd7, 1'b1, 32'hFFFF_FFFE, 62_499);
    event_and_check(MPCP_REGISTER_REQ, 8'd255, 8'd1, 1'b1, 32'h7FFF_FFFF, 4);
    lookup(8'd1, 3001);
    lookup(8'd2, 62_499);
    lookup(8'd255, 4);
    lookup(8'd0, 0);

    // Drift of 9 cycles raises nothing, 12 raises one alarm only
    event_and_check(MPCP_REPORT, 8'd1, 8'd3, 1'b0, 32'h0000_2000, 3001 + 9, 1'b0);
    lookup(8'd1, 3010);
    event_and_check(MPCP_REPORT, 8'd1, 8'd3, 1'b0, 32'h0000_3000, 3001 - 9, 1'b0);
    event_and_check(MPCP_REGISTER_ACK, 8'd2, 8'd7, 1'b0, 32'h0000_0003, 62_499 + 9, 1'b0);
    event_and_check(MPCP_REPORT, 8'd1, 8'd3, 1'b0, 32'h0000_4000, 3001 + 12, 1'b1);
    event_and_check(MPCP_REPORT, 8'd1, 8'd3, 1'b0, 32'h0000_5000, 3001 + 12, 1'b0);
    event_and_check(MPCP_REPORT, 8'd1, 8'd3, 1'b0, 32'h0000_5100, 3001 - 40, 1'b0);
    lookup(8'd1, 3001 - 40);

    // A drift below the reference, and exactly at the threshold
    event_and_check(MPCP_REPORT, 8'd2, 8'd7, 1'b0, 32'h0000_6000, 62_499 - 12, 1'b1);
    event_and_check(MPCP_REPORT, 8'd255, 8'd1, 1'b0, 32'h0000_6100, 4 + THRESHOLD, 1'b1);

    // A new registration sets the reference and arms the alarm again
    event_and_check(MPCP_REGISTER_REQ, 8'd1, 8'd4, 1'b1, 32'h0000_7000, 5000);
    event_and_check(MPCP_REPORT, 8'd1, 8'd4, 1'b0, 32'h0000_7100, 5000 + 11, 1'b1);

    // RTT out of range is held at the largest value
    event_and_check(MPCP_REGISTER_REQ, 8'd9, 8'd1, 1'b1, 32'h0001_0000, 5 * 20_000);
    lookup(8'd9, 5 * ((1 << RTT_TQ_W) - 1) + 4);

    // REPORT held by the DBA
    report_ready = 1'b0;
    send_event(MPCP_REPORT, 8'd2, 8'd7, 1'b0, 32'h0000_8000, 62_490);
    repeat (20) @(posedge clk);
    #1;
    if (reports.size() != 0 || !report_valid) fail("REPORT not held while the DBA is not ready");
    report_ready = 1'b1;
    @(posedge clk);
    #1;
    if (reports.size() != 1) fail("held REPORT not taken");
    void'(reports.pop_front());
    void'(report_cycles.pop_front());

    // Look-ups own the port: an event waits while they run every cycle
    lookup_valid = 1'b1;
    lookup_llid  = 8'd1;
    @(posedge clk);
    #1;
    fork
      send_event(MPCP_REPORT, 8'd1, 8'd4, 1'b0, 32'h0000_9000, 5002);
    join_none
    repeat (40) begin
      @(posedge clk);
      #1;
      lookup_llid = llid_t'(random_range(2));
    end
    if (reports.size() != 0) fail("event completed while look-ups held the port");
    repeat (3) @(posedge clk);
    #1;
    lookup_valid = 1'b0;
    repeat (12) @(posedge clk);
    #1;
    if (reports.size() != 1) fail("event did not complete after the look-ups");
    if (alarms.size() != 0) fail("alarm on a 2-cycle drift");
    for (int i = 1; i < response_cycles.size(); i++) begin
      if (response_cycles[i] != response_cycles[i-1] + 1) fail("look-up response gap");
    end
    if (responses.size() != 44)
      fail($sformatf("%0d look-up responses, expected 44", responses.size()));
    responses.delete();
    response_cycles.delete();
    void'(reports.pop_front());
    lookup(8'd1, 5002);

    $display("ranging: walk %0d cycles, worst event-to-REPORT latency %0d cycles (budget %0d)",
             walk_cycles, worst_report_latency, REPORT_BUDGET);
    if (worst_report_latency > REPORT_BUDGET) fail("REPORT latency over budget");
    $display("PASS %s", name);
    $finish;
  end

endmodule
