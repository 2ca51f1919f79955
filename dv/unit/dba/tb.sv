// Unit test of mo_dba against a model of the DBA rules
// The testbench keeps its models in blocking variables of clocked processes
// and sizes values loosely, so these rules are off here
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
module tb_dba;

  `include "mo_tb_draws.svh"
  import mo_pkg::*;
  import mo_reg_pkg::*;

  localparam int unsigned LLIDS = MAX_LLIDS;
  localparam int unsigned SEED = 32'h5eed_00db;
  localparam int unsigned LATENCY_BUDGET = 16;
  localparam int unsigned WALK_BUDGET = LLIDS + 8;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned DRAIN_LIMIT = 40_000;
  localparam int unsigned THROUGHPUT_WINDOW = 2_000;
  localparam int unsigned CHURN_GAP = 60;
  localparam int unsigned OUTPUT_DEPTH = 8;
  localparam int unsigned MPCPDU_GAP = 16;
  localparam int unsigned STALL_CYCLES = 8_000;
  localparam int unsigned REPORT_WAIT_BOUND = 26;
  localparam int unsigned COMPLETION_WAIT_BOUND = 112;
  localparam int unsigned RESTART_LLIDS = 12;
  localparam int unsigned VISIT_BOUND = 16;
  localparam int unsigned SPLIT_CYCLES = 1;
  localparam int unsigned DECIDE_AGE = TABLE_READ_LATENCY + 2;
  localparam longint unsigned POOL_MAX = 64'hFF_FFFF;
  localparam int unsigned STALL_SHARE = 30;
  localparam int unsigned STALL_SPAN_MIN = 300;
  localparam int unsigned STALL_SPAN_MAX = 2_000;

  typedef enum int {
    KIND_ACTIVATE,
    KIND_DEREGISTER,
    KIND_REPORT,
    KIND_COMPLETION,
    KIND_REFUND,
    KIND_ISSUE,
    KIND_SWEEP
  } kind_e;

  // A request the DUT took and has not issued yet
  typedef struct {
    kind_e           kind;
    llid_t           llid;
    epoch_t          epoch;
    tag_t            tag;
    qlens_t          lengths;
    bytes_t          bytes;
    longint unsigned accept_cycle;
  } request_t;

  // An issued operation, with what the testbench showed the DUT for it
  typedef struct {
    request_t        request;
    bit              restart;
    longint unsigned issue_cycle;
    time_t           now;
    sla_entry_t      sla;
    llid_entry_t     entry;
    cal_count_t      cal_count;
  } operation_t;

  typedef struct {
    bit          active;
    epoch_t      epoch;
    bit          in_service;
    tag_t        tag;
    bit          pending_valid;
    qlens_t      pending;
    bit          poll_due;
    logic [15:0] last_grant;
    logic [35:0] cir;
    logic [35:0] pir;
    logic [21:0] last_refill;
  } model_context_t;

  // A grant the timeline took, waiting for its burst
  typedef struct {
    grant_req_t      grant;
    longint unsigned due;
    bit              moved;
  } placed_t;

  typedef struct {
    llid_t  llid;
    epoch_t epoch;
    tag_t   tag;
  } live_t;

  typedef enum int {
    ACTION_ACTIVATE,
    ACTION_DEREGISTER
  } action_e;

  typedef struct {
    action_e action;
    llid_t   llid;
  } action_t;

  // DUT
  logic                    clk = 1'b0;
  logic                    rst_n;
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
  logic        [LLIDS-1:0] active;
  epoch_t      [LLIDS-1:0] epoch;
  logic                    table_req;
  llid_t                   table_llid;
  sla_entry_t              table_sla;
  llid_entry_t             table_entry;
  cal_count_t              table_cal_count;
  logic                    boundary;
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
  longint unsigned cycle;

  function automatic void fail(string reason);
    $display("FAIL %s: cycle %0d: %s", name, cycle, reason);
    $fatal(1, reason);
  endfunction

  // Tables
  sla_entry_t sla_table[LLIDS];
  llid_entry_t llid_table[LLIDS];
  cal_count_t cal_count_table[LLIDS];

  // Registration, driving active and epoch
  action_t actions[$];
  longint unsigned last_churn[LLIDS];

  // Sources, each a queue the driver offers from
  llid_ctrl_t control_queue[$];
  report_t report_queue[$];
  completion_t completion_queue[$];
  refund_t refund_queue[$];
  int unsigned control_rate;
  int unsigned report_rate;
  int unsigned completion_rate;
  int unsigned refund_rate;
  int unsigned grant_ready_rate;
  longint unsigned report_since;

  // Taken by the DUT, not yet issued, one queue per source
  request_t waiting_control[$];
  request_t waiting_report[$];
  request_t waiting_completion[$];
  request_t waiting_refund[$];

  // Model
  model_context_t model[LLIDS];
  longint unsigned pool;
  int unsigned boundary_gap;
  longint unsigned next_boundary;
  operation_t flight[$];
  grant_req_t expected_grants[$];
  stat_event_t expected_stats[$];
  int unsigned sweep_pointer;
  longint unsigned last_sweep_issue;
  bit sweep_seen;
  int unsigned polls_outstanding;
  longint unsigned last_issue;
  bit issue_seen;

  // The last grant decided, checked against registration in its write cycle
  bit write_pending;
  longint unsigned write_cycle;
  llid_t write_llid;
  model_context_t write_ungranted;
  longint unsigned write_pool_before;
  grant_kind_e write_kind;
  operation_t write_operation;

  // Credits of withdrawn grants, held until the split output drops them
  longint unsigned withdrawn_release[$];

  // LLIDs whose request waits for an output credit, as the DUT's finder sees
  // them, and the restart pass of the sweep
  bit marked[LLIDS];
  bit marked_seen[LLIDS];
  int unsigned finder_start;
  bit spare_credit_seen;
  bit enabled_before;
  bit started;
  int unsigned restart_left;

  // Timeline and burst monitor
  placed_t placed[$];
  live_t live[$];
  bit auto_complete;
  int unsigned complete_min;
  int unsigned complete_max;
  int unsigned move_rate;
  int unsigned burst_report_rate;
  int unsigned second_report_rate;
  tag_t last_tag_out[LLIDS];
  epoch_t last_tag_epoch[LLIDS];

  // REPORTs that must still be served
  bit owed_valid[LLIDS];
  epoch_t owed_epoch[LLIDS];
  qlens_t owed_lengths[LLIDS];

  // Random traffic
  bit traffic_on;
  int unsigned hot[$];
  int unsigned new_report_rate;
  int unsigned churn_rate;
  int unsigned new_refund_rate;
  int unsigned stale_rate;
  int unsigned zero_report_rate;
  int unsigned max_length;
  tq_t jump_request;

  // White-box RAM port check
  bit reading[LLIDS];

  // Results
  int unsigned issued[7];
  int unsigned grants_dynamic;
  int unsigned grants_poll;
  int unsigned reports_sized;
  int unsigned reports_pending;
  int unsigned reports_replaced;
  int unsigned reports_dropped;
  int unsigned reports_zero;
  int unsigned pending_served;
  int unsigned grants_waited;
  int unsigned waiting_served;
  int unsigned waiting_replaced;
  int unsigned restart_polls;
  int unsigned report_wait;
  int unsigned completion_wait;
  int unsigned report_wait_max;
  int unsigned completion_wait_max;
  int unsigned completions_ignored;
  int unsigned refunds_clamped;
  int unsigned moves;
  int unsigned stale_epoch_blocked;
  int unsigned grants_withdrawn;
  int unsigned resets_in_traffic;
  int unsigned context_checks;
  int unsigned owed_served;
  int unsigned waits_behind_poll;
  int unsigned report_only_grants;
  int unsigned full_grants;
  int unsigned pool_draws;
  int unsigned pool_saturations;
  int unsigned pool_clears;
  int unsigned refills_clamped;
  int unsigned fixed_held_back;
  int unsigned peak_limited;
  int unsigned latency_idle_max;
  int unsigned latency_stall_max;
  int unsigned grant_count[LLIDS];
  int unsigned dynamic_count[LLIDS];
  tq_t poll_times[LLIDS][$];
  bit measuring;
  llid_t measure_llid;
  int unsigned measured_latency;
  int unsigned report_takes;
  int unsigned operations;
  longint unsigned init_cycles;
  longint unsigned reset_release;

  // Helpers

  function automatic longint unsigned cycles_of(time_t value);
    return longint'(value.tq) * 5 + longint'(value.phase);
  endfunction

  function automatic bytes_t sum_of(qlens_t lengths);
    bytes_t total;
    total = '0;
    for (int q = 0; q < NUM_QUEUES; q++) total += bytes_t'(lengths[q]);
    return total;
  endfunction

  // Strict-priority split, queue 0 first
  function automatic qlens_t split_of(qlens_t lengths, bytes_t total);
    qlens_t given;
    longint left;
    left = total;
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

  function automatic bit sizes(sla_entry_t sla, llid_entry_t entry);
    return entry.enable && sla.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT};
  endfunction

  function automatic bit polls(sla_entry_t sla, llid_entry_t entry, cal_count_t cal_count);
    return entry.enable && (sizes(sla, entry) || (sla.sla_class == CLASS_FIXED && cal_count == 0));
  endfunction

  function automatic longint unsigned smallest(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Lazy refill over the time since the last one, modulo 2^22 TQ
  function automatic void refill(ref model_context_t word, input operation_t operation);
    longint unsigned elapsed;
    longint unsigned cir_limit;
    longint unsigned pir_limit;
    longint unsigned cir_sum;
    longint unsigned pir_sum;
    if (!word.active) return;
    elapsed = longint'(22'(operation.now.tq[21:0] - word.last_refill));
    cir_limit = longint'(operation.sla.cir_depth) << 16;
    pir_limit = longint'(operation.sla.pir_depth) << 16;
    cir_sum = longint'(word.cir) + elapsed * longint'(operation.sla.cir_rate);
    pir_sum = longint'(word.pir) + elapsed * longint'(operation.sla.pir_rate);
    if (cir_sum > cir_limit && elapsed != 0) refills_clamped++;
    word.cir = 36'(smallest(cir_sum, cir_limit));
    word.pir = 36'(smallest(pir_sum, pir_limit));
    word.last_refill = operation.now.tq[21:0];
  endfunction

  function automatic logic [35:0] add_clamped(logic [35:0] tokens, bytes_t bytes,
                                              logic [19:0] depth);
    longint sum;
    longint limit;
    sum   = longint'(tokens) + (longint'(bytes) << 16);
    limit = longint'(depth) << 16;
    if (sum > limit) begin
      refunds_clamped++;
      return 36'(limit);
    end
    return 36'(sum);
  endfunction

  // A REPORT as the parser passes it: lengths only where the bitmap is set
  function automatic report_t random_report(llid_t llid, epoch_t report_epoch);
    report_t result;
    result.llid = llid;
    result.epoch = report_epoch;
    result.lengths = '0;
    if (random_range(99) < zero_report_rate) begin
      result.bitmap = (random_range(1) == 0) ? 8'hFF : 8'h00;
    end else begin
      result.bitmap = qmask_t'(random_range(1, 255));
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (result.bitmap[q] && random_range(5) != 0) begin
          result.lengths[q] = qlen_t'(random_range(max_length));
        end
      end
      if (sum_of(result.lengths) == '0) begin
        result.bitmap[0]  = 1'b1;
        result.lengths[0] = qlen_t'(random_range(1, max_length));
      end
    end
    return result;
  endfunction

  function automatic bit control_queued(llid_t llid);
    foreach (control_queue[i]) if (control_queue[i].llid == llid) return 1'b1;
    foreach (actions[i]) if (actions[i].llid == llid) return 1'b1;
    return 1'b0;
  endfunction

  // Model of the DBA rules

  function automatic void expect_grant(llid_t llid, grant_kind_e kind, qlens_t lengths,
                                       operation_t operation);
    grant_req_t expected;
    int unsigned polls_ahead;
    model_context_t word;
    word = model[llid];
    expected = '0;
    expected.kind = kind;
    expected.llid = llid;
    expected.epoch = word.epoch;
    expected.tag = word.tag + 1'b1;
    if (kind == GRANT_POLL) begin
      expected.force_report = 8'hFF;
      grants_poll++;
      poll_times[llid].push_back(operation.now.tq);
      polls_outstanding++;
      if (polls_outstanding > 1) fail("two polls in the path");
    end else begin
      bytes_t total;
      longint unsigned request;
      longint unsigned window;
      longint unsigned window_part;
      longint unsigned committed;
      longint unsigned peak;
      longint unsigned from_committed;
      longint unsigned from_pool;
      longint unsigned size;
      request = longint'(sum_of(lengths));
      window = longint'(operation.sla.max_window);
      window_part = smallest(request, window);
      committed = longint'(word.cir >> 16);
      peak = longint'(word.pir >> 16);
      write_pool_before = pool;
      if (operation.sla.sla_class == CLASS_ASSURED) begin
        from_committed = smallest(window_part, committed);
        from_pool = 0;
      end else begin
        from_committed = smallest(smallest(window_part, committed), peak);
        from_pool = smallest(smallest(window_part - from_committed, operation.sla.excess_cap),
                             smallest(pool, peak - from_committed));
        if (smallest(window_part, peak) < smallest(window_part, committed + longint'(
            operation.sla.excess_cap))) begin
          peak_limited++;
        end
      end
      size = from_committed + from_pool;
      if (size < smallest(request, longint'(cfg.min_grant_bytes))) begin
        report_only_grants++;
        total = '0;
      end else begin
        full_grants++;
        total = bytes_t'(size);
        word.cir = word.cir - 36'(from_committed << 16);
        if (operation.sla.sla_class == CLASS_BEST_EFFORT) begin
          word.pir = word.pir - 36'(size << 16);
          pool = pool - from_pool;
          if (from_pool != 0) pool_draws++;
        end
      end
      if (request < window) begin
        pool = pool + window - request;
        if (pool > POOL_MAX) begin
          pool = POOL_MAX;
          pool_saturations++;
        end
      end
      expected.total_bytes = total;
      expected.lengths = split_of(lengths, total);
      expected.bitmap = bitmap_of(expected.lengths);
      expected.force_report = (operation.entry.force_report != '0) ?
          operation.entry.force_report : 8'hFF;
      grants_dynamic++;
      polls_ahead = 0;
      foreach (expected_grants[i]) if (expected_grants[i].kind == GRANT_POLL) polls_ahead++;
      if (polls_ahead > 1) fail("REPORT-driven grant queued behind two polls");
      if (polls_ahead == 1) waits_behind_poll++;
    end
    if (!(active[llid] && epoch[llid] == word.epoch && word.active)) begin
      fail("model grant for a stale context");
    end
    write_pending = 1'b1;
    write_cycle = cycle + 1;
    write_llid = llid;
    write_ungranted = model[llid];
    write_kind = kind;
    write_operation = operation;
    expected_grants.push_back(expected);
    expected_stats.push_back(
      '{llid: llid, counter: STAT_GRANT_BYTES,
      amount: (expected.total_bytes > 20'hFFFF) ? 16'hFFFF : expected.total_bytes[15:0]});
    word.in_service = 1'b1;
    word.tag = word.tag + 1'b1;
    word.poll_due = 1'b0;
    word.last_grant = operation.now.tq[21:6];
    model[llid] = word;
  endfunction

  // A grant with no output credit stays as the pending request, with nothing
  // in service
  function automatic void keep_waiting(llid_t llid, qlens_t lengths);
    model[llid].pending_valid = 1'b1;
    model[llid].pending = lengths;
    grants_waited++;
  endfunction

  // In the write cycle the DBA looks at registration again. If the epoch has
  // gone, the grant is dropped at the split output and the context is written
  // as it was before the grant, so we take back everything the grant did. Its
  // credit only returns when the split lets it go.
  function automatic void check_write();
    if (!write_pending || write_cycle != cycle) return;
    write_pending = 1'b0;
    if (active[write_llid] && epoch[write_llid] == write_ungranted.epoch) return;

    void'(expected_grants.pop_back());
    void'(expected_stats.pop_back());
    withdrawn_release.push_back(cycle + SPLIT_CYCLES);
    model[write_llid] = write_ungranted;
    if (write_kind == GRANT_DYNAMIC) pool = write_pool_before;
    marked[write_llid] = write_ungranted.active && write_ungranted.pending_valid &&
        !write_ungranted.in_service;
    grants_withdrawn++;

    if (write_kind == GRANT_POLL) begin
      polls_outstanding--;
      grants_poll--;
      void'(poll_times[write_llid].pop_back());
      if (write_operation.restart) restart_polls--;
    end else begin
      grants_dynamic--;
      if (write_operation.request.kind == KIND_ISSUE) waiting_served--;
    end
  endfunction

  // Applied when the table entries reach the DUT, with active, epoch and the
  // enable as they are in that cycle
  function automatic void apply(operation_t operation);
    request_t request;
    model_context_t word;
    llid_t llid;
    bit live_now;
    bit same_epoch;
    bit enabled;
    bit credit;
    bit wanted;
    request = operation.request;
    llid = request.llid;
    word = model[llid];
    live_now = active[llid] && epoch[llid] == word.epoch;
    same_epoch = word.active && word.epoch == request.epoch;
    enabled = cfg.sched_enable;
    credit = expected_grants.size() + withdrawn_release.size() < OUTPUT_DEPTH;
    if (!(request.kind inside {KIND_ACTIVATE, KIND_DEREGISTER})) begin
      refill(word, operation);
      model[llid] = word;
    end

    // Harness cover records
    if (word.active && request.kind inside {KIND_REPORT, KIND_SWEEP}) begin
      case (operation.sla.sla_class)
        CLASS_DISABLED:    class_disabled_c : cover (1'b1);
        CLASS_FIXED:       class_fixed_c : cover (1'b1);
        CLASS_ASSURED:     class_assured_c : cover (1'b1);
        CLASS_BEST_EFFORT: class_best_effort_c : cover (1'b1);
        default: ;
      endcase
    end

    unique case (request.kind)
      KIND_ACTIVATE: begin
        word = '{default: '0};
        word.active = 1'b1;
        word.epoch = request.epoch;
        word.poll_due = 1'b1;
        word.last_grant = operation.now.tq[21:6];
        word.cir = 36'(longint'(operation.sla.cir_depth) << 16);
        word.pir = 36'(longint'(operation.sla.pir_depth) << 16);
        word.last_refill = operation.now.tq[21:0];
        model[llid] = word;
      end
      KIND_DEREGISTER: begin
        word = '{default: '0};
        word.epoch = request.epoch;
        model[llid] = word;
      end
      KIND_REPORT: begin
        if (!(same_epoch && live_now)) begin
          reports_dropped++;
        end else if (word.in_service) begin
          if (word.pending_valid) reports_replaced++;
          reports_pending++;
          report_pending_c : cover (1'b1);
          word.pending_valid = 1'b1;
          word.pending = request.lengths;
          model[llid] = word;
        end else begin
          // A newer REPORT replaces a request still waiting for a credit
          if (word.pending_valid) waiting_replaced++;
          word.pending_valid = 1'b0;
          model[llid] = word;
          if (sum_of(request.lengths) == '0) begin
            reports_zero++;
          end else if (sizes(operation.sla, operation.entry) && enabled) begin
            reports_sized++;
            if (credit) begin
              expect_grant(llid, GRANT_DYNAMIC, request.lengths, operation);
            end else begin
              keep_waiting(llid, request.lengths);
            end
          end
        end
      end
      KIND_COMPLETION: begin
        if (same_epoch && word.in_service && word.tag == request.tag) begin
          bit serve;
          serve = word.pending_valid && sum_of(word.pending) != '0 &&
            sizes(operation.sla, operation.entry) && enabled;
          word.in_service = 1'b0;
          word.pending_valid = 1'b0;
          model[llid] = word;
          if (serve && !live_now) stale_epoch_blocked++;
          if (serve && live_now) begin
            pending_served++;
            if (credit) begin
              expect_grant(llid, GRANT_DYNAMIC, word.pending, operation);
            end else begin
              keep_waiting(llid, word.pending);
            end
          end
        end else begin
          completions_ignored++;
        end
      end
      KIND_ISSUE: begin
        if (!(word.active && word.pending_valid && !word.in_service)) begin
          fail($sformatf("issue operation for LLID %0d with nothing waiting", llid));
        end
        word.pending_valid = 1'b0;
        model[llid] = word;
        wanted = sum_of(word.pending) != '0 && sizes(operation.sla, operation.entry);
        if (wanted && enabled && live_now) begin
          if (!credit) fail("issue operation found no credit");
          waiting_served++;
          expect_grant(llid, GRANT_DYNAMIC, word.pending, operation);
        end
      end
      KIND_REFUND: begin
        if (same_epoch && operation.sla.sla_class inside {CLASS_ASSURED, CLASS_BEST_EFFORT}) begin
          refund_c : cover (1'b1);
          word.cir = add_clamped(word.cir, request.bytes, operation.sla.cir_depth);
        end
        if (same_epoch && operation.sla.sla_class == CLASS_BEST_EFFORT) begin
          word.pir = add_clamped(word.pir, request.bytes, operation.sla.pir_depth);
        end
        model[llid] = word;
      end
      KIND_SWEEP: begin
        if (word.active) begin
          logic [15:0] elapsed;
          bit due;
          bit idle;
          elapsed = operation.now.tq[21:6] - word.last_grant;
          idle = !word.in_service && !word.pending_valid;
          due = word.poll_due || elapsed >= operation.entry.poll_interval ||
              (operation.restart && idle);
          word.poll_due = due;
          model[llid] = word;
          if (due && idle && operation.entry.enable && operation.sla.sla_class == CLASS_FIXED &&
              operation.cal_count != 0) begin
            fixed_held_back++;
          end
          if (due && idle && polls(operation.sla, operation.entry, operation.cal_count) && enabled &&
              live_now) begin
            if (!credit) fail("sweep visit found no credit");
            if (operation.restart) restart_polls++;
            expect_grant(llid, GRANT_POLL, '0, operation);
          end
        end
      end
      default: fail("unknown operation");
    endcase
    word = model[llid];
    marked[llid] = word.active && word.pending_valid && !word.in_service;
  endfunction

  // Monitor, on values grants_before the edge

  function automatic request_t request_of(kind_e kind, llid_t llid, epoch_t request_epoch);
    request_t request;
    request.kind = kind;
    request.llid = llid;
    request.epoch = request_epoch;
    request.tag = '0;
    request.lengths = '0;
    request.bytes = '0;
    request.accept_cycle = cycle;
    return request;
  endfunction

  function automatic void clear_owed_if_stopped();
    if (!cfg.sched_enable) begin
      foreach (owed_valid[l]) owed_valid[l] = 1'b0;
    end
  endfunction

  // Requests the DUT takes
  function automatic void take();
    if (control_valid && control_ready) begin
      waiting_control.push_back(
        request_of(
        control.op == LLID_ACTIVATE ? KIND_ACTIVATE : KIND_DEREGISTER, control.llid, control.epoch
        ));
    end
    if (report_valid && report_ready) begin
      report_takes++;
      if (cfg.sched_enable) begin
        request_t request;
        llid_entry_t entry;
        request = request_of(KIND_REPORT, report.llid, report.epoch);
        request.lengths = report.lengths;
        waiting_report.push_back(request);
        entry = llid_table[report.llid];
        if (active[report.llid] && epoch[report.llid] == report.epoch && !control_queued(
            report.llid
          ) && sizes(
            sla_table[entry.sla_index], entry
          )) begin
          owed_valid[report.llid]   = sum_of(report.lengths) != '0;
          owed_epoch[report.llid]   = report.epoch;
          owed_lengths[report.llid] = report.lengths;
        end
      end
    end
    if (completion_valid && completion_ready) begin
      bit served_kind;
      served_kind = completion.kind inside {GRANT_DYNAMIC, GRANT_POLL};
      for (int i = 0; i < live.size(); i++) begin
        if (served_kind && live[i].llid == completion.llid && live[i].epoch == completion.epoch &&
            live[i].tag == completion.tag) begin
          live.delete(i);
          break;
        end
      end
      if (served_kind) begin
        request_t request;
        request = request_of(KIND_COMPLETION, completion.llid, completion.epoch);
        request.tag = completion.tag;
        waiting_completion.push_back(request);
      end else begin
        completions_ignored++;
      end
    end
    if (refund_valid && refund_ready) begin
      request_t request;
      request = request_of(KIND_REFUND, refund.llid, refund.epoch);
      request.bytes = refund.bytes;
      waiting_refund.push_back(request);
    end
  endfunction

  // First LLID marked as waiting, in round-robin order from the finder's
  // start, as the finder saw the marks
  function automatic int first_marked();
    for (int offset = 0; offset < LLIDS; offset++) begin
      int unsigned llid;
      llid = (finder_start + offset) % LLIDS;
      if (marked_seen[llid]) return int'(llid);
    end
    return -1;
  endfunction

  // Credits left beyond the operations in flight that may take one, counted
  // before this cycle's decision
  function automatic bit spare_credit();
    int unsigned claims;
    claims = 0;
    foreach (flight[i]) begin
      if (flight[i].request.kind inside {KIND_REPORT, KIND_COMPLETION, KIND_ISSUE, KIND_SWEEP})
        claims++;
    end
    return OUTPUT_DEPTH - expected_grants.size() - withdrawn_release.size() > claims;
  endfunction

  // The issued operation must be the first request by priority that the DUT
  // could see, then an issue operation for the next waiting LLID, or a sweep
  // visit when there is neither
  function automatic void check_issue();
    request_t request;
    operation_t operation;
    bit found;
    int next_waiting;
    llid_entry_t entry;
    found = 1'b1;
    operation.restart = 1'b0;
    next_waiting = first_marked();
    if (issue_seen && cycle - last_issue < 2) fail("operations issued in consecutive cycles");
    issue_seen = 1'b1;
    last_issue = cycle;
    operations++;
    if (waiting_control.size() != 0 && waiting_control[0].accept_cycle < cycle) begin
      request = waiting_control.pop_front();
    end else if (waiting_report.size() != 0 && waiting_report[0].accept_cycle < cycle) begin
      request = waiting_report.pop_front();
    end else if (waiting_completion.size() != 0 && waiting_completion[0].accept_cycle < cycle) begin
      request = waiting_completion.pop_front();
    end else if (waiting_refund.size() != 0 && waiting_refund[0].accept_cycle < cycle) begin
      request = waiting_refund.pop_front();
    end else if (next_waiting >= 0 && spare_credit_seen) begin
      if (table_llid != llid_t'(next_waiting)) begin
        fail($sformatf("issue operation for LLID %0d, expected %0d", table_llid, next_waiting));
      end
      request = request_of(KIND_ISSUE, table_llid, '0);
      marked[table_llid] = 1'b0;
      finder_start = (table_llid + 1) % LLIDS;
    end else begin
      found = 1'b0;
    end
    if (found) begin
      if (table_llid != request.llid) begin
        fail(
          $sformatf(
          "issued LLID %0d, expected %s for LLID %0d", table_llid, request.kind.name(), request.llid
          ));
      end
    end else begin
      int unsigned step;
      step = (cfg.sweep_step_cycles < 2) ? 2 : cfg.sweep_step_cycles;
      if (!cfg.sched_enable) fail("sweep visit while the scheduler is stopped");
      if (polls_outstanding != 0) fail("sweep visit while a poll is in the path");
      if (!spare_credit_seen) fail("sweep visit with no spare output credit");
      if (restart_left != 0) begin
        operation.restart = 1'b1;
        restart_left--;
      end
      if (sweep_seen && cycle <= last_sweep_issue + DECIDE_AGE) begin
        fail("sweep visit before the previous one was decided");
      end
      if (sweep_seen && cycle - last_sweep_issue < step) fail("sweep visits closer than the step");
      if (table_llid != llid_t'(sweep_pointer)) begin
        fail($sformatf("sweep visited LLID %0d, expected %0d", table_llid, sweep_pointer));
      end
      request = request_of(KIND_SWEEP, table_llid, '0);
      sweep_pointer = (sweep_pointer + 1) % LLIDS;
      sweep_seen = 1'b1;
      last_sweep_issue = cycle;
    end
    entry = llid_table[request.llid];
    operation.request = request;
    operation.issue_cycle = cycle;
    operation.now = now;
    operation.entry = entry;
    operation.sla = sla_table[entry.sla_index];
    operation.cal_count = cal_count_table[request.llid];
    flight.push_back(operation);
    issued[request.kind]++;
  endfunction

  function automatic void check_grant();
    grant_req_t expected;
    if (expected_grants.size() == 0) fail("grant with none expected");
    expected = expected_grants.pop_front();
    if (grant !== expected) begin
      $display("  got      %p", grant);
      $display("  expected %p", expected);
      fail($sformatf("grant for LLID %0d wrong", expected.llid));
    end
    if (grant.kind == GRANT_POLL) polls_outstanding--;

    // At most one grant in service for each LLID and epoch
    foreach (live[i]) begin
      if (live[i].llid == grant.llid && live[i].epoch == grant.epoch) begin
        fail($sformatf("second grant in service for LLID %0d", grant.llid));
      end
    end
    live.push_back('{llid: grant.llid, epoch: grant.epoch, tag: grant.tag});
    last_tag_out[grant.llid]   = grant.tag;
    last_tag_epoch[grant.llid] = grant.epoch;
    grant_count[grant.llid]++;

    // A REPORT is served by the first grant sized from it
    if (grant.kind == GRANT_DYNAMIC) begin
      dynamic_count[grant.llid]++;
      if (owed_valid[grant.llid] && owed_epoch[grant.llid] == grant.epoch) begin
        if (grant.lengths == split_of(owed_lengths[grant.llid], grant.total_bytes)) begin
          owed_valid[grant.llid] = 1'b0;
          owed_served++;
        end
      end
    end
    if (measuring && grant.llid == measure_llid) begin
      measured_latency = int'(cycle - report_since);
      measuring = 1'b0;
    end

    placed.push_back('{grant: grant, due: cycle + random_range(complete_min, complete_max),
                     moved: 1'b0});
  endfunction

  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (report_ready || completion_ready || control_ready || refund_ready) fail("ready in reset");
      if (grant_valid || stat_valid || table_req) fail("output in reset");
    end else begin
      if (!init_done) begin
        if (report_ready || completion_ready || control_ready || refund_ready) begin
          fail("request taken before the walk is done");
        end
        if (table_req || grant_valid) fail("operation before the walk is done");
      end else if (init_cycles == 0) begin
        init_cycles = cycle - reset_release;
      end
      clear_owed_if_stopped();

      // Every restart of the scheduler, but not the first start after reset,
      // begins a restart pass of the sweep
      if (init_done && cfg.sched_enable && !enabled_before && started) restart_left = LLIDS;
      enabled_before = init_done && cfg.sched_enable;
      started = started || enabled_before;

      // What the issue stage sees: marks and credits up to the last decision
      marked_seen = marked;
      spare_credit_seen = spare_credit();

      // Cycles a REPORT or a completion has been offered and not taken
      report_wait = (report_valid && !report_ready) ? report_wait + 1 : 0;
      completion_wait = (completion_valid && !completion_ready) ? completion_wait + 1 : 0;
      if (report_wait > report_wait_max) report_wait_max = report_wait;
      if (completion_wait > completion_wait_max) completion_wait_max = completion_wait;

      // Write cycle of the last grant, then decisions
      check_write();
      if (write_pending && write_cycle < cycle) fail("write cycle check missed");
      // A boundary clears the pool after any grant written in its cycle and
      // before the decision in it
      if (boundary) begin
        if (pool != 0) pool_clears++;
        pool = 0;
      end
      while (flight.size() != 0 && flight[0].issue_cycle + DECIDE_AGE <= cycle) begin
        if (flight[0].issue_cycle + DECIDE_AGE != cycle) fail("decision missed");
        apply(flight.pop_front());
      end

      // Withdrawn grants leave the split
      while (withdrawn_release.size() != 0 && withdrawn_release[0] <= cycle) begin
        void'(withdrawn_release.pop_front());
      end

      take();
      if (table_req) check_issue();
      if (grant_valid && grant_ready) check_grant();
      if (stat_valid) begin
        stat_event_t expected;
        if (expected_stats.size() == 0) fail("statistics event with none expected");
        expected = expected_stats.pop_front();
        if (stat !== expected) fail("statistics event wrong");
      end
    end
  end

  // Reads and writes at the context RAM port
  always @(posedge clk) begin
    if (rst_n && init_done && u_dut.u_ram.req_i) begin
      int unsigned address;
      address = int'(u_dut.u_ram.addr_i);
      if (!u_dut.u_ram.we_i) begin
        if (reading[address]) fail("second operation on an LLID between its read and its write");
        reading[address] = 1'b1;
      end else begin
        if (!reading[address]) fail("context written with no operation in flight");
        reading[address] = 1'b0;
      end
    end
  end

  // Drivers, one time unit after the edge

  function automatic completion_t stale_completion(llid_t llid);
    completion_t result;
    tag_t seen;
    result.llid = llid;
    result.result = burst_result_e'(random_range(4));
    result.tag = tag_t'(random_word());
    result.kind = (random_range(1) == 0) ? GRANT_DYNAMIC : GRANT_POLL;
    result.epoch = epoch[llid];
    seen = (last_tag_epoch[llid] == epoch[llid]) ? last_tag_out[llid] : '0;
    unique case (random_range(
      2
    ))
      0: result.kind = grant_kind_e'(random_range(2, 4));
      1: result.epoch = epoch[llid] + 8'd128;
      default: result.tag = seen + 2'd2 + tag_t'(random_range(1));
    endcase
    return result;
  endfunction

  function automatic void apply_actions();
    while (actions.size() != 0) begin
      action_t action;
      llid_t   llid;
      action = actions.pop_front();
      llid   = action.llid;
      if (action.action == ACTION_ACTIVATE && !active[llid]) begin
        epoch[llid]  = epoch[llid] + 1'b1;
        active[llid] = 1'b1;
        control_queue.push_back('{op: LLID_ACTIVATE, llid: llid, epoch: epoch[llid]});
      end else if (action.action == ACTION_DEREGISTER && active[llid]) begin
        epoch[llid]  = epoch[llid] + 1'b1;
        active[llid] = 1'b0;
        control_queue.push_back('{op: LLID_DEREGISTER, llid: llid, epoch: epoch[llid]});
        owed_valid[llid] = 1'b0;
      end
    end
  endfunction

  function automatic void random_traffic();
    llid_t llid;
    if (!traffic_on || hot.size() == 0) return;
    llid = llid_t'(hot[random_range(hot.size()-1)]);
    if (random_range(9_999) < new_report_rate && report_queue.size() < 6) begin
      epoch_t report_epoch;
      report_epoch = epoch[llid];
      if (random_range(9) == 0) report_epoch = report_epoch - 1'b1;
      report_queue.push_back(random_report(llid, report_epoch));
    end
    llid = llid_t'(hot[random_range(hot.size()-1)]);
    if (random_range(9_999) < churn_rate && cycle - last_churn[llid] > CHURN_GAP) begin
      actions.push_back('{action: active[llid] ? ACTION_DEREGISTER : ACTION_ACTIVATE, llid: llid
                        });
      last_churn[llid] = cycle;
    end
    llid = llid_t'(hot[random_range(hot.size()-1)]);
    if (random_range(9_999) < new_refund_rate && refund_queue.size() < 4) begin
      refund_t item;
      item.llid  = llid;
      item.epoch = (random_range(4) == 0) ? epoch[llid] - 1'b1 : epoch[llid];
      item.bytes = (random_range(1) == 0) ? bytes_t'(random_range(3000)) : bytes_t'(random_word());
      refund_queue.push_back(item);
    end
    llid = llid_t'(hot[random_range(hot.size()-1)]);
    if (random_range(9_999) < stale_rate && completion_queue.size() < 4) begin
      completion_queue.push_back(stale_completion(llid));
    end
  endfunction

  // Timeline and burst monitor: each placed grant completes once, unless it
  // is moved first or its epoch has gone
  function automatic void timeline();
    if (!auto_complete) return;
    for (int i = 0; i < placed.size(); i++) begin
      if (placed[i].due <= cycle) begin
        grant_req_t placed_grant;
        llid_t llid;
        placed_grant = placed[i].grant;
        llid = placed_grant.llid;
        if (!(active[llid] && epoch[llid] == placed_grant.epoch)) begin
          if (random_range(1) == 0) begin
            completion_queue.push_back('{kind: placed_grant.kind, llid: llid,
                                       epoch: placed_grant.epoch, tag: placed_grant.tag,
                                       result: BURST_DROPPED});
          end
          placed.delete(i);
        end else if (!placed[i].moved && random_range(99) < move_rate) begin
          placed[i].moved = 1'b1;
          placed[i].due   = cycle + random_range(complete_min, complete_max);
          moves++;
        end else begin
          burst_result_e result;
          unique case (random_range(
            8
          ))
            0: result = BURST_EARLY;
            1: result = BURST_LATE;
            2: result = BURST_MISSING;
            3: result = BURST_DROPPED;
            default: result = BURST_ON_TIME;
          endcase
          completion_queue.push_back('{kind: placed_grant.kind, llid: llid,
                                     epoch: placed_grant.epoch, tag: placed_grant.tag,
                                     result: result});
          if (result inside {BURST_ON_TIME, BURST_EARLY, BURST_LATE} && random_range(
              99
            ) < burst_report_rate) begin
            report_queue.push_back(random_report(llid, epoch[llid]));
            if (random_range(99) < second_report_rate) begin
              report_queue.push_back(random_report(llid, epoch[llid]));
            end
          end
          placed.delete(i);
        end
        break;
      end
    end
  endfunction

  function automatic void offer();
    if (!control_valid && control_queue.size() != 0 && random_range(99) < control_rate) begin
      control_valid = 1'b1;
      control = control_queue[0];
    end
    if (!report_valid && report_queue.size() != 0 && random_range(99) < report_rate) begin
      report_valid = 1'b1;
      report = report_queue[0];
      report_since = cycle + 1;
    end
    if (!completion_valid && completion_queue.size() != 0 && random_range(
        99
      ) < completion_rate) begin
      completion_valid = 1'b1;
      completion = completion_queue[0];
    end
    if (!refund_valid && refund_queue.size() != 0 && random_range(99) < refund_rate) begin
      refund_valid = 1'b1;
      refund = refund_queue[0];
    end
    if (!control_valid) control = llid_ctrl_t'(random_word());
    if (!report_valid) begin
      for (int i = 0; i < $bits(report_t); i += 32) report[i+:32] = random_word();
    end
    if (!completion_valid) completion = completion_t'(random_word());
    if (!refund_valid) refund = refund_t'(random_word());
  endfunction

  function automatic void clear_all();
    control_queue.delete();
    report_queue.delete();
    completion_queue.delete();
    refund_queue.delete();
    waiting_control.delete();
    waiting_report.delete();
    waiting_completion.delete();
    waiting_refund.delete();
    flight.delete();
    expected_grants.delete();
    expected_stats.delete();
    withdrawn_release.delete();
    write_pending = 1'b0;
    pool = 0;
    next_boundary = 0;
    placed.delete();
    live.delete();
    actions.delete();
    for (int l = 0; l < LLIDS; l++) begin
      model[l] = '{default: '0};
      owed_valid[l] = 1'b0;
      reading[l] = 1'b0;
      marked[l] = 1'b0;
      last_tag_out[l] = '0;
      last_tag_epoch[l] = '0;
      last_churn[l] = '0;
    end
    active = '0;
    epoch = '0;
    sweep_pointer = 0;
    sweep_seen = 1'b0;
    finder_start = 0;
    enabled_before = 1'b0;
    started = 1'b0;
    restart_left = 0;
    report_wait = 0;
    completion_wait = 0;
    issue_seen = 1'b0;
    polls_outstanding = 0;
    measuring = 1'b0;
    control_valid = 1'b0;
    report_valid = 1'b0;
    completion_valid = 1'b0;
    refund_valid = 1'b0;
    grant_ready = 1'b0;
  endfunction

  always @(posedge clk) begin
    bit control_taken;
    bit report_taken;
    bit completion_taken;
    bit refund_taken;
    control_taken = control_valid && control_ready;
    report_taken = report_valid && report_ready;
    completion_taken = completion_valid && completion_ready;
    refund_taken = refund_valid && refund_ready;
    #1;

    // Time base
    if (now.phase == LAST_PHASE) begin
      now.phase = '0;
      now.tq = now.tq + 1'b1;
    end else begin
      now.phase = now.phase + 1'b1;
    end
    if (jump_request != '0) begin
      now.tq = now.tq + jump_request;
      jump_request = '0;
    end

    if (rst_n) begin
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
      apply_actions();
      random_traffic();
      timeline();
      offer();
      grant_ready = random_range(99) < grant_ready_rate;
    end

    // Table entries, four cycles after the look-up and noise otherwise
    for (int i = 0; i < $bits(sla_entry_t); i += 32) table_sla[i+:32] = random_word();
    table_entry = llid_entry_t'({random_word(), random_word()});
    table_cal_count = cal_count_t'(random_word());
    foreach (flight[i]) begin
      if (flight[i].issue_cycle + TABLE_READ_LATENCY == cycle + 1) begin
        table_sla       = flight[i].sla;
        table_entry     = flight[i].entry;
        table_cal_count = flight[i].cal_count;
      end
    end

    // Service-cycle boundaries
    boundary = 1'b0;
    if (boundary_gap != 0 && cycle + 1 >= next_boundary) begin
      boundary = 1'b1;
      next_boundary = cycle + 1 + longint'(random_range(boundary_gap / 2, boundary_gap));
    end
  end

  // Test sequence

  task automatic run(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  function automatic bit busy();
    return control_queue.size() != 0 || report_queue.size() != 0 ||
        completion_queue.size() != 0 || refund_queue.size() != 0 || actions.size() != 0 ||
        waiting_control.size() != 0 || waiting_report.size() != 0 ||
        waiting_completion.size() != 0 || waiting_refund.size() != 0 || flight.size() != 0 ||
        expected_grants.size() != 0 || expected_stats.size() != 0 ||
        withdrawn_release.size() != 0 || any_marked();
  endfunction

  function automatic bit any_marked();
    foreach (marked[l]) if (marked[l]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_owed();
    foreach (owed_valid[l]) if (owed_valid[l]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic settle(string what);
    int unsigned waited;
    waited = 0;
    while (busy()) begin
      run(1);
      if (++waited > DRAIN_LIMIT) fail({what, ": requests did not drain"});
    end
    run(12);
    while (busy()) begin
      run(1);
      if (++waited > DRAIN_LIMIT) fail({what, ": requests did not drain"});
    end
  endtask

  task automatic wait_out_of_service(llid_t llid);
    int unsigned waited;
    waited = 0;
    while (busy() || model[llid].in_service) begin
      run(1);
      if (++waited > DRAIN_LIMIT) fail("grant never completed");
    end
  endtask

  // Every context against the model, read straight from the RAM
  task automatic check_contexts(string what);
    for (int l = 0; l < LLIDS; l++) begin
      mo_dba_pkg::context_t word;
      model_context_t expected;
      word = u_dut.u_ram.g_array.mem_q[l];
      expected = model[l];
      if (word.epoch !== expected.epoch || word.active !== expected.active ||
          word.in_service !== expected.in_service || word.tag !== expected.tag ||
          word.pending_valid !== expected.pending_valid ||
          (expected.pending_valid && word.pending_lengths !== expected.pending) ||
          word.poll_due !== expected.poll_due || word.last_grant !== expected.last_grant ||
          word.cir_tokens !== expected.cir || word.pir_tokens !== expected.pir ||
          word.last_refill !== expected.last_refill || word.spare !== '0) begin
        $display("  got      %p", word);
        $display("  expected %p", expected);
        fail($sformatf("%s: context of LLID %0d wrong", what, l));
      end
    end
    context_checks++;
  endtask

  // Stop new work, let every REPORT be served, then stop the scheduler so
  // the sweep rests, let every grant complete and compare the contexts
  task automatic drain_and_check(string what);
    int unsigned waited;
    traffic_on = 1'b0;
    burst_report_rate = 0;
    grant_ready_rate = 100;
    control_rate = 100;
    report_rate = 100;
    completion_rate = 100;
    refund_rate = 100;
    auto_complete = 1'b1;
    waited = 0;
    while (busy() || any_owed()) begin
      run(1);
      if (++waited > DRAIN_LIMIT) begin
        foreach (owed_valid[l]) if (owed_valid[l]) $display("  LLID %0d still owed a grant", l);
        fail({what, ": a REPORT was not served"});
      end
    end
    cfg.sched_enable = 1'b0;
    while (busy() || placed.size() != 0 || completion_valid) begin
      run(1);
      if (++waited > DRAIN_LIMIT) fail({what, ": grants did not complete"});
    end
    run(12);
    if (busy()) fail({what, ": work after the drain"});
    for (int l = 0; l < LLIDS; l++) begin
      if (model[l].pending_valid || model[l].in_service) fail({what, ": request left behind"});
    end
    check_contexts(what);
    cfg.sched_enable = 1'b1;
  endtask

  task automatic reset_dut(int unsigned cycles);
    #1;
    rst_n = 1'b0;
    clear_all();
    run(cycles);
    clear_all();
    #1;
    rst_n = 1'b1;
    reset_release = cycle;
    init_cycles = 0;
  endtask

  task automatic wait_walk();
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      run(1);
      if (++waited > WALK_BUDGET) fail("walk after reset too long");
    end
    run(2);
    if (init_cycles == 0 || init_cycles > WALK_BUDGET) begin
      fail($sformatf("walk took %0d cycles", init_cycles));
    end
    check_contexts("walk");
  endtask

  task automatic quiet_defaults();
    traffic_on = 1'b0;
    auto_complete = 1'b1;
    complete_min = 20;
    complete_max = 60;
    move_rate = 0;
    burst_report_rate = 0;
    second_report_rate = 0;
    control_rate = 100;
    report_rate = 100;
    completion_rate = 100;
    refund_rate = 100;
    grant_ready_rate = 100;
    zero_report_rate = 0;
    max_length = 3000;
    boundary_gap = 0;
    cfg.sweep_step_cycles = 16'd4096;
  endtask

  function automatic void set_llid(llid_t llid, sla_class_e sla_class, logic [15:0] window,
                                   logic [7:0] force_report, logic [15:0] poll_interval,
                                   bit enable);
    sla_entry_t  sla;
    llid_entry_t entry;
    sla = '0;
    sla.sla_class = sla_class;
    sla.max_window = window;
    sla.excess_cap = 16'(random_word());
    sla.cir_rate = 24'(random_word());
    sla.pir_rate = 24'(random_word());
    sla.cir_depth = 20'(random_range(1622, 1_000_000));
    sla.pir_depth = 20'(random_range(1622, 1_000_000));
    entry = '0;
    entry.enable = enable;
    entry.poll_interval = poll_interval;
    entry.service_interval = poll_interval + 1'b1;
    entry.force_report = force_report;
    entry.sla_index = llid;
    sla_table[llid] = sla;
    llid_table[llid] = entry;
    cal_count_table[llid] = '0;
  endfunction

  function automatic void random_tables();
    for (int l = 0; l < LLIDS; l++) begin
      sla_entry_t  sla;
      llid_entry_t entry;
      for (int i = 0; i < $bits(sla_entry_t); i += 32) sla[i+:32] = random_word();
      unique case (random_range(
        9
      ))
        0: sla.sla_class = CLASS_DISABLED;
        1: sla.sla_class = CLASS_FIXED;
        2, 3, 4, 5: sla.sla_class = CLASS_ASSURED;
        default: sla.sla_class = CLASS_BEST_EFFORT;
      endcase
      unique case (random_range(
        19
      ))
        0: sla.max_window = '0;
        1, 2: sla.max_window = 16'(random_range(1, 1622));
        default: sla.max_window = 16'(random_range(1622, 65_535));
      endcase
      if (random_range(3) == 0) sla.cir_depth = 20'(random_range(1622, 20_000));
      if (random_range(3) == 0) sla.pir_depth = 20'(random_range(1622, 20_000));
      if (random_range(9) == 0) sla.pir_depth = 20'(random_range(0, 1621));
      // Slow rates, so that the minimum-grant rule and the peak bucket bite
      unique case (random_range(3))
        0: sla.cir_rate = 24'(random_range(0, 2_000));
        1: sla.cir_rate = 24'(random_range(0, 40_000));
        default: ;
      endcase
      unique case (random_range(3))
        0: sla.pir_rate = 24'(random_range(0, 4_000));
        1: sla.pir_rate = 24'(random_range(0, 80_000));
        default: ;
      endcase
      if (random_range(3) == 0) sla.excess_cap = 16'(random_range(0, 3_000));
      cal_count_table[l] = (random_range(1) == 0) ? '0 : cal_count_t'(random_range(1, 32));
      for (int i = 0; i < $bits(llid_entry_t); i += 32) entry[i+:32] = random_word();
      entry.enable = random_range(15) != 0;
      entry.poll_interval = 16'(random_range(8));
      if (random_range(1) == 0) entry.force_report = '0;
      entry.sla_index = (random_range(1) == 0) ? 8'(l) : 8'(random_word());
      sla_table[l] = sla;
      llid_table[l] = entry;
    end
  endfunction

  function automatic report_t nonzero_report(llid_t llid);
    int unsigned saved;
    report_t result;
    saved = zero_report_rate;
    zero_report_rate = 0;
    result = random_report(llid, epoch[llid]);
    zero_report_rate = saved;
    return result;
  endfunction

  function automatic report_t zero_report(llid_t llid, qmask_t bitmap);
    report_t result;
    result = '0;
    result.llid = llid;
    result.epoch = epoch[llid];
    result.bitmap = bitmap;
    return result;
  endfunction

  // The burst of the first placed grant of an LLID completes
  function automatic void complete_one(llid_t llid, burst_result_e result);
    for (int i = 0; i < placed.size(); i++) begin
      if (placed[i].grant.llid == llid) begin
        completion_queue.push_back('{kind: placed[i].grant.kind, llid: llid,
                                   epoch: placed[i].grant.epoch, tag: placed[i].grant.tag,
                                   result: result});
        placed.delete(i);
        return;
      end
    end
    fail($sformatf("no placed grant for LLID %0d to complete", llid));
  endfunction

  function automatic int unsigned placed_for(llid_t llid);
    int unsigned count;
    count = 0;
    foreach (placed[i]) if (placed[i].grant.llid == llid) count++;
    return count;
  endfunction

  // Latency from report_valid_i to grant_valid_o, with the DBA idle and
  // with one operation on the same LLID issued just grants_before
  task automatic test_latency();
    llid_t llid;
    llid = 8'd200;
    quiet_defaults();
    set_llid(llid, CLASS_ASSURED, 16'd60000, 8'h00, 16'hFFFF, 1'b1);
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    settle("latency setup");
    for (int sample = 0; sample < 24; sample ++) begin
      wait_out_of_service(llid);
      run(random_range(5));
      if (sample >= 8) begin
        refund_queue.push_back('{llid: llid, epoch: epoch[llid], bytes: 20'd100});
        run(1 + (sample % 3));
      end
      measure_llid = llid;
      measuring = 1'b1;
      report_queue.push_back(nonzero_report(llid));
      for (int waited = 0; measuring; waited++) begin
        run(1);
        if (waited > 200) fail("no grant for the latency sample");
      end
      if (sample < 8) begin
        if (measured_latency > latency_idle_max) latency_idle_max = measured_latency;
      end else if (measured_latency > latency_stall_max) begin
        latency_stall_max = measured_latency;
      end
    end
    wait_out_of_service(llid);
    $display("dba: REPORT to grant %0d cycles idle, %0d cycles behind a same-LLID operation",
             latency_idle_max, latency_stall_max);
    if (latency_idle_max > LATENCY_BUDGET) fail("latency budget exceeded with the DBA idle");
    if (latency_stall_max > LATENCY_BUDGET) fail("latency budget exceeded after a same-LLID stall");
  endtask

  // Two REPORTs carried in one burst give exactly one new grant, whichever
  // reaches the DBA first
  task automatic test_two_reports();
    llid_t llid;
    llid = 8'd201;
    quiet_defaults();
    set_llid(llid, CLASS_BEST_EFFORT, 16'd50000, 8'h0F, 16'hFFFF, 1'b1);
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    settle("burst setup");
    wait_out_of_service(llid);
    auto_complete = 1'b0;
    for (int variant = 0; variant < 8; variant++) begin
      int unsigned grants_before;
      report_queue.push_back(nonzero_report(llid));
      settle("burst grant");
      if (placed_for(llid) != 1) fail("burst test: no grant in service");
      grants_before = grant_count[llid];
      if (variant < 4) begin
        complete_one(llid, BURST_ON_TIME);
        run(variant);
      end else begin
        report_queue.push_back(nonzero_report(llid));
        run(variant - 4);
        complete_one(llid, BURST_LATE);
      end
      if (variant < 4) report_queue.push_back(nonzero_report(llid));
      report_queue.push_back(nonzero_report(llid));
      settle("burst");
      if (grant_count[llid] != grants_before + 1) begin
        fail($sformatf("two REPORTs in one burst gave %0d grants", grant_count[llid] - grants_before
             ));
      end
      complete_one(llid, BURST_ON_TIME);
      settle("burst follow-up");
      while (placed_for(
        llid
      ) != 0) begin
        complete_one(llid, BURST_ON_TIME);
        settle("burst follow-up");
      end
      if (model[llid].in_service || model[llid].pending_valid) fail("burst test left a request");
    end
    auto_complete = 1'b1;
  endtask

  // REPORTs with nothing queued size nothing, as new requests and as pending ones
  task automatic test_zero_reports();
    llid_t llid;
    int unsigned grants_before;
    llid = 8'd202;
    quiet_defaults();
    set_llid(llid, CLASS_ASSURED, 16'd40000, 8'h81, 16'hFFFF, 1'b1);
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    settle("zero setup");
    wait_out_of_service(llid);
    auto_complete = 1'b0;
    grants_before = dynamic_count[llid];
    report_queue.push_back(zero_report(llid, 8'hFF));
    settle("zero REPORT");
    report_queue.push_back(zero_report(llid, 8'h00));
    settle("zero REPORT");
    if (dynamic_count[llid] != grants_before) fail("zero REPORT sized a grant");

    report_queue.push_back(nonzero_report(llid));
    settle("zero REPORT");
    report_queue.push_back(zero_report(llid, 8'hFF));
    settle("zero REPORT");
    complete_one(llid, BURST_ON_TIME);
    settle("zero REPORT");
    if (dynamic_count[llid] != grants_before + 1) fail("pending zero REPORT sized a grant");

    report_queue.push_back(nonzero_report(llid));
    settle("zero REPORT");
    report_queue.push_back(nonzero_report(llid));
    settle("zero REPORT");
    report_queue.push_back(zero_report(llid, 8'hFF));
    settle("zero REPORT");
    complete_one(llid, BURST_EARLY);
    settle("zero REPORT");
    if (dynamic_count[llid] != grants_before + 2)
      fail("zero REPORT did not replace the pending one");
    if (model[llid].in_service || placed_for(llid) != 0) fail("zero REPORT test left a grant");
    auto_complete = 1'b1;
  endtask

  // Deregistration and reactivation meeting REPORTs and completions of the
  // same LLID in the same cycle
  task automatic test_meetings();
    llid_t llid;
    int unsigned grants_before;
    epoch_t old_epoch;
    epoch_t new_epoch;
    tag_t old_tag;
    llid = 8'd203;
    quiet_defaults();
    set_llid(llid, CLASS_ASSURED, 16'd30000, 8'h00, 16'hFFFF, 1'b1);
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    settle("meeting setup");
    wait_out_of_service(llid);
    auto_complete = 1'b0;

    // Deregistration, a REPORT and the completion, with a REPORT pending
    report_queue.push_back(nonzero_report(llid));
    settle("meeting");
    report_queue.push_back(nonzero_report(llid));
    settle("meeting");
    grants_before = grant_count[llid];
    old_epoch = epoch[llid];
    old_tag = model[llid].tag;
    actions.push_back('{action: ACTION_DEREGISTER, llid: llid});
    report_queue.push_back(nonzero_report(llid));
    complete_one(llid, BURST_ON_TIME);
    settle("deregistration meeting");
    run(20);
    if (grant_count[llid] != grants_before) fail("grant after a deregistration met its completion");
    if (model[llid].active) fail("deregistration not applied");

    // Reactivation, a REPORT of the new epoch and the old grant's completion
    new_epoch = epoch[llid] + 1'b1;
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    report_queue.push_back(random_report(llid, new_epoch));
    report_queue[$].lengths[0] = 16'd1000;
    report_queue[$].bitmap[0]  = 1'b1;
    completion_queue.push_back('{kind: GRANT_DYNAMIC, llid: llid, epoch: old_epoch,
                               tag: old_tag, result: BURST_ON_TIME});
    settle("activation meeting");
    if (dynamic_count[llid] == 0 || last_tag_epoch[llid] != new_epoch || placed_for(
        llid
      ) != 1) begin
      fail("REPORT of the new epoch not served after the activation");
    end

    // Deregistration and reactivation back to back, meeting a REPORT of the
    // final epoch and the completion of the grant in service
    grants_before = grant_count[llid];
    new_epoch = epoch[llid] + 2'd2;
    actions.push_back('{action: ACTION_DEREGISTER, llid: llid});
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    report_queue.push_back(random_report(llid, new_epoch));
    report_queue[$].lengths[1] = 16'd700;
    report_queue[$].bitmap[1]  = 1'b1;
    complete_one(llid, BURST_ON_TIME);
    settle("churn meeting");
    if (grant_count[llid] != grants_before + 1 || last_tag_epoch[llid] != new_epoch) begin
      fail("REPORT of the final epoch not served after the churn");
    end
    complete_one(llid, BURST_ON_TIME);
    settle("churn meeting");

    // An activation meeting a REPORT of the epoch grants_before it
    actions.push_back('{action: ACTION_DEREGISTER, llid: llid});
    settle("stale meeting");
    grants_before = dynamic_count[llid];
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    report_queue.push_back(nonzero_report(llid));
    settle("stale meeting");
    if (dynamic_count[llid] != grants_before) fail("REPORT of the old epoch sized a grant");
    auto_complete = 1'b1;
    settle("meetings");
  endtask

  // A completion that would serve a pending request, with the LLID
  // deregistered from 0 to 9 cycles later. Once the new epoch is visible in
  // the write cycle, one cycle after the decision, no grant leaves for the old
  // one.
  task automatic test_completion_meets_deregistration();
    llid_t llid;
    llid = 8'd204;
    quiet_defaults();
    set_llid(llid, CLASS_ASSURED, 16'd30000, 8'h00, 16'hFFFF, 1'b1);
    for (int offset = 0; offset < 10; offset++) begin
      actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
      auto_complete = 1'b1;
      settle("stale epoch setup");
      wait_out_of_service(llid);
      auto_complete = 1'b0;
      report_queue.push_back(nonzero_report(llid));
      settle("stale epoch setup");
      report_queue.push_back(nonzero_report(llid));
      settle("stale epoch setup");
      complete_one(llid, BURST_ON_TIME);
      run(offset);
      actions.push_back('{action: ACTION_DEREGISTER, llid: llid});
      settle("stale epoch");
      auto_complete = 1'b1;
      settle("stale epoch");
      while (placed_for(llid) != 0) run(1);
    end
    if (stale_epoch_blocked == 0) fail("no completion met a deregistration before its decision");
  endtask

  // The same meeting with the output held and seven grants queued, so the
  // completion takes the last credit. A REPORT of another LLID follows the
  // completion and waits for a credit. When the grant is withdrawn, its credit
  // comes back only as the split drops it, and the issue operation for the
  // waiting LLID shows when.
  task automatic test_withdrawn_credit();
    llid_t llid;
    llid_t waiting_llid;
    llid_t filler;
    int unsigned withdrawn_before;
    llid = 8'd204;
    waiting_llid = 8'd207;
    filler = 8'd240;
    quiet_defaults();
    set_llid(llid, CLASS_ASSURED, 16'd30000, 8'h00, 16'hFFFF, 1'b1);
    set_llid(waiting_llid, CLASS_ASSURED, 16'd30000, 8'h00, 16'hFFFF, 1'b1);
    actions.push_back('{action: ACTION_ACTIVATE, llid: waiting_llid});
    for (int i = 0; i < OUTPUT_DEPTH - 1; i++) begin
      set_llid(filler + llid_t'(i), CLASS_ASSURED, 16'd30000, 8'h00, 16'hFFFF, 1'b1);
      actions.push_back('{action: ACTION_ACTIVATE, llid: filler + llid_t'(i)});
    end
    withdrawn_before = grants_withdrawn;
    for (int trial = 0; trial < 36; trial++) begin
      int unsigned offset;
      int unsigned report_step;
      offset = trial % 12;
      report_step = 3 + trial / 12;
      actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
      auto_complete = 1'b1;
      settle("withdrawn credit setup");
      while (placed.size() != 0) run(1);
      settle("withdrawn credit setup");
      auto_complete = 1'b0;
      report_queue.push_back(nonzero_report(llid));
      settle("withdrawn credit setup");
      report_queue.push_back(nonzero_report(llid));
      settle("withdrawn credit setup");

      // Fill the output but for one credit
      grant_ready_rate = 0;
      for (int i = 0; i < OUTPUT_DEPTH - 1; i++) begin
        report_queue.push_back(nonzero_report(filler + llid_t'(i)));
      end
      run(4 * OUTPUT_DEPTH);
      if (expected_grants.size() != OUTPUT_DEPTH - 1) fail("withdrawn credit: output not filled");

      complete_one(llid, BURST_ON_TIME);
      for (int step = 0; step < 12; step++) begin
        if (step == offset) actions.push_back('{action: ACTION_DEREGISTER, llid: llid});
        if (step == report_step) report_queue.push_back(nonzero_report(waiting_llid));
        run(1);
      end
      run(20);
      grant_ready_rate = 100;
      auto_complete = 1'b1;
      settle("withdrawn credit");
      while (placed.size() != 0) run(1);
      settle("withdrawn credit");
    end
    if (grants_withdrawn - withdrawn_before < 3) fail("withdrawn credit: too few grants withdrawn");
  endtask

  // A REPORT is held as pending whatever the class, so a swap that makes the
  // LLID dynamic before the completion has it sized
  task automatic test_class_change();
    llid_t llid;
    int unsigned grants_before;
    llid = 8'd205;
    quiet_defaults();
    set_llid(llid, CLASS_FIXED, 16'd20000, 8'h00, 16'd0, 1'b1);
    auto_complete = 1'b0;
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    settle("class change setup");
    // The sweep polls the fixed LLID on its visit
    cfg.sweep_step_cycles = 16'd2;
    for (int waited = 0; placed_for(llid) == 0; waited++) begin
      run(1);
      if (waited > 10 * LLIDS) fail("fixed LLID with no calendar entry not polled");
    end
    cfg.sweep_step_cycles = 16'd4096;
    grants_before = dynamic_count[llid];
    report_queue.push_back(nonzero_report(llid));
    settle("class change");
    set_llid(llid, CLASS_ASSURED, 16'd20000, 8'h00, 16'd0, 1'b1);
    complete_one(llid, BURST_ON_TIME);
    settle("class change");
    if (dynamic_count[llid] != grants_before + 1) fail("pending REPORT not sized after a swap");
    auto_complete = 1'b1;
    settle("class change");
  endtask

  // The scheduler stops while requests are in flight, from 0 to 7 cycles
  // after a REPORT or a completion with a pending request is offered
  task automatic test_stop();
    llid_t llid;
    llid = 8'd206;
    quiet_defaults();
    set_llid(llid, CLASS_BEST_EFFORT, 16'd20000, 8'h00, 16'hFFFF, 1'b1);
    actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
    settle("stop setup");
    for (int offset = 0; offset < 16; offset++) begin
      wait_out_of_service(llid);
      if (offset >= 8) begin
        auto_complete = 1'b0;
        report_queue.push_back(nonzero_report(llid));
        settle("stop");
        report_queue.push_back(nonzero_report(llid));
        settle("stop");
        complete_one(llid, BURST_ON_TIME);
      end else begin
        report_queue.push_back(nonzero_report(llid));
      end
      run(offset % 8);
      cfg.sched_enable = 1'b0;
      settle("stop");
      auto_complete = 1'b1;
      while (placed.size() != 0) run(1);
      settle("stop");
      cfg.sched_enable = 1'b1;
    end
  endtask

  // Idle LLIDs are polled at their interval, every class but disabled
  task automatic test_polls();
    llid_t first;
    int unsigned intervals[8];
    int unsigned bound;
    first = 8'd210;
    intervals = '{1, 1, 2, 2, 3, 4, 6, 8};
    quiet_defaults();
    complete_min = 10;
    complete_max = 40;
    cfg.sweep_step_cycles = 16'd2;
    for (int l = 0; l < LLIDS; l++) begin
      if (active[l]) actions.push_back('{action: ACTION_DEREGISTER, llid: llid_t'(l)});
    end
    settle("poll setup");
    wait_restart_pass();
    for (int i = 0; i < 8; i++) begin
      set_llid(first + i,
               (i % 3 == 0) ? CLASS_FIXED : (i % 3 == 1) ? CLASS_ASSURED : CLASS_BEST_EFFORT,
               16'd20000, 8'h00, 16'(intervals[i]), 1'b1);
    end
    set_llid(first + 8, CLASS_DISABLED, 16'd20000, 8'h00, 16'd1, 1'b1);
    set_llid(first + 9, CLASS_ASSURED, 16'd20000, 8'h00, 16'd1, 1'b0);
    for (int i = 0; i < 10; i++) begin
      poll_times[first+i].delete();
      grant_count[first+i] = 0;
      actions.push_back('{action: ACTION_ACTIVATE, llid: first + llid_t'(i)});
    end
    run(40_000);
    // A pass visits 256 LLIDs, each at most 12 cycles apart
    bound = 64 + (LLIDS * 12) / 5 + complete_max;
    for (int i = 0; i < 8; i++) begin
      llid_t llid;
      llid = first + i;
      if (poll_times[llid].size() < 8) fail($sformatf("LLID %0d polled too rarely", llid));
      for (int k = 1; k < poll_times[llid].size(); k++) begin
        int unsigned spacing;
        spacing = poll_times[llid][k] - poll_times[llid][k-1];
        if (spacing + 63 < intervals[i] * 64) begin
          fail($sformatf(
               "LLID %0d polled after %0d TQ, interval %0d", llid, spacing, intervals[i] * 64));
        end
        if (spacing > intervals[i] * 64 + bound) begin
          fail($sformatf("LLID %0d polled only after %0d TQ", llid, spacing));
        end
      end
    end
    if (grant_count[first+8] != 0 || grant_count[first+9] != 0) fail("disabled LLID polled");
    drain_and_check("polls");
  endtask

  task automatic wait_restart_pass();
    int unsigned waited;
    waited = 0;
    while (restart_left != 0) begin
      run(1);
      if (++waited > LLIDS * 4200) fail("restart pass did not end");
    end
  endtask

  // The timeline stalls for thousands of cycles while REPORTs arrive at the
  // full MPCPDU rate, completions keep coming and LLIDs churn. Every request
  // is taken within its bound, and every REPORT is served after the stall.
  task automatic test_backpressure();
    int unsigned count;
    int unsigned waited_before;
    int unsigned served_before;
    int unsigned replaced_before;
    count = 48;
    quiet_defaults();
    complete_min = 100;
    complete_max = 3000;
    cfg.sweep_step_cycles = 16'd16;
    for (int l = 0; l < count; l++) begin
      set_llid(llid_t'(l), (l % 2 == 0) ? CLASS_ASSURED : CLASS_BEST_EFFORT, 16'd60000, 8'h00,
               16'hFFFF, 1'b1);
      if (!active[l]) actions.push_back('{action: ACTION_ACTIVATE, llid: llid_t'(l)});
    end
    settle("backpressure setup");
    for (int l = 0; l < count; l++) begin
      report_queue.push_back(nonzero_report(llid_t'(l)));
      run(MPCPDU_GAP);
    end

    waited_before = grants_waited;
    served_before = waiting_served;
    replaced_before = waiting_replaced;
    report_wait_max = 0;
    completion_wait_max = 0;
    grant_ready_rate = 0;
    for (int i = 0; i < STALL_CYCLES / MPCPDU_GAP; i++) begin
      llid_t llid;
      llid = llid_t'(random_range(count - 1));
      report_queue.push_back(nonzero_report(llid));
      if (i % 2 == 0)
        completion_queue.push_back(stale_completion(llid_t'(random_range(count - 1))));
      if (i % 100 == 50 && !control_queued(llid)) begin
        actions.push_back('{action: ACTION_DEREGISTER, llid: llid});
        actions.push_back('{action: ACTION_ACTIVATE, llid: llid});
      end
      run(MPCPDU_GAP);
    end
    $display("dba: timeline held %0d cycles, REPORTs waited at most %0d cycles, completions %0d",
             STALL_CYCLES, report_wait_max, completion_wait_max);
    if (report_wait_max > REPORT_WAIT_BOUND) fail("REPORT held off during the stall");
    if (completion_wait_max > COMPLETION_WAIT_BOUND) fail("completion held off during the stall");
    if (grants_waited - waited_before < count) fail("too few grants waited for a credit");
    if (waiting_replaced == replaced_before) fail("no waiting request was replaced");

    grant_ready_rate = 100;
    drain_and_check("backpressure");
    $display("dba: %0d grants waited for a credit, %0d served by the issue operation",
             grants_waited - waited_before, waiting_served - served_before);
    if (waiting_served - served_before < count / 2)
      fail("waiting grants not served after the stall");
  endtask

  // After a restart the sweep polls every idle LLID within one pass, however
  // long its poll interval. The REPORTs sent while it was stopped are lost.
  task automatic test_restart_poll();
    llid_t first;
    int unsigned grants_before[RESTART_LLIDS];
    int unsigned waited;
    first = 8'd220;
    quiet_defaults();
    complete_min = 10;
    complete_max = 40;
    cfg.sweep_step_cycles = 16'd4;
    for (int i = 0; i < RESTART_LLIDS; i++) begin
      set_llid(first + llid_t'(i),
               (i % 3 == 0) ? CLASS_FIXED : (i % 3 == 1) ? CLASS_ASSURED : CLASS_BEST_EFFORT,
               16'd20000, 8'h00, 16'hFFFF, 1'b1);
      if (!active[first+i])
        actions.push_back('{action: ACTION_ACTIVATE, llid: first + llid_t'(i)});
    end
    settle("restart setup");
    wait_restart_pass();
    waited = 0;
    for (int i = 0; i < RESTART_LLIDS; i++) begin
      while (grant_count[first+i] == 0 || model[first+i].in_service || placed.size() != 0) begin
        run(1);
        if (++waited > DRAIN_LIMIT) fail("restart setup: activation poll missing");
      end
    end

    for (int round = 0; round < 2; round++) begin
      cfg.sched_enable = 1'b0;
      for (int i = 0; i < RESTART_LLIDS; i++) begin
        report_queue.push_back(nonzero_report(first + llid_t'(i)));
        run(MPCPDU_GAP);
      end
      settle("restart stop");
      for (int i = 0; i < RESTART_LLIDS; i++) begin
        grants_before[i] = grant_count[first+i];
        if (model[first+i].pending_valid || model[first+i].in_service)
          fail("REPORT kept while stopped");
      end
      cfg.sched_enable = 1'b1;
      run(LLIDS * VISIT_BOUND);
      for (int i = 0; i < RESTART_LLIDS; i++) begin
        if (grant_count[first+i] != grants_before[i] + 1 || poll_times[first+i].size() == 0) begin
          fail($sformatf(
               "LLID %0d given %0d grants in the pass after a restart",
               first + i,
               grant_count[first+i] - grants_before[i]
               ));
        end
      end
      settle("restart pass");
    end
    $display("dba: %0d polls in restart passes", restart_polls);
  endtask

  // One request every 2 cycles
  task automatic test_throughput();
    int unsigned takes;
    int unsigned ops;
    quiet_defaults();
    complete_min = 5;
    complete_max = 30;
    for (int l = 0; l < LLIDS; l++) begin
      set_llid(llid_t'(l), CLASS_ASSURED, 16'd60000, 8'h00, 16'hFFFF, 1'b1);
      if (!active[l]) actions.push_back('{action: ACTION_ACTIVATE, llid: llid_t'(l)});
    end
    settle("throughput setup");
    for (int i = 0; i < 3 * THROUGHPUT_WINDOW / 2; i++) begin
      report_queue.push_back(nonzero_report(llid_t'(i % LLIDS)));
    end
    run(100);
    takes = report_takes;
    ops   = operations;
    run(THROUGHPUT_WINDOW);
    takes = report_takes - takes;
    ops   = operations - ops;
    $display("dba: %0d REPORTs taken and %0d operations in %0d cycles", takes, ops,
             THROUGHPUT_WINDOW);
    if (takes < THROUGHPUT_WINDOW / 2 - 1) fail("REPORTs taken below one every 2 cycles");
    if (ops < THROUGHPUT_WINDOW / 2 - 1) fail("operations below one every 2 cycles");
    settle("throughput");

    // REPORTs at a third of the rate on even LLIDs, refunds on odd ones and
    // completions held back, so no two requests meet on one LLID
    auto_complete = 1'b0;
    report_rate   = 30;
    for (int i = 0; i < THROUGHPUT_WINDOW; i++) begin
      report_queue.push_back(nonzero_report(llid_t'((2 * i) % LLIDS)));
      refund_queue.push_back('{llid: llid_t'((2 * i + 1) % LLIDS), epoch: epoch[(2*i+1)%LLIDS],
                             bytes: 20'd64});
    end
    run(100);
    ops = operations;
    run(THROUGHPUT_WINDOW);
    ops = operations - ops;
    auto_complete = 1'b1;
    $display("dba: %0d mixed operations in %0d cycles", ops, THROUGHPUT_WINDOW);
    if (ops < THROUGHPUT_WINDOW / 2 - 1) fail("mixed operations below one every 2 cycles");
    drain_and_check("throughput");
  endtask

  // Random traffic on a set of hot LLIDs
  task automatic random_phase(int unsigned round, int unsigned cycles, bit drain);
    int unsigned hot_size;
    int unsigned ready_rate;
    int unsigned elapsed;
    quiet_defaults();
    random_tables();
    unique case (round % 5)
      0: hot_size = 1;
      1: hot_size = 3;
      2: hot_size = 8;
      3: hot_size = 24;
      default: hot_size = LLIDS;
    endcase
    hot.delete();
    while (hot.size() < hot_size) begin
      int unsigned candidate;
      bit seen;
      candidate = (hot_size == LLIDS) ? hot.size() : random_range(LLIDS - 1);
      seen = 1'b0;
      foreach (hot[i]) if (hot[i] == candidate) seen = 1'b1;
      if (!seen) hot.push_back(candidate);
    end
    foreach (hot[i]) begin
      if (!active[hot[i]] && random_range(3) != 0) begin
        actions.push_back('{action: ACTION_ACTIVATE, llid: llid_t'(hot[i])});
      end
    end
    unique case (random_range(
      4
    ))
      0: cfg.sweep_step_cycles = 16'd2;
      1: cfg.sweep_step_cycles = 16'd7;
      2: cfg.sweep_step_cycles = 16'd40;
      3: cfg.sweep_step_cycles = 16'd300;
      default: cfg.sweep_step_cycles = 16'd0;
    endcase
    new_report_rate = random_range(300, 4000);
    churn_rate = random_range(5, 60);
    new_refund_rate = random_range(50, 800);
    stale_rate = random_range(20, 400);
    zero_report_rate = 12;
    max_length = (random_range(2) == 0) ? 65_535 : (random_range(1) == 0) ? 3_000 : 300;
    unique case (random_range(3))
      0: boundary_gap = 0;
      1: boundary_gap = 200;
      2: boundary_gap = 3_000;
      default: boundary_gap = 40_000;
    endcase
    complete_min = random_range(3, 40);
    complete_max = complete_min + ((random_range(1) == 0) ? 60 : 900);
    move_rate = 15;
    burst_report_rate = 70;
    second_report_rate = 35;
    control_rate = random_range(40, 100);
    report_rate = random_range(40, 100);
    completion_rate = random_range(40, 100);
    refund_rate = random_range(40, 100);
    ready_rate = (random_range(2) == 0) ? 100 : random_range(5, 90);
    traffic_on = 1'b1;

    // Stalls of the grant output
    // Requests must wait for credits, and the issue operation serves them
    // only when the timeline takes grants again.
    elapsed = 0;
    while (elapsed < cycles) begin
      int unsigned span;
      span = random_range(STALL_SPAN_MIN, STALL_SPAN_MAX);
      if (span > cycles - elapsed) span = cycles - elapsed;
      grant_ready_rate = (random_range(99) < STALL_SHARE) ? 0 : ready_rate;
      run(span);
      elapsed += span;
    end
    grant_ready_rate = ready_rate;

    traffic_on = 1'b0;
    if (drain) drain_and_check($sformatf("random round %0d", round));
  endtask

  initial begin
    int unsigned seed;
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_none

    if (!$value$plusargs("test_name=%s", name)) name = "dba";
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    cycle = 0;
    cfg = '0;
    cfg.sched_enable = 1'b1;
    cfg.min_grant_bytes = 16'd1622;
    now = '{tq: 32'h0003_0000, phase: 3'd0};
    jump_request = '0;
    hot.delete();
    for (int l = 0; l < LLIDS; l++) begin
      grant_count[l]   = 0;
      dynamic_count[l] = 0;
    end
    quiet_defaults();
    random_tables();
    rst_n = 1'b1;
    clear_all();
    #1;
    reset_dut(3);
    wait_walk();

    test_latency();
    test_two_reports();
    test_zero_reports();
    test_meetings();
    test_completion_meets_deregistration();
    test_withdrawn_credit();
    test_class_change();
    test_stop();
    drain_and_check("directed");
    test_polls();
    test_throughput();
    test_backpressure();
    test_restart_poll();

    // Random traffic in several configurations
    for (int round = 0; round < 15; round++) begin
      random_phase(round, 20_000, 1'b1);
    end

    // Time loads and scheduler stops in traffic
    for (int round = 0; round < 6; round++) begin
      random_phase(round, 3_000, 1'b0);
      traffic_on = 1'b1;
      if (round % 2 == 0) begin
        jump_request = tq_t'(random_word());
        run(3_000);
      end else begin
        cfg.sched_enable = 1'b0;
        run(random_range(50, 2_000));
        cfg.sched_enable = 1'b1;
        run(3_000);
      end
      drain_and_check("time load or stop");
    end

    // Long timeline stalls in traffic
    for (int round = 0; round < 5; round++) begin
      random_phase(round, 2_000, 1'b0);
      traffic_on = 1'b1;
      grant_ready_rate = 0;
      run(random_range(1_000, 5_000));
      grant_ready_rate = 100;
      run(2_000);
      drain_and_check("timeline stall");
    end

    // Resets in mid-traffic
    for (int round = 0; round < 6; round++) begin
      int unsigned waited;
      random_phase(round + 2, random_range(300, 3_000), 1'b0);
      traffic_on = 1'b1;
      waited = 0;
      while (flight.size() == 0 && expected_grants.size() == 0) begin
        run(1);
        if (++waited > 20_000) fail("reset test found no traffic in flight");
      end
      run(random_range(3));
      resets_in_traffic++;
      reset_dut(random_range(1, 4));
      wait_walk();
      foreach (hot[i]) actions.push_back('{action: ACTION_ACTIVATE, llid: llid_t'(hot[i])});
      traffic_on = 1'b1;
      run(4_000);
      drain_and_check("reset in traffic");
    end

    $display("dba: issued %0d activations, %0d deregistrations, %0d REPORTs",
             issued[KIND_ACTIVATE], issued[KIND_DEREGISTER], issued[KIND_REPORT]);
    $display("dba: issued %0d completions, %0d refunds, %0d sweep visits", issued[KIND_COMPLETION],
             issued[KIND_REFUND], issued[KIND_SWEEP]);
    $display("dba: %0d dynamic grants, %0d polls, %0d REPORTs sized, %0d pending, %0d replaced",
             grants_dynamic, grants_poll, reports_sized, reports_pending, reports_replaced);
    $display("dba: %0d REPORTs dropped, %0d zero, %0d pending requests served", reports_dropped,
             reports_zero, pending_served);
    $display("dba: %0d completions ignored, %0d moves, %0d refunds clamped", completions_ignored,
             moves, refunds_clamped);
    $display("dba: %0d grants blocked by a new epoch, %0d withdrawn in the write cycle",
             stale_epoch_blocked, grants_withdrawn);
    $display("dba: %0d grants behind a poll", waits_behind_poll);
    $display("dba: %0d REPORTs checked served, %0d context checks, %0d resets in traffic",
             owed_served, context_checks, resets_in_traffic);
    $display("dba: %0d grants waited for a credit, %0d served later, %0d waiting requests replaced",
             grants_waited, waiting_served, waiting_replaced);
    $display("dba: %0d grants with bytes, %0d REPORT-only by the minimum grant, %0d peak-limited",
             full_grants, report_only_grants, peak_limited);
    $display("dba: %0d pool draws, %0d saturations, %0d nonzero pools cleared, %0d refills clamped",
             pool_draws, pool_saturations, pool_clears, refills_clamped);
    $display("dba: %0d due polls of fixed LLIDs held back by the calendar", fixed_held_back);
    if (reports_pending < 200 || reports_replaced < 50 || pending_served < 100 ||
        completions_ignored < 200 || moves < 100 || refunds_clamped == 0 ||
        grants_poll < 200 || reports_dropped < 100 || reports_zero < 20 ||
        waits_behind_poll == 0 || owed_served < 500 || stale_epoch_blocked == 0 ||
        grants_waited < 500 || waiting_served < 100 || waiting_replaced < 20 ||
        restart_polls < 2 * 12 || report_only_grants < 100 || full_grants < 1000 ||
        pool_draws < 100 || pool_clears < 20 || refills_clamped < 100 || fixed_held_back < 20 ||
        peak_limited < 20) begin
      fail("coverage goals not met");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
