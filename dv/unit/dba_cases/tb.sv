// Directed DBA cases: the pipeline model's counterexamples, a held output, a restart
// and the service levels
module tb_dba_cases;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned LLIDS = MAX_LLIDS;
  localparam int unsigned SEED = 32'hdba0_ca5e;
  localparam int unsigned INIT_LIMIT = LLIDS + 16;
  localparam int unsigned PASS_LIMIT = LLIDS * 16;
  localparam int unsigned CONTROL_LIMIT = 400;
  localparam int unsigned DBA_BUDGET = 16;
  localparam int unsigned MPCPDU_SPACING = 16;
  localparam int unsigned SETTLE_CYCLES = 60;
  localparam int unsigned FILLERS = 10;
  localparam int unsigned HOLD_CYCLES = 5_000;
  localparam int unsigned HOLD_LLIDS = 200;
  localparam int unsigned HOLD_BUSY = 60;
  localparam int unsigned HOLD_DRAIN_LIMIT = 200_000;
  localparam int unsigned RESTART_LLIDS = 48;
  localparam int unsigned RESTART_BUSY = 16;
  localparam int unsigned STOP_CYCLES = 1_200;
  localparam int unsigned MESSAGE_LIMIT = 8;
  localparam int unsigned WATCHDOG_CYCLES = 8_000_000;

  // An operation looks up its tables in cycle 0, reads its context in cycle 2,
  // has its table entries in cycle 4 and writes in cycle 7. A change of the
  // epoch flops made after edge d is seen from cycle d + 1, so for offsets
  // below the write age the epoch is retired by the write and no grant may
  // leave.
  localparam int unsigned WRITE_AGE = TABLE_READ_LATENCY + 3;
  localparam logic [23:0] POOL_FULL = 24'hFF_FFFF;

  // Every poll here comes from an activation or a restart. This interval runs
  // out only after 4 million TQ, longer than the whole test.
  localparam logic [15:0] NEVER = 16'hFFFE;
  localparam logic [23:0] LINE_RATE = 24'h14_0000;
  localparam logic [19:0] DEEP = 20'd1_000_000;
  localparam logic [15:0] WINDOW = 16'd65_000;
  localparam logic [15:0] MIN_GRANT = 16'd1622;

  typedef longint unsigned cycle_t;

  typedef struct {
    llid_t       llid;
    cycle_t      cycle;
    tq_t         now_tq;
    sla_entry_t  sla;
    llid_entry_t entry;
    cal_count_t  cal_count;
  } lookup_t;

  typedef struct {
    grant_req_t grant;
    cycle_t     cycle;
  } delivered_t;

  typedef struct {
    grant_req_t grant;
    cycle_t     due;
  } placed_t;

  typedef struct {
    report_t report;
    cycle_t  cycle;
  } taken_t;

  typedef struct {
    llid_t  llid;
    epoch_t epoch;
    tag_t   tag;
  } live_t;

  // DUT
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  time_t                   now;
  cfg_t                    cfg;
  logic                    report_valid;
  logic                    report_ready;
  report_t                 report;
  logic                    completion_valid;
  logic                    completion_ready;
  completion_t             completion;
  logic                    control_valid;
  logic                    control_ready;
  llid_ctrl_t              control;
  logic                    refund_valid;
  logic                    refund_ready;
  refund_t                 refund;
  logic                    boundary;
  logic        [LLIDS-1:0] active;
  epoch_t      [LLIDS-1:0] epoch;
  logic                    table_req;
  llid_t                   table_llid;
  sla_entry_t              table_sla;
  llid_entry_t             table_entry;
  cal_count_t              table_cal_count;
  logic                    grant_valid;
  logic                    grant_ready;
  grant_req_t              grant;
  logic                    init_done;
  logic                    stat_valid;
  stat_event_t             stat;

  always #5 clk = ~clk;

  mo_dba #(
      .NUM_LLIDS(LLIDS)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .now_i             (now),
      .cfg_i             (cfg),
      .cycle_boundary_i  (boundary),
      .report_valid_i    (report_valid),
      .report_ready_o    (report_ready),
      .report_i          (report),
      .completion_valid_i(completion_valid),
      .completion_ready_o(completion_ready),
      .completion_i      (completion),
      .llid_ctrl_valid_i (control_valid),
      .llid_ctrl_ready_o (control_ready),
      .llid_ctrl_i       (control),
      .refund_valid_i    (refund_valid),
      .refund_ready_o    (refund_ready),
      .refund_i          (refund),
      .active_i          (active),
      .epoch_i           (epoch),
      .table_req_o       (table_req),
      .table_llid_o      (table_llid),
      .table_sla_i       (table_sla),
      .table_llid_i      (table_entry),
      .table_cal_count_i (table_cal_count),
      .grant_valid_o     (grant_valid),
      .grant_ready_i     (grant_ready),
      .grant_o           (grant),
      .init_done_o       (init_done),
      .stat_valid_o      (stat_valid),
      .stat_o            (stat)
  );

  string name;
  string only_case;
  cycle_t cycle;

  // Case results
  string case_name;
  bit case_failed;
  string case_reason;
  int unsigned case_messages;
  string results[$];
  string first_failure;

  function automatic void fail(string reason);
    if (!case_failed) case_reason = reason;
    case_failed = 1'b1;
    if (case_messages < MESSAGE_LIMIT) $display("  %s: cycle %0d: %s", case_name, cycle, reason);
    case_messages++;
  endfunction

  function automatic void note(string text);
    $display("  %s: %s", case_name, text);
  endfunction

  // Tables
  sla_entry_t sla_table[LLIDS];
  llid_entry_t llid_table[LLIDS];
  cal_count_t cal_count_table[LLIDS];

  // Registration
  llid_ctrl_t control_queue[$];
  bit [255:0] activated[LLIDS];
  tag_t last_tag[int];

  // Sources and the burst monitor
  report_t report_queue[$];
  completion_t completion_queue[$];
  refund_t refund_queue[$];
  placed_t placed[$];
  bit manual[LLIDS];
  int unsigned report_serial;
  cycle_t report_offered;
  cycle_t completion_offered;
  int unsigned report_wait_max;
  int unsigned completion_wait_max;

  // Monitor
  bit control_taken;
  bit report_taken;
  bit completion_taken;
  bit refund_taken;
  bit grant_taken;
  lookup_t lookups[$];
  lookup_t table_pipe[$];
  bit parity_known;
  cycle_t parity_origin;
  delivered_t grants[$];
  taken_t reports_of[LLIDS][$];
  int unsigned next_report[LLIDS];
  int unsigned discarded_reports;
  live_t live[$];
  int unsigned poll_count[LLIDS];
  bit grant_waiting;
  grant_req_t grant_waiting_value;

  // Helpers

  function automatic int key_of(llid_t llid, epoch_t value);
    return int'(llid) * 256 + int'(value);
  endfunction

  function automatic bytes_t sum_of(qlens_t lengths);
    bytes_t total;
    total = '0;
    for (int q = 0; q < NUM_QUEUES; q++) total += bytes_t'(lengths[q]);
    return total;
  endfunction

  // Strict priority, queue 0 first
  function automatic qlens_t split_of(qlens_t lengths, bytes_t total);
    qlens_t given;
    longint left;
    left = longint'(total);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      given[q] = (longint'(lengths[q]) < left) ? lengths[q] : qlen_t'(left);
      left -= longint'(given[q]);
    end
    return given;
  endfunction

  function automatic qmask_t bitmap_of(qlens_t lengths);
    qmask_t bitmap;
    for (int q = 0; q < NUM_QUEUES; q++) bitmap[q] = lengths[q] != '0;
    return bitmap;
  endfunction

  function automatic void set_llid(llid_t llid, logic [7:0] force_report);
    sla_entry_t  sla;
    llid_entry_t entry;
    sla = '0;
    sla.sla_class = CLASS_ASSURED;
    sla.max_window = WINDOW;
    sla.cir_rate = LINE_RATE;
    sla.cir_depth = DEEP;
    sla.pir_rate = LINE_RATE;
    sla.pir_depth = DEEP;
    entry = '0;
    entry.enable = 1'b1;
    entry.poll_interval = NEVER;
    entry.service_interval = 16'hFFFF;
    entry.force_report = force_report;
    entry.sla_index = llid;
    sla_table[llid] = sla;
    llid_table[llid] = entry;
    cal_count_table[llid] = '0;
  endfunction

  // Every REPORT gets its own queue 0 length, so a grant names the REPORT it came from
  function automatic report_t report_for(llid_t llid, epoch_t value);
    report_t result;
    report_serial++;
    result = '0;
    result.llid = llid;
    result.epoch = value;
    result.lengths[0] = qlen_t'(1000 + report_serial % 20_000);
    result.lengths[2] = qlen_t'(300 + (report_serial * 37) % 500);
    result.lengths[5] = (report_serial % 3 == 0) ? 16'd64 : 16'd0;

    // Queue 1 is reported, but empty
    result.bitmap = bitmap_of(result.lengths) | 8'h02;
    return result;
  endfunction

  function automatic void offer();
    if (!control_valid && control_queue.size() != 0) begin
      control_valid = 1'b1;
      control = control_queue[0];
    end
    if (!report_valid && report_queue.size() != 0) begin
      report_valid = 1'b1;
      report = report_queue[0];
      report_offered = cycle;
    end
    if (!completion_valid && completion_queue.size() != 0) begin
      completion_valid = 1'b1;
      completion = completion_queue[0];
      completion_offered = cycle;
    end
    if (!refund_valid && refund_queue.size() != 0) begin
      refund_valid = 1'b1;
      refund = refund_queue[0];
    end
  endfunction

  function automatic void activate(llid_t llid, epoch_t value);
    active[llid] = 1'b1;
    epoch[llid] = value;
    activated[llid][value] = 1'b1;
    last_tag.delete(key_of(llid, value));
    control_queue.push_back('{op: LLID_ACTIVATE, llid: llid, epoch: value});
    offer();
  endfunction

  function automatic void deregister(llid_t llid, epoch_t value);
    active[llid] = 1'b0;
    epoch[llid]  = value;
    control_queue.push_back('{op: LLID_DEREGISTER, llid: llid, epoch: value});
    offer();
  endfunction

  function automatic void send_report(report_t item);
    report_queue.push_back(item);
    offer();
  endfunction

  function automatic void complete_placed(int index, burst_result_e result);
    grant_req_t done;
    done = placed[index].grant;
    completion_queue.push_back('{kind: done.kind, llid: done.llid, epoch: done.epoch,
                               tag: done.tag, result: result});
    placed.delete(index);
    offer();
  endfunction

  // The oldest placed grant of an LLID completes
  function automatic bit complete_first(llid_t llid, burst_result_e result);
    foreach (placed[i]) begin
      if (placed[i].grant.llid == llid) begin
        complete_placed(i, result);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void complete_all(llid_t llid);
    bit more;
    more = 1'b1;
    while (more) more = complete_first(llid, BURST_ON_TIME);
  endfunction

  function automatic void automatic_completions(int unsigned low, int unsigned high);
    for (int l = 0; l < LLIDS; l++) manual[l] = 1'b0;
    foreach (placed[i]) placed[i].due = cycle + cycle_t'(random_range(high, low));
  endfunction

  // A completion two tags past the last grant seen, which matches neither that
  // grant nor one still inside the DBA
  function automatic completion_t stale_completion(llid_t llid);
    int key;
    completion_t result;
    key = key_of(llid, epoch[llid]);
    result.kind = GRANT_DYNAMIC;
    result.llid = llid;
    result.epoch = epoch[llid];
    result.tag = (last_tag.exists(key) ? last_tag[key] : 2'd0) + 2'd2;
    result.result = BURST_MISSING;
    return result;
  endfunction

  function automatic int unsigned count_grants(llid_t llid, epoch_t value, cycle_t since,
                                               bit any_kind, grant_kind_e kind);
    int unsigned count;
    count = 0;
    foreach (grants[i]) begin
      if (grants[i].cycle > since && grants[i].grant.llid == llid &&
          grants[i].grant.epoch == value && (any_kind || grants[i].grant.kind == kind)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int find_grant(llid_t llid, epoch_t value, cycle_t since, grant_kind_e kind);
    foreach (grants[i]) begin
      if (grants[i].cycle > since && grants[i].grant.llid == llid &&
          grants[i].grant.epoch == value && grants[i].grant.kind == kind) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit looked_up_now(llid_t llid);
    return lookups.size() != 0 && lookups[$].cycle == cycle && lookups[$].llid == llid;
  endfunction

  // Monitor, on the values before each edge

  function automatic void on_lookup();
    lookup_t item;
    if (!parity_known) begin
      parity_known  = 1'b1;
      parity_origin = cycle;
    end else if ((cycle - parity_origin) % 2 != 0) begin
      fail($sformatf(
           "look-up of LLID %0d on an odd cycle, %0d cycles after the first one",
           table_llid,
           cycle - parity_origin
           ));
    end
    item.llid      = table_llid;
    item.cycle     = cycle;
    item.now_tq    = now.tq;
    item.entry     = llid_table[table_llid];
    item.sla       = sla_table[item.entry.sla_index];
    item.cal_count = cal_count_table[table_llid];
    lookups.push_back(item);
    table_pipe.push_back(item);
  endfunction

  function automatic void check_dynamic(grant_req_t given);
    llid_entry_t entry;
    qmask_t force_report;
    int found;
    int first;
    bit well_formed;
    entry = llid_table[given.llid];
    force_report = (entry.force_report != '0) ? entry.force_report : 8'hFF;
    well_formed = given.force_report == force_report;
    well_formed &= given.bitmap == bitmap_of(given.lengths);
    well_formed &= given.total_bytes == sum_of(given.lengths);
    if (!well_formed) fail($sformatf("malformed grant for LLID %0d: %p", given.llid, given));

    // The newest REPORT that no earlier grant was sized from
    found = -1;
    first = int'(next_report[given.llid]);
    for (int i = reports_of[given.llid].size() - 1; i >= first; i--) begin
      report_t source;
      bit same;
      source = reports_of[given.llid][i].report;
      same   = source.epoch == given.epoch && given.total_bytes <= sum_of(source.lengths);
      if (same && split_of(source.lengths, given.total_bytes) == given.lengths) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "grant for LLID %0d epoch %0d matches no REPORT still owed a grant",
           given.llid,
           given.epoch
           ));
    end else begin
      next_report[given.llid] = found + 1;
    end
  endfunction

  function automatic void on_grant();
    grant_req_t given;
    tag_t expected_tag;
    int key;
    given = grant;
    grants.push_back('{grant: given, cycle: cycle});
    if (!activated[given.llid][given.epoch]) begin
      fail($sformatf(
           "grant for LLID %0d with epoch %0d, which was never activated", given.llid, given.epoch
           ));
    end

    // Tags count up from 1 in each registration
    key = key_of(given.llid, given.epoch);
    expected_tag = last_tag.exists(key) ? last_tag[key] + 1'b1 : 2'd1;
    if (given.tag != expected_tag) begin
      fail($sformatf(
           "grant for LLID %0d epoch %0d has tag %0d, expected %0d",
           given.llid,
           given.epoch,
           given.tag,
           expected_tag
           ));
    end
    last_tag[key] = given.tag;

    foreach (live[i]) begin
      if (live[i].llid == given.llid && live[i].epoch == given.epoch) begin
        fail($sformatf(
             "second grant in service for LLID %0d epoch %0d (tags %0d and %0d)",
             given.llid,
             given.epoch,
             live[i].tag,
             given.tag
             ));
      end
    end
    live.push_back('{llid: given.llid, epoch: given.epoch, tag: given.tag});

    unique case (given.kind)
      GRANT_POLL: begin
        poll_count[given.llid]++;
        if (given.total_bytes != '0 || given.lengths != '0 || given.bitmap != '0 ||
            given.force_report != 8'hFF) begin
          fail($sformatf("malformed poll for LLID %0d: %p", given.llid, given));
        end
      end
      GRANT_DYNAMIC: check_dynamic(given);
      default: fail($sformatf("grant of kind %s from the DBA", given.kind.name()));
    endcase
    placed.push_back('{grant: given,
                     due: manual[given.llid] ? 0 : cycle + cycle_t'(random_range(10, 40))});
  endfunction

  function automatic void on_completion();
    int unsigned wait_cycles;
    wait_cycles = int'(cycle - completion_offered);
    if (wait_cycles > completion_wait_max) completion_wait_max = wait_cycles;
    foreach (live[i]) begin
      if (live[i].llid == completion.llid && live[i].epoch == completion.epoch &&
          live[i].tag == completion.tag) begin
        live.delete(i);
        break;
      end
    end
  endfunction

  function automatic void on_report();
    int unsigned wait_cycles;
    wait_cycles = int'(cycle - report_offered);
    if (wait_cycles > report_wait_max) report_wait_max = wait_cycles;
    if (cfg.sched_enable) reports_of[report.llid].push_back('{report: report, cycle: cycle});
    else discarded_reports++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    control_taken = rst_n && control_valid && control_ready;
    report_taken = rst_n && report_valid && report_ready;
    completion_taken = rst_n && completion_valid && completion_ready;
    refund_taken = rst_n && refund_valid && refund_ready;
    grant_taken = rst_n && grant_valid && grant_ready;
    if (rst_n && !init_done) begin
      if (control_ready || report_ready || completion_ready || table_req || grant_valid) begin
        fail("request taken or operation issued before the reset walk is done");
      end
    end
    if (rst_n && init_done) begin
      if (grant_waiting && (!grant_valid || grant != grant_waiting_value)) begin
        fail("grant withdrawn or changed before the timeline took it");
      end
      grant_waiting = grant_valid && !grant_ready;
      grant_waiting_value = grant;
      if (table_req) on_lookup();
      if (report_taken) on_report();
      if (completion_taken) on_completion();
      if (grant_taken) on_grant();
    end
  end

  // Edge after which the look-up's entries are driven
  function automatic cycle_t data_cycle(lookup_t item);
    return item.cycle + cycle_t'(TABLE_READ_LATENCY) - 1;
  endfunction

  // Drivers, one time unit after the edge
  always @(posedge clk) begin
    #1;
    if (now.phase == LAST_PHASE) begin
      now.phase = '0;
      now.tq = now.tq + 1'b1;
    end else begin
      now.phase = now.phase + 1'b1;
    end

    if (control_taken) begin
      control_valid = 1'b0;
      void'(control_queue.pop_front());
    end
    if (report_taken) begin
      report_valid = 1'b0;
      void'(report_queue.pop_front());
    end
    if (completion_taken) begin
      completion_valid = 1'b0;
      void'(completion_queue.pop_front());
    end
    if (refund_taken) begin
      refund_valid = 1'b0;
      void'(refund_queue.pop_front());
    end
    boundary = 1'b0;
    for (int i = 0; i < placed.size(); i++) begin
      if (placed[i].due != 0 && placed[i].due <= cycle) begin
        complete_placed(i, BURST_ON_TIME);
        break;
      end
    end
    offer();
    if (!control_valid) control = llid_ctrl_t'(random_word());
    if (!report_valid) begin
      for (int i = 0; i < $bits(report_t); i += 32) report[i+:32] = random_word();
    end
    if (!completion_valid) completion = completion_t'(random_word());
    if (!refund_valid) refund = refund_t'(random_word());

    // Table entries four cycles after the look-up, noise otherwise
    while (table_pipe.size() != 0 && data_cycle(
        table_pipe[0]
    ) < cycle) begin
      void'(table_pipe.pop_front());
    end
    if (table_pipe.size() != 0 && data_cycle(table_pipe[0]) == cycle) begin
      table_sla       = table_pipe[0].sla;
      table_entry     = table_pipe[0].entry;
      table_cal_count = table_pipe[0].cal_count;
      void'(table_pipe.pop_front());
    end else begin
      for (int i = 0; i < $bits(sla_entry_t); i += 32) table_sla[i+:32] = random_word();
      table_entry     = llid_entry_t'({random_word(), random_word()});
      table_cal_count = cal_count_t'(random_word());
    end
  end

  // Sequencing

  task automatic run(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic wait_controls();
    int unsigned waited;
    waited = 0;
    while (control_queue.size() != 0) begin
      run(1);
      if (++waited > CONTROL_LIMIT) begin
        fail("activation or deregistration not taken");
        return;
      end
    end
  endtask

  task automatic wait_lookup(llid_t llid, int unsigned limit, output cycle_t at, output bit seen);
    int unsigned waited;
    at   = 0;
    seen = looked_up_now(llid);
    for (waited = 0; !seen && waited < limit; waited++) begin
      run(1);
      seen = looked_up_now(llid);
    end
    if (seen) at = cycle;
  endtask

  // With nothing else going on every look-up is a sweep visit. Waiting for
  // the visit half a pass away leaves time to set an LLID up before the
  // sweep reaches it.
  task automatic wait_sweep_away(llid_t llid);
    cycle_t at;
    bit seen;
    wait_lookup(llid_t'((int'(llid) + LLIDS / 2) % LLIDS), PASS_LIMIT, at, seen);
    if (!seen) fail("the sweep is not running");
  endtask

  task automatic wait_grant(llid_t llid, epoch_t value, grant_kind_e kind, cycle_t since,
                            int unsigned limit, string what, output int index);
    int unsigned waited;
    waited = 0;
    index  = find_grant(llid, value, since, kind);
    while (index < 0) begin
      run(1);
      index = find_grant(llid, value, since, kind);
      if (++waited > limit) begin
        fail($sformatf(
             "%s: no %s grant for LLID %0d epoch %0d within %0d cycles",
             what,
             kind.name(),
             llid,
             value,
             limit
             ));
        return;
      end
    end
  endtask

  // Until the case has seen this many grants
  task automatic wait_grants(int unsigned count, int unsigned limit);
    for (int unsigned waited = 0; grants.size() < count && waited < limit; waited++) run(1);
  endtask

  // Activation polls of a set of LLIDs, completed
  task automatic bring_up(int unsigned llids[$]);
    int unsigned waited;
    bit done;
    foreach (llids[i]) begin
      activate(llid_t'(llids[i]), 8'd1);
      manual[llids[i]] = 1'b0;
    end
    waited = 0;
    done   = 1'b0;
    while (!done) begin
      run(1);
      done = live.size() == 0 && completion_queue.size() == 0 && control_queue.size() == 0;
      foreach (llids[i]) if (poll_count[llids[i]] == 0) done = 1'b0;
      if (++waited > 2 * PASS_LIMIT + 20 * llids.size()) begin
        fail("activation polls did not all arrive and complete");
        return;
      end
    end
    run(SETTLE_CYCLES);
  endtask

  function automatic void clear_state();
    control_queue.delete();
    report_queue.delete();
    completion_queue.delete();
    refund_queue.delete();
    placed.delete();
    lookups.delete();
    table_pipe.delete();
    grants.delete();
    live.delete();
    last_tag.delete();
    for (int l = 0; l < LLIDS; l++) begin
      reports_of[l].delete();
      next_report[l] = 0;
      poll_count[l] = 0;
      activated[l] = '0;
      manual[l] = 1'b1;
      set_llid(llid_t'(l), 8'h00);
    end
    control_valid = 1'b0;
    report_valid = 1'b0;
    completion_valid = 1'b0;
    refund_valid = 1'b0;
    boundary = 1'b0;
    grant_ready = 1'b1;
    active = '0;
    epoch = '0;
    parity_known = 1'b0;
    grant_waiting = 1'b0;
    discarded_reports = 0;
    report_wait_max = 0;
    completion_wait_max = 0;
    cfg = '0;
    cfg.sched_enable = 1'b1;
    cfg.cycle_period = CYCLE_PERIOD_RESET;
    cfg.min_grant_bytes = MIN_GRANT;
    cfg.sweep_step_cycles = 16'd2;
    now = '{tq: 32'h0003_0000, phase: 3'd0};
  endfunction

  task automatic start_case(string title);
    int unsigned waited;
    case_name = title;
    case_failed = 1'b0;
    case_reason = "";
    case_messages = 0;
    $display("%s: start at cycle %0d", case_name, cycle);
    rst_n = 1'b0;
    clear_state();
    run(4);
    rst_n  = 1'b1;
    waited = 0;
    while (!init_done) begin
      run(1);
      if (++waited > INIT_LIMIT) begin
        fail("reset walk did not finish");
        return;
      end
    end
    run(2);
  endtask

  task automatic end_case();
    string line;
    if (case_failed) begin
      line = $sformatf("%s FAIL (%0d problems): %s", case_name, case_messages, case_reason);
      if (first_failure == "") first_failure = {case_name, ": ", case_reason};
    end else begin
      line = $sformatf("%s PASS", case_name);
    end
    $display("%s: %s", case_name, case_failed ? "FAIL" : "PASS");
    results.push_back(line);
  endtask

  function automatic bit selected(string title);
    return only_case == "" || only_case == title;
  endfunction

  // Counterexample 4. Registration retires the epoch while a sweep visit or a
  // REPORT of the LLID is between its look-up and its write. Once the new
  // epoch is in the flops by the write, no grant may leave for the old one.
  task automatic case_deregister_in_flight();
    llid_t llid;
    epoch_t current;
    cycle_t visit;
    cycle_t retired;
    bit seen;
    int index;
    int unsigned old_grants;
    string pushed;
    string kind_name;
    llid = 8'd37;
    start_case("dba_deregister_during_sweep");
    current = 8'd1;
    for (int variant = 0; variant < 2; variant++) begin
      pushed = "";
      if (variant == 0) kind_name = "poll";
      else kind_name = "REPORT";
      for (int offset = 0; offset < 10; offset++) begin
        wait_sweep_away(llid);
        activate(llid, current);
        wait_controls();
        run(8);
        if (variant == 1) begin
          wait_grant(llid, current, GRANT_POLL, 0, PASS_LIMIT, "activation", index);
          void'(complete_first(llid, BURST_ON_TIME));
          run(SETTLE_CYCLES);
          send_report(report_for(llid, current));
        end
        wait_lookup(llid, PASS_LIMIT, visit, seen);
        if (!seen) begin
          fail("no look-up of the LLID");
          continue;
        end

        // Retire the epoch offset cycles after the look-up
        run(offset);
        deregister(llid, current + 1'b1);
        run(SETTLE_CYCLES);
        old_grants = count_grants(llid, current, visit, 1'b1, GRANT_DYNAMIC);
        pushed = {pushed, $sformatf(" %0d", old_grants)};
        if (old_grants > 1) begin
          fail($sformatf("%0d grants from one operation", old_grants));
        end else if (offset < WRITE_AGE && old_grants != 0) begin
          fail($sformatf(
               "%s grant pushed for epoch %0d retired in cycle %0d after the look-up",
               kind_name,
               current,
               offset + 1
               ));
        end else if (offset >= 8 && old_grants != 1) begin
          fail($sformatf(
               "no %s grant although epoch %0d was retired only in cycle %0d",
               kind_name,
               current,
               offset + 1
               ));
        end
        complete_all(llid);

        // Nothing more for the retired registration
        retired = cycle;
        send_report(report_for(llid, current));
        send_report(report_for(llid, current + 1'b1));
        run(SETTLE_CYCLES);
        old_grants = count_grants(llid, current, retired, 1'b1, GRANT_DYNAMIC);
        old_grants += count_grants(llid, current + 1'b1, retired, 1'b1, GRANT_DYNAMIC);
        if (old_grants != 0) fail("REPORT granted after the deregistration");
        current = current + 8'd2;
      end
      note($sformatf("%s grants for the old epoch at offsets 0 to 9:%s", kind_name, pushed));
    end

    // A new registration starts clean
    wait_sweep_away(llid);
    activate(llid, current);
    wait_grant(llid, current, GRANT_POLL, cycle, PASS_LIMIT, "after the last deregistration",
               index);
    end_case();
  endtask

  // Counterexample 5. A REPORT for one LLID arrives while the sweep visit of
  // another is between its read and its write. The REPORT must issue on the
  // visit's parity, and both contexts must come out whole, which their later
  // grants and pending requests show.
  task automatic case_odd_cycle_issue();
    llid_t sender;
    llid_t polled;
    epoch_t polled_epoch;
    cycle_t visit;
    bit seen;
    int index;
    int unsigned latency_max;
    int unsigned queue[$];
    string slots;
    sender = 8'd20;
    polled = 8'd21;
    start_case("dba_odd_cycle_issue");
    set_llid(sender, 8'h0F);
    queue = '{20, 21};
    bring_up(queue);
    manual[sender] = 1'b1;
    manual[polled] = 1'b1;
    polled_epoch = 8'd1;
    latency_max = 0;
    for (int offset = 0; offset < 8; offset++) begin
      report_t first_report;
      int sender_index;
      int poll_index;
      wait_sweep_away(polled);
      deregister(polled, polled_epoch + 1'b1);
      activate(polled, polled_epoch + 8'd2);
      polled_epoch = polled_epoch + 8'd2;
      wait_controls();
      run(8);
      wait_lookup(polled, PASS_LIMIT, visit, seen);
      if (!seen) begin
        fail("no sweep visit");
        continue;
      end

      run(offset);
      first_report = report_for(sender, 8'd1);
      send_report(first_report);
      wait_grant(sender, 8'd1, GRANT_DYNAMIC, visit, 100, "REPORT next to a visit", sender_index);
      wait_grant(polled, polled_epoch, GRANT_POLL, visit, 100, "visit next to a REPORT",
                 poll_index);
      if (sender_index < 0 || poll_index < 0) continue;
      foreach (lookups[i]) begin
        if (lookups[i].llid == sender && lookups[i].cycle > visit) begin
          slots = {
            slots,
            $sformatf(" %0d/%0d", reports_of[sender][$].cycle - visit, lookups[i].cycle - visit)
          };
          break;
        end
      end
      begin
        int unsigned latency;
        latency = int'(grants[sender_index].cycle - reports_of[sender][$].cycle);
        if (latency > latency_max) latency_max = latency;
      end

      // A second REPORT of each waits for the grant in service
      if (offset % 2 == 0) begin
        report_t second_sender;
        report_t second_polled;
        cycle_t  mark;
        mark = cycle;
        second_polled = report_for(polled, polled_epoch);
        second_sender = report_for(sender, 8'd1);
        send_report(second_polled);
        send_report(second_sender);
        run(SETTLE_CYCLES);
        if (count_grants(polled, polled_epoch, mark, 1'b0, GRANT_DYNAMIC) != 0) begin
          fail("REPORT sized while the poll of its LLID is in service");
        end
        if (count_grants(sender, 8'd1, mark, 1'b0, GRANT_DYNAMIC) != 0) begin
          fail("REPORT sized while a grant of its LLID is in service");
        end
        void'(complete_first(polled, BURST_ON_TIME));
        void'(complete_first(sender, BURST_LATE));
        wait_grant(polled, polled_epoch, GRANT_DYNAMIC, mark, 100, "pending after the poll", index);
        wait_grant(sender, 8'd1, GRANT_DYNAMIC, mark, 100, "pending after a grant", index);
      end
      run(4);
      complete_all(polled);
      complete_all(sender);
      run(SETTLE_CYCLES);
    end

    note($sformatf("REPORT taken/issued, cycles after the visit:%s", slots));
    note($sformatf("REPORT to grant at most %0d cycles next to a sweep visit", latency_max));
    if (latency_max > DBA_BUDGET) begin
      fail($sformatf("REPORT to grant took %0d cycles, budget %0d", latency_max, DBA_BUDGET));
    end
    end_case();
  endtask

  // Counterexample 6. The output queue is held with 0 to 9 grants in it when
  // a poll and a REPORT grant of two other LLIDs issue close together. Every
  // grant must come out once the timeline takes them again, and the REPORT
  // must not wait for room.
  task automatic case_output_credit();
    llid_t sweep_llid;
    llid_t report_llid;
    epoch_t sweep_epoch;
    int unsigned queue[$];
    int unsigned held_back;
    string issued_early;
    string visited_held;
    sweep_llid  = 8'd120;
    report_llid = 8'd121;
    start_case("dba_output_credit");
    for (int i = 0; i < FILLERS; i++) queue.push_back(100 + i);
    queue.push_back(int'(sweep_llid));
    queue.push_back(int'(report_llid));
    bring_up(queue);
    for (int l = 0; l < LLIDS; l++) manual[l] = 1'b1;
    sweep_epoch = 8'd1;
    held_back = 0;
    issued_early = "";
    visited_held = "";
    for (int fill = 0; fill < FILLERS; fill++) begin
      for (int offset = 0; offset < 4; offset++) begin
        cycle_t mark;
        cycle_t visit;
        cycle_t offered;
        bit seen;
        bit looked;
        int unsigned waited;
        int unsigned expected;
        int unsigned taken;
        int previous;
        report_t probe;
        wait_sweep_away(sweep_llid);
        deregister(sweep_llid, sweep_epoch + 1'b1);
        activate(sweep_llid, sweep_epoch + 8'd2);
        sweep_epoch = sweep_epoch + 8'd2;
        wait_controls();
        run(8);
        mark = cycle;

        // Fill the output queue
        grant_ready = 1'b0;
        for (int i = 0; i < fill; i++) send_report(report_for(llid_t'(100 + i), 8'd1));
        waited = 0;
        while (report_queue.size() != 0 && waited < 200) begin
          run(1);
          waited++;
        end

        // The visit, then the REPORT offset cycles later
        wait_lookup(sweep_llid, PASS_LIMIT, visit, seen);
        if (seen) run(offset);
        if (seen && offset == 0) visited_held = {visited_held, $sformatf(" %0d", fill)};
        probe = report_for(report_llid, 8'd1);
        send_report(probe);
        offered = cycle;
        run(40);
        looked = 1'b0;
        foreach (lookups[i]) begin
          if (lookups[i].cycle > offered && lookups[i].llid == report_llid) looked = 1'b1;
        end
        if (report_queue.size() != 0) begin
          held_back++;
          fail($sformatf("REPORT held at the input behind %0d held grants", fill));
        end else if (!looked) begin
          held_back++;
          fail($sformatf("REPORT taken but not issued behind %0d held grants", fill));
        end
        if (looked && offset == 0) issued_early = {issued_early, $sformatf(" %0d", fill)};

        // Let the timeline take everything
        grant_ready = 1'b1;
        expected = fill + 2;
        taken = count_since(mark);
        for (waited = 0; taken < expected && waited < 2 * PASS_LIMIT; waited++) begin
          run(1);
          taken = count_since(mark);
        end
        run(SETTLE_CYCLES);
        taken = count_since(mark);
        if (taken != expected) begin
          fail($sformatf("%0d grants after %0d held, a visit and a REPORT", taken, fill));
        end
        if (count_grants(sweep_llid, sweep_epoch, mark, 1'b0, GRANT_POLL) != 1) begin
          fail("poll of the visit lost or doubled");
        end
        if (count_grants(report_llid, 8'd1, mark, 1'b0, GRANT_DYNAMIC) != 1) begin
          fail("REPORT grant lost or doubled");
        end
        previous = -1;
        for (int i = 0; i < fill; i++) begin
          int position;
          position = find_grant(llid_t'(100 + i), 8'd1, mark, GRANT_DYNAMIC);
          if (count_grants(llid_t'(100 + i), 8'd1, mark, 1'b0, GRANT_DYNAMIC) != 1) begin
            fail($sformatf("held grant of LLID %0d lost or doubled", 100 + i));
          end else if (position <= previous) begin
            fail($sformatf("held grant of LLID %0d out of order", 100 + i));
          end
          previous = position;
        end
        foreach (queue[i]) complete_all(llid_t'(queue[i]));
        run(SETTLE_CYCLES);
      end
    end

    note($sformatf("sweep visit with the queue held at fills:%s", visited_held));
    note($sformatf("REPORT issued with the queue held at fills:%s", issued_early));
    if (held_back != 0) begin
      note($sformatf("REPORT held back in %0d of %0d runs", held_back, 4 * FILLERS));
    end
    end_case();
  endtask

  function automatic int unsigned count_since(cycle_t mark);
    int unsigned count;
    count = 0;
    foreach (grants[i]) if (grants[i].cycle > mark) count++;
    return count;
  endfunction

  // Counterexample 7. Two neighbours in sweep order come due together. Only
  // one poll may be in the path, so no sweep visit may fall between a poll's
  // visit and the timeline taking that poll.
  task automatic case_single_poll();
    llid_t first;
    llid_t second;
    epoch_t current;
    int unsigned holds[4];
    int unsigned queue[$];
    first  = 8'd60;
    second = 8'd61;
    holds  = '{0, 3, 40, 300};
    start_case("dba_single_poll_in_path");
    queue = '{60, 61};
    bring_up(queue);
    manual[first] = 1'b1;
    manual[second] = 1'b1;
    current = 8'd1;
    foreach (holds[h]) begin
      cycle_t mark;
      int unsigned waited;
      int index;
      wait_sweep_away(first);
      deregister(first, current + 1'b1);
      deregister(second, current + 1'b1);
      activate(first, current + 8'd2);
      activate(second, current + 8'd2);
      current = current + 8'd2;
      wait_controls();
      run(8);
      lookups.delete();
      mark = cycle;
      grant_ready = holds[h] == 0;

      // Hold the first poll at the output
      if (holds[h] != 0) begin
        waited = 0;
        while (!grant_valid && waited < PASS_LIMIT) begin
          run(1);
          waited++;
        end
        run(holds[h]);
        grant_ready = 1'b1;
      end
      wait_grant(first, current, GRANT_POLL, mark, PASS_LIMIT, "first neighbour", index);
      wait_grant(second, current, GRANT_POLL, mark, PASS_LIMIT, "second neighbour", index);
      run(SETTLE_CYCLES);
      if (count_since(mark) != 2) begin
        fail($sformatf("%0d grants for two due LLIDs", count_since(mark)));
      end

      // One sweep operation at a time
      for (int i = 1; i < lookups.size(); i++) begin
        if (lookups[i].cycle - lookups[i-1].cycle <= cycle_t'(WRITE_AGE)) begin
          fail($sformatf(
               "sweep visits of LLIDs %0d and %0d %0d cycles apart",
               lookups[i-1].llid,
               lookups[i].llid,
               lookups[i].cycle - lookups[i-1].cycle
               ));
          break;
        end
      end

      // No visit while a poll is in the path
      foreach (grants[g]) begin
        cycle_t issued;
        cycle_t next_visit;
        if (grants[g].cycle <= mark) continue;
        issued = 0;
        next_visit = 0;
        foreach (lookups[i]) begin
          if (lookups[i].llid == grants[g].grant.llid && lookups[i].cycle < grants[g].cycle) begin
            issued = lookups[i].cycle;
          end
        end
        foreach (lookups[i]) begin
          if (next_visit == 0 && lookups[i].cycle > issued) next_visit = lookups[i].cycle;
        end
        note($sformatf(
             "hold %0d: poll of LLID %0d visited, taken %0d cycles later, next visit after %0d",
             holds[h],
             grants[g].grant.llid,
             grants[g].cycle - issued,
             next_visit - issued
             ));
        foreach (lookups[i]) begin
          if (lookups[i].cycle > issued && lookups[i].cycle < grants[g].cycle) begin
            fail($sformatf(
                 "visit of LLID %0d while the poll of LLID %0d was in the path (hold %0d)",
                 lookups[i].llid,
                 grants[g].grant.llid,
                 holds[h]
                 ));
            break;
          end
        end
      end
      complete_all(first);
      complete_all(second);
      run(SETTLE_CYCLES);
    end
    end_case();
  endtask

  // Set up one operation on an active idle LLID and return its look-up
  task automatic start_operation(llid_t llid, int variant, inout epoch_t current,
                                 output cycle_t visit, output bit seen);
    if (variant == 0) begin
      wait_sweep_away(llid);
      deregister(llid, current + 1'b1);
      activate(llid, current + 8'd2);
      current = current + 8'd2;
      wait_controls();
      run(8);
    end else begin
      send_report(report_for(llid, current));
    end
    wait_lookup(llid, PASS_LIMIT, visit, seen);
    if (!seen) fail("no look-up of the LLID");
  endtask

  // The new registration's poll must stay in service until its own completion
  task automatic check_new_registration(llid_t llid, epoch_t current, cycle_t mark);
    report_t pending;
    cycle_t held;
    int index;
    pending = report_for(llid, current);
    send_report(pending);
    held = cycle;
    run(SETTLE_CYCLES);
    if (count_grants(llid, current, mark, 1'b0, GRANT_DYNAMIC) != 0) begin
      fail("REPORT sized while the new registration's poll was in service");
    end
    void'(complete_first(llid, BURST_ON_TIME));
    wait_grant(llid, current, GRANT_DYNAMIC, held, 100, "pending REPORT", index);
    run(4);
    complete_all(llid);
    run(SETTLE_CYCLES);
  endtask

  // Counterexample 8. Deregistration and activation back to back while an
  // operation of the LLID is in flight, and reuse of the retired epoch value
  // once the DBA has taken the deregistration. An old grant is allowed here
  // unless the epoch was retired before the decision, because the write
  // cycle itself is covered by counterexample 4.
  task automatic case_reregistration();
    llid_t llid;
    epoch_t current;
    epoch_t old;
    int unsigned queue[$];
    llid = 8'd80;
    start_case("dba_back_to_back_reregistration");
    queue = '{80};
    bring_up(queue);
    manual[llid] = 1'b1;
    current = 8'd1;

    // Back to back, new epoch
    for (int variant = 0; variant < 2; variant++) begin
      for (int offset = 0; offset < 10; offset++) begin
        cycle_t visit;
        cycle_t mark;
        bit seen;
        int index;
        int unsigned old_grants;
        start_operation(llid, variant, current, visit, seen);
        if (!seen) continue;
        run(offset);
        deregister(llid, current + 1'b1);
        run(1);
        old = current;
        current = current + 8'd2;
        activate(llid, current);
        mark = cycle;
        wait_grant(llid, current, GRANT_POLL, mark, PASS_LIMIT + 200, "new registration", index);
        run(SETTLE_CYCLES);
        old_grants = count_grants(llid, old, visit, 1'b1, GRANT_DYNAMIC);
        if (old_grants > 1) fail($sformatf("%0d grants from one operation", old_grants));
        if (offset < TABLE_READ_LATENCY && old_grants != 0) begin
          fail($sformatf(
               "grant pushed for epoch %0d retired in cycle %0d after the look-up", old, offset + 1
               ));
        end
        if (count_grants(llid, current, mark, 1'b0, GRANT_POLL) != 1) begin
          fail("new registration not polled exactly once");
        end

        // The old grant completes after the new poll went out
        for (int i = 0; i < placed.size(); i++) begin
          if (placed[i].grant.llid == llid && placed[i].grant.epoch == old) begin
            complete_placed(i, BURST_ON_TIME);
            break;
          end
        end
        run(8);
        check_new_registration(llid, current, mark);
      end
    end

    // Equal epoch value after the deregistration has been taken
    for (int variant = 0; variant < 2; variant++) begin
      for (int offset = 0; offset < 10; offset += 2) begin
        cycle_t visit;
        cycle_t mark;
        bit seen;
        int index;
        int unsigned old_grants;
        start_operation(llid, variant, current, visit, seen);
        if (!seen) continue;
        run(offset);
        deregister(llid, current + 1'b1);
        wait_controls();
        run(SETTLE_CYCLES);
        old_grants = count_grants(llid, current, visit, 1'b1, GRANT_DYNAMIC);
        if (old_grants > 1) fail($sformatf("%0d grants from one operation", old_grants));
        if (offset < TABLE_READ_LATENCY && old_grants != 0) begin
          fail($sformatf(
               "grant pushed for epoch %0d retired in cycle %0d after the look-up",
               current,
               offset + 1
               ));
        end

        // Same value again. The old grant's completion meets a context with
        // nothing in service and must be dropped.
        activate(llid, current);
        wait_controls();
        run(4);
        mark = cycle;
        for (int i = 0; i < placed.size(); i++) begin
          if (placed[i].grant.llid == llid) begin
            complete_placed(i, BURST_DROPPED);
            break;
          end
        end
        wait_grant(llid, current, GRANT_POLL, mark, PASS_LIMIT + 200, "reused epoch", index);
        run(SETTLE_CYCLES);
        if (count_grants(llid, current, mark, 1'b0, GRANT_POLL) != 1) begin
          fail("registration with the reused epoch not polled exactly once");
        end
        check_new_registration(llid, current, mark);
      end
    end
    end_case();
  endtask

  // The timeline takes nothing for 5,000 cycles while REPORTs for 200 LLIDs
  // and completions keep coming. Both inputs must keep up with the upstream,
  // and once grants flow again every LLID is granted its latest REPORT.
  task automatic case_output_held();
    int unsigned queue[$];
    int unsigned waited;
    int unsigned offered;
    int unsigned stalled;
    int unsigned owed;
    bit done;
    start_case("dba_output_held_full");
    for (int l = 0; l < HOLD_LLIDS; l++) queue.push_back(l);
    bring_up(queue);
    for (int l = 0; l < LLIDS; l++) manual[l] = 1'b1;

    // Grants in service before the hold
    for (int i = 0; i < HOLD_BUSY; i++) send_report(report_for(llid_t'(3 * i), 8'd1));
    wait_grants(HOLD_LLIDS + HOLD_BUSY, 4_000);
    if (grants.size() != HOLD_LLIDS + HOLD_BUSY) fail("grants before the hold missing");

    // Hold
    grant_ready = 1'b0;
    report_wait_max = 0;
    completion_wait_max = 0;
    offered = 0;
    stalled = 0;
    for (int t = 0; t < HOLD_CYCLES; t++) begin
      if (t % MPCPDU_SPACING == 0) begin
        if (report_queue.size() == 0) begin
          send_report(report_for(llid_t'(random_range(HOLD_LLIDS - 1)), 8'd1));
          offered++;
        end else begin
          stalled++;
        end
      end
      if (t % 40 == 20 && completion_queue.size() < 4) begin
        if (placed.size() != 0) begin
          complete_placed(random_range(placed.size() - 1), BURST_ON_TIME);
        end else begin
          completion_queue.push_back(stale_completion(llid_t'(random_range(HOLD_LLIDS - 1))));
          offer();
        end
      end
      run(1);
    end
    if (report_valid && int'(cycle - report_offered) > report_wait_max) begin
      report_wait_max = int'(cycle - report_offered);
    end
    if (completion_valid && int'(cycle - completion_offered) > completion_wait_max) begin
      completion_wait_max = int'(cycle - completion_offered);
    end
    note($sformatf(
         "hold: %0d REPORTs offered, %0d not offered because one was waiting", offered, stalled));
    note($sformatf(
         "hold: longest wait %0d cycles for a REPORT, %0d for a completion",
         report_wait_max,
         completion_wait_max
         ));
    if (report_wait_max > MPCPDU_SPACING || stalled != 0) begin
      fail($sformatf(
           "REPORT input held for %0d cycles while the output queue was full", report_wait_max));
    end
    if (completion_wait_max > MPCPDU_SPACING) begin
      fail($sformatf(
           "completion input held for %0d cycles while the output queue was full",
           completion_wait_max
           ));
    end

    // Release and drain
    grant_ready = 1'b1;
    automatic_completions(20, 60);
    waited = 0;
    done   = 1'b0;
    while (!done && waited < HOLD_DRAIN_LIMIT) begin
      run(1);
      waited++;
      if (waited % 64 == 0) begin
        done = report_queue.size() == 0 && completion_queue.size() == 0 && placed.size() == 0;
        for (int l = 0; l < HOLD_LLIDS; l++) begin
          if (next_report[l] != reports_of[l].size()) done = 1'b0;
        end
      end
    end
    owed = 0;
    for (int l = 0; l < HOLD_LLIDS; l++) begin
      if (next_report[l] != reports_of[l].size()) begin
        if (owed < 4) note($sformatf("LLID %0d not granted its latest REPORT", l));
        owed++;
      end
    end
    if (owed != 0) fail($sformatf("%0d LLIDs never granted their latest REPORT", owed));
    note($sformatf("drained in %0d cycles", waited));
    end_case();
  endtask

  // Scheduler stopped with grants in service. REPORTs in the stop are
  // discarded, and after the restart the sweep polls every active idle LLID
  // within one pass.
  task automatic case_restart();
    int unsigned queue[$];
    int unsigned waited;
    int unsigned at_stop;
    int unsigned missing;
    int unsigned late;
    cycle_t restart;
    bit done;
    start_case("dba_restart_polls");
    for (int i = 0; i < RESTART_LLIDS; i++) queue.push_back(3 + 5 * i);
    bring_up(queue);
    for (int l = 0; l < LLIDS; l++) manual[l] = 1'b1;
    for (int i = 0; i < RESTART_BUSY; i++) send_report(report_for(llid_t'(queue[i]), 8'd1));
    wait_grants(RESTART_LLIDS + RESTART_BUSY, 2_000);
    if (grants.size() != RESTART_LLIDS + RESTART_BUSY) fail("grants before the stop missing");
    run(SETTLE_CYCLES);

    // Stop
    cfg.sched_enable = 1'b0;
    at_stop = grants.size();
    report_wait_max = 0;
    for (int t = 0; t < STOP_CYCLES; t++) begin
      if (t % MPCPDU_SPACING == 0 && report_queue.size() == 0) begin
        send_report(report_for(llid_t'(queue[random_range(RESTART_LLIDS-1)]), 8'd1));
      end
      if (t % 60 == 30 && placed.size() != 0) complete_placed(0, BURST_ON_TIME);
      run(1);
    end
    waited = 0;
    while ((placed.size() != 0 || completion_queue.size() != 0 || report_queue.size() != 0) &&
           waited < 2_000) begin
      if (placed.size() != 0 && completion_queue.size() == 0) complete_placed(0, BURST_ON_TIME);
      run(1);
      waited++;
    end
    run(SETTLE_CYCLES);
    note($sformatf(
         "stop: %0d REPORTs discarded, longest REPORT wait %0d cycles",
         discarded_reports,
         report_wait_max
         ));
    if (grants.size() != at_stop) fail("grant while the scheduler was stopped");
    if (completion_queue.size() != 0 || placed.size() != 0) begin
      fail("completions not taken while the scheduler was stopped");
    end

    // Restart with no other traffic, so every look-up is a sweep visit
    lookups.delete();
    restart = cycle;
    cfg.sched_enable = 1'b1;
    waited = 0;
    done = 1'b0;
    while (!done && waited < 3 * PASS_LIMIT) begin
      run(1);
      waited++;
      done = 1'b1;
      foreach (queue[i]) begin
        if (find_grant(llid_t'(queue[i]), 8'd1, restart, GRANT_POLL) < 0) done = 1'b0;
      end
    end
    run(SETTLE_CYCLES);
    missing = 0;
    late = 0;
    foreach (queue[i]) begin
      llid_t llid;
      int index;
      llid  = llid_t'(queue[i]);
      index = find_grant(llid, 8'd1, restart, GRANT_POLL);
      if (index < 0) begin
        if (missing < 4) note($sformatf("LLID %0d not polled after the restart", llid));
        missing++;
      end else begin
        int unsigned visits;
        visits = 0;
        foreach (lookups[v]) if (lookups[v].cycle < grants[index].cycle) visits++;
        if (visits > LLIDS) late++;
      end
      if (count_grants(llid, 8'd1, restart, 1'b0, GRANT_DYNAMIC) != 0) begin
        fail($sformatf("LLID %0d granted a REPORT discarded in the stop", llid));
      end
    end
    note($sformatf(
         "restart: %0d visits, %0d of %0d LLIDs polled",
         lookups.size(),
         RESTART_LLIDS - missing,
         RESTART_LLIDS
         ));
    if (missing != 0) begin
      fail($sformatf("%0d active idle LLIDs not polled after the restart", missing));
    end
    if (late != 0) fail($sformatf("%0d LLIDs polled only after a full sweep pass", late));
    end_case();
  endtask

  // Service levels

  function automatic void set_service(llid_t llid, sla_class_e sla_class, logic [15:0] window,
                                      logic [23:0] cir_rate, logic [19:0] cir_depth,
                                      logic [23:0] pir_rate, logic [19:0] pir_depth,
                                      logic [15:0] excess_cap);
    set_llid(llid, 8'h00);
    sla_table[llid].sla_class = sla_class;
    sla_table[llid].max_window = window;
    sla_table[llid].cir_rate = cir_rate;
    sla_table[llid].cir_depth = cir_depth;
    sla_table[llid].pir_rate = pir_rate;
    sla_table[llid].pir_depth = pir_depth;
    sla_table[llid].excess_cap = excess_cap;
  endfunction

  function automatic mo_dba_pkg::context_t context_of(llid_t llid);
    return u_dut.u_ram.g_array.mem_q[llid];
  endfunction

  function automatic logic [23:0] pool_now();
    return u_dut.u_pool.pool_q;
  endfunction

  function automatic report_t report_of(llid_t llid, epoch_t value, qlen_t length);
    report_t result;
    result = '0;
    result.llid = llid;
    result.epoch = value;
    result.lengths[0] = length;
    result.bitmap = 8'h01;
    return result;
  endfunction

  function automatic bit in_service(llid_t llid);
    foreach (live[i]) if (live[i].llid == llid) return 1'b1;
    return 1'b0;
  endfunction

  // Last look-up of an LLID up to now, which is its last refill
  function automatic tq_t last_refill_of(llid_t llid);
    for (int i = lookups.size() - 1; i >= 0; i--) begin
      if (lookups[i].llid == llid) return lookups[i].now_tq;
    end
    return '0;
  endfunction

  // Time of the REPORT operation that sized the last grant of an LLID, the
  // first look-up after the REPORT was taken
  function automatic tq_t report_operation_of(llid_t llid);
    cycle_t taken;
    taken = reports_of[llid][$].cycle;
    foreach (lookups[i]) begin
      if (lookups[i].llid == llid && lookups[i].cycle > taken) return lookups[i].now_tq;
    end
    return '0;
  endfunction

  function automatic void pulse_boundary();
    boundary = 1'b1;
  endfunction

  task automatic wait_quiet(llid_t llid);
    int unsigned waited;
    waited = 0;
    while (report_queue.size() != 0 || refund_queue.size() != 0 || completion_queue.size() != 0 ||
           in_service(llid)) begin
      run(1);
      if (++waited > PASS_LIMIT) begin
        fail($sformatf("LLID %0d did not go quiet", llid));
        return;
      end
    end
    run(20);
  endtask

  // One REPORT of Q bytes on an idle LLID, its grant's size, and the grant
  // completed
  task automatic size_of(llid_t llid, qlen_t length, output int total);
    cycle_t mark;
    int index;
    mark = cycle;
    send_report(report_of(llid, 8'd1, length));
    wait_grant(llid, 8'd1, GRANT_DYNAMIC, mark, 200, "sizing", index);
    total = (index < 0) ? -1 : int'(grants[index].grant.total_bytes);
    wait_quiet(llid);
  endtask

  task automatic refund_of(llid_t llid, epoch_t value, bytes_t bytes);
    refund_queue.push_back('{llid: llid, epoch: value, bytes: bytes});
    offer();
    wait_quiet(llid);
  endtask

  function automatic void expect_size(string what, int got, int expected);
    if (got != expected) fail($sformatf("%s: grant of %0d bytes, expected %0d", what, got, expected));
  endfunction

  function automatic void expect_tokens(string what, llid_t llid, longint unsigned cir,
                                        longint unsigned pir);
    mo_dba_pkg::context_t word;
    word = context_of(llid);
    if (longint'(word.cir_tokens) != cir || longint'(word.pir_tokens) != pir) begin
      fail($sformatf("%s: LLID %0d holds %0d/%0d token units, expected %0d/%0d", what, llid,
                     word.cir_tokens, word.pir_tokens, cir, pir));
    end
  endfunction

  function automatic void expect_pool(string what, longint unsigned expected);
    if (longint'(pool_now()) != expected) begin
      fail($sformatf("%s: pool holds %0d bytes, expected %0d", what, pool_now(), expected));
    end
  endfunction

  // A grant empties most of the committed bucket just before the MPCP clock
  // wraps, and the refill after the wrap covers the time across it
  task automatic case_refill_wrap();
    llid_t llid;
    int unsigned queue[$];
    int total;
    tq_t sized_at;
    tq_t refilled_at;
    longint unsigned elapsed;
    longint unsigned expected;
    localparam logic [23:0] RATE = 24'd1311;
    localparam logic [19:0] DEPTH = 20'd1_000_000;
    llid = 8'd50;
    start_case("dba_refill_clock_wrap");
    set_service(llid, CLASS_ASSURED, WINDOW, RATE, DEPTH, LINE_RATE, DEEP, 16'd0);
    queue = '{50};
    bring_up(queue);
    now.tq = 32'hFFFF_FE00;
    run(2);
    size_of(llid, 16'd60_000, total);
    expect_size("full bucket", total, 60_000);
    sized_at = report_operation_of(llid);
    while (now.tq < 32'h0000_0100 || now.tq > 32'h8000_0000) run(1);
    refund_of(llid, 8'd1, '0);
    refilled_at = last_refill_of(llid);
    elapsed = longint'(tq_t'(refilled_at - sized_at));
    expected = (longint'(DEPTH - 20'd60_000) << 16) + elapsed * longint'(RATE);
    note($sformatf("sized at TQ 0x%08h, refilled at 0x%08h, %0d TQ later", sized_at, refilled_at,
                   elapsed));
    if (refilled_at >= sized_at) fail("the refill did not fall after the clock wrap");
    expect_tokens("after the wrap", llid, expected, longint'(DEEP) << 16);
    if (context_of(llid).last_refill != refilled_at[21:0]) fail("last refill time wrong");
    end_case();
  endtask

  // Refill at line rate stops at the depth, and a grant never exceeds it
  task automatic case_depth_clamp();
    llid_t llid;
    int unsigned queue[$];
    int total;
    tq_t sized_at;
    longint unsigned elapsed;
    localparam logic [19:0] DEPTH = 20'd5_000;
    llid = 8'd51;
    start_case("dba_bucket_depth_clamp");
    set_service(llid, CLASS_ASSURED, WINDOW, LINE_RATE, DEPTH, LINE_RATE, DEEP, 16'd0);
    queue = '{51};
    bring_up(queue);
    size_of(llid, 16'd60_000, total);
    expect_size("bucket at its depth", total, 5_000);
    sized_at = report_operation_of(llid);
    refund_of(llid, 8'd1, '0);
    elapsed = longint'(tq_t'(last_refill_of(llid) - sized_at));
    if (elapsed * 20 < 5_000) begin
      expect_tokens("part refilled", llid, elapsed * longint'(LINE_RATE), longint'(DEEP) << 16);
    end
    run(2_000);
    refund_of(llid, 8'd1, '0);
    expect_tokens("clamped", llid, longint'(DEPTH) << 16, longint'(DEEP) << 16);
    size_of(llid, 16'd60_000, total);
    expect_size("clamped bucket", total, 5_000);
    end_case();
  endtask

  // Refunds go to the committed bucket of an assured LLID and to both of a
  // best-effort one, clamped at the depths, and only for the current epoch
  task automatic case_refund_clamp();
    llid_t assured;
    llid_t best;
    int unsigned queue[$];
    int total;
    localparam logic [19:0] COMMITTED = 20'd10_000;
    localparam logic [19:0] PEAK = 20'd30_000;
    assured = 8'd52;
    best = 8'd53;
    start_case("dba_refund_clamp");
    set_service(assured, CLASS_ASSURED, WINDOW, '0, COMMITTED, '0, PEAK, 16'd0);
    set_service(best, CLASS_BEST_EFFORT, WINDOW, '0, COMMITTED, '0, PEAK, 16'd0);
    queue = '{52, 53};
    bring_up(queue);
    size_of(assured, 16'd8_000, total);
    expect_size("assured", total, 8_000);
    size_of(best, 16'd8_000, total);
    expect_size("best effort", total, 8_000);
    expect_tokens("assured after its grant", assured, 64'd2_000 << 16, longint'(PEAK) << 16);
    expect_tokens("best effort after its grant", best, 64'd2_000 << 16, 64'd22_000 << 16);
    refund_of(assured, 8'd1, 20'd3_000);
    refund_of(best, 8'd1, 20'd3_000);
    expect_tokens("assured refunded", assured, 64'd5_000 << 16, longint'(PEAK) << 16);
    expect_tokens("best effort refunded", best, 64'd5_000 << 16, 64'd25_000 << 16);
    refund_of(assured, 8'd1, 20'd20_000);
    refund_of(best, 8'd1, 20'd20_000);
    expect_tokens("assured clamped", assured, longint'(COMMITTED) << 16, longint'(PEAK) << 16);
    expect_tokens("best effort clamped", best, longint'(COMMITTED) << 16, longint'(PEAK) << 16);
    size_of(best, 16'd4_000, total);
    refund_of(best, 8'd0, 20'd1_000);
    expect_tokens("refund of an old epoch", best, 64'd6_000 << 16, 64'd26_000 << 16);
    end_case();
  endtask

  // A grant below min(Q, min_grant_bytes) becomes a REPORT-only grant that
  // takes no tokens. Refunds set the committed bucket exactly here.
  task automatic case_minimum_grant();
    llid_t llid;
    int unsigned queue[$];
    int total;
    llid = 8'd54;
    start_case("dba_minimum_grant");
    set_service(llid, CLASS_ASSURED, WINDOW, '0, 20'd100_000, '0, DEEP, 16'd0);
    queue = '{54};
    bring_up(queue);
    size_of(llid, 16'd65_000, total);
    expect_size("first", total, 65_000);
    size_of(llid, 16'd65_000, total);
    expect_size("rest of the bucket", total, 35_000);
    refund_of(llid, 8'd1, 20'd300);
    size_of(llid, 16'd500, total);
    expect_size("300 tokens for a 500-byte request", total, 0);
    expect_tokens("after a REPORT-only grant", llid, 64'd300 << 16, longint'(DEEP) << 16);
    refund_of(llid, 8'd1, 20'd200);
    size_of(llid, 16'd500, total);
    expect_size("500 tokens for a 500-byte request", total, 500);
    refund_of(llid, 8'd1, 20'd1_621);
    size_of(llid, 16'd5_000, total);
    expect_size("one byte short of the minimum", total, 0);
    refund_of(llid, 8'd1, 20'd1);
    size_of(llid, 16'd5_000, total);
    expect_size("the minimum grant", total, 1_622);
    expect_tokens("emptied", llid, 64'd0, longint'(DEEP) << 16);
    end_case();
  endtask

  // Best effort takes what its committed bucket holds, then up to excess_cap
  // from the pool, within its window and its peak bucket
  task automatic case_best_effort();
    llid_t giver;
    llid_t wide;
    llid_t narrow;
    int unsigned queue[$];
    int total;
    giver = 8'd55;
    wide = 8'd56;
    narrow = 8'd57;
    start_case("dba_best_effort_excess");
    set_service(giver, CLASS_ASSURED, WINDOW, LINE_RATE, DEEP, LINE_RATE, DEEP, 16'd0);
    set_service(wide, CLASS_BEST_EFFORT, WINDOW, '0, 20'd2_000, '0, 20'd50_000, 16'd10_000);
    set_service(narrow, CLASS_BEST_EFFORT, WINDOW, '0, 20'd2_000, '0, 20'd5_000, 16'd10_000);
    queue = '{55, 56, 57};
    bring_up(queue);
    pulse_boundary();
    run(2);
    expect_pool("after a boundary", 0);
    size_of(giver, 16'd1_000, total);
    expect_size("giver", total, 1_000);
    expect_pool("after the giver", 64_000);
    size_of(wide, 16'd30_000, total);
    expect_size("capped by excess_cap", total, 12_000);
    expect_pool("after the capped draw", 89_000);
    expect_tokens("wide after its grant", wide, 64'd0, 64'd38_000 << 16);
    size_of(narrow, 16'd30_000, total);
    expect_size("capped by the peak bucket", total, 5_000);
    expect_pool("after the peak-limited draw", 121_000);
    size_of(wide, WINDOW, total);
    expect_size("pool part only", total, 10_000);
    expect_pool("after a full-window request", 111_000);
    pulse_boundary();
    run(2);
    size_of(wide, WINDOW, total);
    expect_size("empty pool", total, 0);
    expect_tokens("after the REPORT-only grant", wide, 64'd0, 64'd28_000 << 16);
    size_of(giver, 16'd63_000, total);
    expect_pool("after a small gift", 2_000);
    size_of(wide, WINDOW, total);
    expect_size("capped by the pool", total, 2_000);
    expect_pool("drawn empty", 0);
    end_case();
  endtask

  // Gifts of 65,534 bytes fill the pool to its ceiling, and a boundary
  // empties it
  task automatic case_pool_saturation();
    int unsigned queue[$];
    int unsigned waited;
    cycle_t mark;
    int unsigned sized;
    localparam int unsigned GIVERS = 20;
    localparam int unsigned GIFTS = 270;
    start_case("dba_pool_saturation");
    for (int i = 0; i < GIVERS; i++) begin
      set_service(llid_t'(60 + i), CLASS_ASSURED, 16'hFFFF, LINE_RATE, DEEP, LINE_RATE, DEEP, '0);
      queue.push_back(60 + i);
    end
    bring_up(queue);
    mark = cycle;
    for (int gift = 0; gift < GIFTS; gift++) begin
      send_report(report_of(llid_t'(60 + gift % GIVERS), 8'd1, 16'd1));
      run(MPCPDU_SPACING);
    end
    for (waited = 0; waited < 2_000 && (report_queue.size() != 0 || live.size() != 0); waited++) begin
      run(1);
    end
    sized = 0;
    foreach (grants[i]) if (grants[i].cycle > mark && grants[i].grant.kind == GRANT_DYNAMIC) sized++;
    note($sformatf("%0d grants of one byte, each leaving 65,534 bytes of window", sized));
    if (sized < 257) fail("too few gifts to fill the pool");
    expect_pool("saturated", longint'(POOL_FULL));
    pulse_boundary();
    run(2);
    expect_pool("after the boundary", 0);
    end_case();
  endtask

  // A fixed LLID is polled only while the calendar has no entry for it, and
  // its REPORTs size nothing
  task automatic case_fixed_class();
    llid_t listed;
    llid_t unlisted;
    cycle_t mark;
    int index;
    listed = 8'd90;
    unlisted = 8'd91;
    start_case("dba_fixed_class");
    foreach (manual[l]) manual[l] = 1'b0;
    set_service(listed, CLASS_FIXED, WINDOW, LINE_RATE, DEEP, LINE_RATE, DEEP, '0);
    set_service(unlisted, CLASS_FIXED, WINDOW, LINE_RATE, DEEP, LINE_RATE, DEEP, '0);
    llid_table[listed].poll_interval = 16'd2;
    llid_table[unlisted].poll_interval = 16'd2;
    cal_count_table[listed] = 6'd3;
    mark = cycle;
    activate(listed, 8'd1);
    activate(unlisted, 8'd1);
    wait_controls();
    run(4 * PASS_LIMIT);
    if (count_grants(listed, 8'd1, mark, 1'b1, GRANT_POLL) != 0) begin
      fail("fixed LLID with calendar entries granted");
    end
    if (count_grants(unlisted, 8'd1, mark, 1'b0, GRANT_POLL) < 2) begin
      fail("fixed LLID without calendar entries not polled at its interval");
    end
    note($sformatf("%0d polls without calendar entries, %0d with", count_grants(unlisted, 8'd1,
                   mark, 1'b0, GRANT_POLL), count_grants(listed, 8'd1, mark, 1'b0, GRANT_POLL)));
    mark = cycle;
    send_report(report_of(listed, 8'd1, 16'd3_000));
    run(MPCPDU_SPACING);
    send_report(report_of(unlisted, 8'd1, 16'd3_000));
    run(SETTLE_CYCLES);
    if (count_grants(listed, 8'd1, mark, 1'b0, GRANT_DYNAMIC) != 0 ||
        count_grants(unlisted, 8'd1, mark, 1'b0, GRANT_DYNAMIC) != 0) begin
      fail("REPORT of a fixed LLID sized a grant");
    end
    if (reports_of[listed].size() == 0) fail("REPORT of a fixed LLID not taken");
    cal_count_table[listed] = '0;
    mark = cycle;
    wait_grant(listed, 8'd1, GRANT_POLL, mark, 2 * PASS_LIMIT, "calendar emptied", index);
    end_case();
  endtask

  initial begin
    int unsigned seed;
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("FAIL %s: watchdog in %s", name, case_name);
        $fatal(1, "watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "dba_cases";
    if (!$value$plusargs("case=%s", only_case)) only_case = "";
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    cycle = 0;
    first_failure = "";
    clear_state();
    run(2);

    if (selected("dba_deregister_during_sweep")) case_deregister_in_flight();
    if (selected("dba_odd_cycle_issue")) case_odd_cycle_issue();
    if (selected("dba_output_credit")) case_output_credit();
    if (selected("dba_single_poll_in_path")) case_single_poll();
    if (selected("dba_back_to_back_reregistration")) case_reregistration();
    if (selected("dba_output_held_full")) case_output_held();
    if (selected("dba_restart_polls")) case_restart();
    if (selected("dba_refill_clock_wrap")) case_refill_wrap();
    if (selected("dba_bucket_depth_clamp")) case_depth_clamp();
    if (selected("dba_refund_clamp")) case_refund_clamp();
    if (selected("dba_minimum_grant")) case_minimum_grant();
    if (selected("dba_best_effort_excess")) case_best_effort();
    if (selected("dba_pool_saturation")) case_pool_saturation();
    if (selected("dba_fixed_class")) case_fixed_class();

    foreach (results[i]) $display("  %s", results[i]);
    if (results.size() == 0) begin
      $display("FAIL %s: no case named %s", name, only_case);
    end else if (first_failure != "") begin
      $display("FAIL %s: %s", name, first_failure);
    end else begin
      $display("PASS %s", name);
    end
    $finish;
  end

endmodule
